// In-field mode and start frames

module nmb_sched_infield
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Command
    input  logic                    start,
    input  alg_e                    alg,
    input  logic   [  UCODE_AW-1:0] entry,
    input  logic   [  WINDOW_W-1:0] window,
    input  logic   [WORD_OPS_W-1:0] word_ops,
    input  logic   [  PERIOD_W-1:0] period,
    input  logic   [NUM_GROUPS-1:0] groups,
    input  logic                    abort,
    output logic                    active,
    output logic                    done,
    output rcode_e                  done_code,

    // Frames through the ring side
    output logic                      frame_valid,
    output logic     [   GROUP_W-1:0] frame_group,
    output infield_t                  frame,
    input  logic                      frame_ready,
    input  logic                      frame_taken,
    input  logic     [   GROUP_W-1:0] taken_group,
    input  logic     [NUM_GROUPS-1:0] dn_ready,
    input  logic     [NUM_GROUPS-1:0] lost_edge
);

  // Count cycles since the end of reset, as every group does
  logic [TIME_W-1:0] time_base;

  always_ff @(posedge clk) begin
    if (!rst_n) time_base <= '0;
    else time_base <= time_base + 1'b1;
  end

  // Add the start delay one cycle ahead, so that a start loads a register
  logic [TIME_W-1:0] start_first;

  always_ff @(posedge clk) begin
    if (!rst_n) start_first <= TIME_W'(INFIELD_START_DELAY);
    else start_first <= time_base + TIME_W'(INFIELD_START_DELAY + 1);
  end

  // Settings of the running mode
  infield_t settings;
  logic [PERIOD_W-1:0] slice;
  logic [NUM_GROUPS-1:0] selected;
  logic [TIME_W-1:0] first_next;
  logic [TIME_W-1:0] first_sum;
  logic walking;
  logic primed;
  logic settled;
  logic prime;
  logic [GROUP_W-1:0] walk_group;
  logic walk_step;
  logic walk_last;
  logic stepped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settings <= '0;
      slice <= '0;
      selected <= '0;
    end else if (start) begin
      settings.alg <= alg;
      settings.start <= entry;
      settings.window <= window;
      settings.word_ops <= word_ops;
      settings.period <= period;
      settings.first <= start_first;
      slice <= period >> GROUP_SHIFT;
      selected <= groups;
    end else if (stepped) begin
      settings.first <= first_next;
    end
  end

  // Keep the next group's first window time in a register, and add the slice
  // in two halves, the lower one registered. A start loads the first time, and
  // the slice is added once before the first step. The walk waits a cycle
  // after the prime and after every step.
  //
  // Load the times in the cycle after a step, from stepped, to keep the ring
  // side's late ready line in walk_step off the wide time registers. The next
  // frame still carries the new time, and first_next holds still over both
  // cycles that form its sum.
  localparam int unsigned HALF_W = TIME_W / 2;

  logic [HALF_W:0] low_sum;

  assign first_sum[HALF_W-1:0] = low_sum[HALF_W-1:0];
  assign first_sum[TIME_W-1:HALF_W] = first_next[TIME_W-1:HALF_W] +
      HALF_W'(slice >> HALF_W) + HALF_W'(low_sum[HALF_W]);
  assign prime = walking && !primed && settled;

  always_ff @(posedge clk) begin
    if (!rst_n) low_sum <= '0;
    else low_sum <= {1'b0, first_next[HALF_W-1:0]} + {1'b0, HALF_W'(slice)};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 1'b0;
      primed <= 1'b0;
      stepped <= 1'b0;
      first_next <= '0;
    end else begin
      settled <= !start && !prime && !walk_step;
      stepped <= walk_step && !start;
      if (start) primed <= 1'b0;
      else if (prime) primed <= 1'b1;
      if (start) first_next <= start_first;
      else if (prime || stepped) first_next <= first_sum;
    end
  end

  // Walk the groups in order, one frame each, the first time one slice later per group
  assign walk_step = walking && primed && settled &&
      (!selected[walk_group] || lost_edge[walk_group] || frame_ready);
  assign walk_last = (walk_group == GROUP_W'(NUM_GROUPS - 1));
  assign frame_valid = walking && primed && settled && selected[walk_group] &&
      !lost_edge[walk_group];
  assign frame_group = walk_group;
  assign frame = settings;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking <= 1'b0;
      walk_group <= '0;
    end else if (abort) begin
      walking <= 1'b0;
    end else if (start) begin
      walking <= 1'b1;
      walk_group <= '0;
    end else if (walk_step) begin
      walking <= !walk_last;
      walk_group <= walk_group + 1'b1;
    end
  end

  // Follow each frame: queued in the ring side, taken by the link, then acknowledged, which the
  // link shows by raising dn_ready again
  logic [NUM_GROUPS-1:0] queued;
  logic [NUM_GROUPS-1:0] sent;
  logic [NUM_GROUPS-1:0] lost;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      sent   <= '0;
      lost   <= '0;
    end else if (abort || start) begin
      queued <= '0;
      sent   <= '0;
      lost   <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (lost_edge[g]) begin
          queued[g] <= 1'b0;
          sent[g] <= 1'b0;
          lost[g] <= queued[g] || sent[g] || (walking && walk_group == GROUP_W'(g) && selected[g]);
        end else begin
          if (frame_valid && frame_ready && frame_group == GROUP_W'(g)) queued[g] <= 1'b1;
          if (frame_taken && taken_group == GROUP_W'(g)) begin
            queued[g] <= 1'b0;
            sent[g]   <= 1'b1;
          end else if (sent[g] && dn_ready[g]) begin
            sent[g] <= 1'b0;
          end
        end
      end
    end
  end

  // Complete once every frame is acknowledged or its group lost
  logic waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      waiting <= 1'b0;
      done <= 1'b0;
      done_code <= RC_OK;
    end else begin
      done <= 1'b0;
      if (abort) begin
        active  <= 1'b0;
        waiting <= 1'b0;
      end else if (start) begin
        active  <= 1'b1;
        waiting <= 1'b1;
      end else if (waiting && !walking && (queued == '0) && (sent == '0)) begin
        waiting <= 1'b0;
        done <= 1'b1;
        done_code <= (lost != '0) ? RC_NOT_TESTED : RC_OK;
      end
    end
  end

endmodule
