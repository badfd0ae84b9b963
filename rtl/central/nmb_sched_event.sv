// Pending in-field events

module nmb_sched_event
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Event frames, taken at once
    input logic                 evt_valid,
    input logic   [GROUP_W-1:0] evt_group,
    input event_t               evt,

    // EVENT records
    output logic        rec_valid,
    output logic [63:0] rec,
    input  logic        rec_ready
);

  typedef struct packed {
    maddr_t                 addr;
    logic [ELEM_W-1:0]      element;
    logic [BG_W-1:0]        bg;
    logic [LOG_COUNT_W-1:0] count;
  } pending_t;

  logic [NUM_MEMS-1:0] held;
  pending_t [NUM_MEMS-1:0] store;

  // Memory numbers in the order their events became pending, each at most once
  logic [NUM_MEMS-1:0][MEM_W-1:0] order;
  logic [MEM_W-1:0] head;
  logic [MEM_W:0] pending_count;
  logic [MEM_W-1:0] tail;

  logic [MEM_W-1:0] arrived;
  logic [MEM_W-1:0] oldest;
  logic [MEM_W-1:0] head_next;
  logic write_out;
  logic merge;
  logic open_new;

  assign arrived   = {evt_group, evt.collar};
  assign head_next = (head == MEM_W'(NUM_MEMS - 1)) ? '0 : head + 1'b1;
  assign rec_valid = (pending_count != '0);
  assign write_out = rec_valid && rec_ready;

  // A frame for the memory being written out starts a new event, since the record already
  // carries the old one
  logic [NUM_MEMS-1:0] kept;

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_kept
    assign kept[m] = held[m] && !(write_out && (oldest == MEM_W'(m)));
  end

  assign merge = evt_valid && held[arrived] && !(write_out && (oldest == arrived));
  assign open_new = evt_valid && !merge;

  // Keep the oldest pending memory in a register, ahead of the order array. It is the entry
  // at the head, or the frame's memory when that entry is written in the same cycle.
  logic [MEM_W-1:0] oldest_stay;
  logic [MEM_W-1:0] oldest_next;

  assign oldest_stay = (open_new && (tail == head)) ? arrived : oldest;
  assign oldest_next = (open_new && (tail == head_next)) ? arrived : order[head_next];

  always_ff @(posedge clk) begin
    if (!rst_n) oldest <= '0;
    else oldest <= write_out ? oldest_next : oldest_stay;
  end

  // Build the record from the oldest event
  pending_t out;

  always_comb begin
    out = store[oldest];
    rec = '0;
    rec[63:60] = REC_EVENT;
    rec[59:53] = 7'(oldest);
    rec[52:51] = 2'(out.addr.bank);
    rec[50:39] = 12'(out.addr.row);
    rec[38:35] = 4'(out.addr.col);
    rec[34:30] = out.element;
    rec[29:26] = out.bg;
    rec[25:18] = out.count;
  end

  // Add the counts of repeated frames, saturating
  logic [  LOG_COUNT_W:0] sum;
  logic [LOG_COUNT_W-1:0] merged_count;

  assign sum = {1'b0, store[arrived].count} + {1'b0, evt.count};
  assign merged_count = sum[LOG_COUNT_W] ? '1 : sum[LOG_COUNT_W-1:0];

  // Update each memory's entry from its own flags, so that no entry waits for the lookup of
  // the frame's memory. A frame in the cycle its record is taken keeps the memory held.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held  <= '0;
      store <= '0;
    end else begin
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        held[m] <= (evt_valid && (arrived == MEM_W'(m))) || kept[m];
        if (evt_valid && (arrived == MEM_W'(m))) begin
          if (kept[m]) begin
            store[m].count <= merged_count;
          end else begin
            store[m].addr <= evt.addr;
            store[m].element <= evt.element;
            store[m].bg <= evt.bg;
            store[m].count <= evt.count;
          end
        end
      end
    end
  end

  // Keep the order of the pending memories
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order <= '0;
      head <= '0;
      tail <= '0;
      pending_count <= '0;
    end else begin
      if (open_new) begin
        order[tail] <= arrived;
        tail <= (tail == MEM_W'(NUM_MEMS - 1)) ? '0 : tail + 1'b1;
      end
      if (write_out) head <= head_next;
      pending_count <= pending_count + (MEM_W + 1)'(open_new) - (MEM_W + 1)'(write_out);
    end
  end

endmodule
