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

  // Take each frame through a register, with its memory decoded one-hot, so
  // that the update of the pending events starts from flops
  logic frame_valid;
  logic [MEM_W-1:0] arrived;
  pending_t frame;
  logic [NUM_MEMS-1:0] hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_valid <= 1'b0;
      arrived <= '0;
      frame <= '0;
      hit <= '0;
    end else begin
      frame_valid <= evt_valid;
      arrived <= {evt_group, evt.collar};
      frame <= '{addr: evt.addr, element: evt.element, bg: evt.bg, count: evt.count};
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        hit[m] <= evt_valid && ({evt_group, evt.collar} == MEM_W'(m));
      end
    end
  end

  logic [MEM_W-1:0] oldest;
  logic [MEM_W-1:0] head_next;
  logic write_out;
  logic merge;
  logic open_new;

  // Hold the oldest record back while a frame for its memory merges, so that
  // a record never leaves in the cycle its count changes
  assign head_next = (head == MEM_W'(NUM_MEMS - 1)) ? '0 : head + 1'b1;
  assign rec_valid = (pending_count != '0) && !(frame_valid && (arrived == oldest));
  assign write_out = rec_valid && rec_ready;

  assign merge = |(hit & held);
  assign open_new = frame_valid && !merge;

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
  pending_t   out;
  rec_entry_t event_rec;

  always_comb begin
    out = store[oldest];
    event_rec = '0;
    event_rec.kind = REC_EVENT;
    event_rec.mem = REC_MEM_W'(oldest);
    event_rec.bank = 2'(out.addr.bank);
    event_rec.row = 12'(out.addr.row);
    event_rec.col = 4'(out.addr.col);
    event_rec.element = out.element;
    event_rec.bg = out.bg;
    event_rec.count = out.count;
  end

  assign rec = event_rec;

  // Add a repeated frame's count in each memory's own adder, saturating
  logic [NUM_MEMS-1:0][LOG_COUNT_W-1:0] merged_count;

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_merge
    logic [LOG_COUNT_W:0] sum;

    assign sum = {1'b0, store[m].count} + {1'b0, frame.count};
    assign merged_count[m] = sum[LOG_COUNT_W] ? '1 : sum[LOG_COUNT_W-1:0];
  end

  // Update each memory's entry from its own flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held  <= '0;
      store <= '0;
    end else begin
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        held[m] <= hit[m] || (held[m] && !(write_out && (oldest == MEM_W'(m))));
        if (hit[m]) begin
          if (held[m]) begin
            store[m].count <= merged_count[m];
          end else begin
            store[m] <= frame;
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
