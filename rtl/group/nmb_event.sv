// In-field event store

module nmb_event
  import nmb_cfg::*;
  import nmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fail stream, and whether its fail came from an in-field window
          nmb_fail_if.analysis fail_in,
    input logic                infield,

    // Event frames
    output logic   evt_valid,
    output event_t evt,
    input  logic   evt_ready
);

  localparam logic [LOG_COUNT_W-1:0] COUNT_MAX = '1;

  typedef struct packed {
    maddr_t                 addr;
    logic [ELEM_W-1:0]      element;
    logic [BG_W-1:0]        bg;
    logic [LOG_COUNT_W-1:0] count;
  } pending_t;

  logic     [COLLARS_PER_GROUP-1:0] pending;
  pending_t                         entry          [COLLARS_PER_GROUP];
  logic     [         COLLAR_W-1:0] chosen;
  logic     [COLLARS_PER_GROUP-1:0] chosen_hot;
  logic     [COLLARS_PER_GROUP-1:0] chosen_above;
  logic                             chosen_pending;
  logic                             arrive;
  logic                             load;
  logic                             offer;
  event_t                           offered;

  // Register the fail stream first, because its valid comes late from the
  // engine's stop logic and fans out to every pending entry. The fail map is
  // not kept, since an event carries none.
  typedef struct packed {
    logic [COLLAR_W-1:0] collar;
    maddr_t              addr;
    logic [ELEM_W-1:0]   element;
    logic [BG_W-1:0]     bg;
  } arrival_t;

  arrival_t fail_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrive <= 1'b0;
      fail_q <= '0;
    end else begin
      arrive         <= fail_in.valid && infield;
      fail_q.collar  <= fail_in.fail.collar;
      fail_q.addr    <= fail_in.fail.addr;
      fail_q.element <= fail_in.fail.element;
      fail_q.bg      <= fail_in.fail.bg;
    end
  end

  // Move the chosen memory's event to the output once the output is free
  assign chosen_pending = |(pending & chosen_hot);
  assign load = chosen_pending && (!offer || evt_ready);

  // Open or merge the pending event of each memory. A fail that arrives
  // while its memory's event moves to the output opens a new one.
  for (genvar i = 0; i < COLLARS_PER_GROUP; i++) begin : g_memory
    logic hit;
    logic leaving;

    assign hit     = arrive && (fail_q.collar == COLLAR_W'(i));
    assign leaving = load && chosen_hot[i];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending[i] <= 1'b0;
        entry[i]   <= '0;
      end else if (hit && (!pending[i] || leaving)) begin
        pending[i]       <= 1'b1;
        entry[i].addr    <= fail_q.addr;
        entry[i].element <= fail_q.element;
        entry[i].bg      <= fail_q.bg;
        entry[i].count   <= LOG_COUNT_W'(1);
      end else if (hit) begin
        if (entry[i].count != COUNT_MAX) entry[i].count <= entry[i].count + 1'b1;
      end else if (leaving) begin
        pending[i] <= 1'b0;
      end
    end
  end

  // Search the other pending memories after the chosen one, round robin. The
  // chosen one is left out even when it does not load, so that evt_ready only
  // enables the update. The bits below the first request are those above it.
  logic [COLLARS_PER_GROUP-1:0] others;
  logic [COLLARS_PER_GROUP-1:0] upper;
  logic [COLLARS_PER_GROUP-1:0] others_below;
  logic [COLLARS_PER_GROUP-1:0] upper_below;
  logic [COLLARS_PER_GROUP-1:0] next_hot;
  logic [COLLARS_PER_GROUP-1:0] next_above;
  logic [         COLLAR_W-1:0] next_chosen;

  always_comb begin
    others = pending & ~chosen_hot;
    upper  = others & chosen_above;
    for (int i = 0; i < COLLARS_PER_GROUP; i++) begin
      others_below[i] = |(others & COLLARS_PER_GROUP'((1 << i) - 1));
      upper_below[i]  = |(upper & COLLARS_PER_GROUP'((1 << i) - 1));
    end

    if (upper != '0) begin
      next_hot   = upper & ~upper_below;
      next_above = upper_below;
    end else if (others != '0) begin
      next_hot   = others & ~others_below;
      next_above = others_below;
    end else begin
      next_hot   = chosen_hot;
      next_above = chosen_above;
    end

    next_chosen = '0;
    for (int i = 0; i < COLLARS_PER_GROUP; i++) begin
      if (next_hot[i]) next_chosen = next_chosen | COLLAR_W'(i);
    end
  end

  // Move on after a load, or when the chosen memory has nothing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen       <= '0;
      chosen_hot   <= COLLARS_PER_GROUP'(1);
      chosen_above <= ~COLLARS_PER_GROUP'(1);
    end else if (load || !chosen_pending) begin
      chosen       <= next_chosen;
      chosen_hot   <= next_hot;
      chosen_above <= next_above;
    end
  end

  // Hold the offered event until the node takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer   <= 1'b0;
      offered <= '0;
    end else if (load) begin
      offer           <= 1'b1;
      offered.collar  <= chosen;
      offered.addr    <= entry[chosen].addr;
      offered.element <= entry[chosen].element;
      offered.bg      <= entry[chosen].bg;
      offered.count   <= entry[chosen].count;
    end else if (evt_ready) begin
      offer <= 1'b0;
    end
  end

  assign evt_valid = offer;
  assign evt       = offered;

endmodule
