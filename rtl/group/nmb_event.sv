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

  // Next pending memory after a given one, round robin, or the given one
  function automatic logic [COLLAR_W-1:0] next_after(logic [COLLARS_PER_GROUP-1:0] waiting,
                                                     logic [COLLAR_W-1:0] from);
    logic [COLLAR_W-1:0] found;
    logic [  COLLAR_W:0] index;
    found = from;
    for (int offset = COLLARS_PER_GROUP; offset >= 1; offset--) begin
      index = {1'b0, from} + (COLLAR_W + 1)'(offset);
      if (index >= (COLLAR_W + 1)'(COLLARS_PER_GROUP)) begin
        index = index - (COLLAR_W + 1)'(COLLARS_PER_GROUP);
      end
      if (waiting[index[COLLAR_W-1:0]]) found = index[COLLAR_W-1:0];
    end
    return found;
  endfunction

  logic     [COLLARS_PER_GROUP-1:0] pending;
  logic     [COLLARS_PER_GROUP-1:0] left;
  pending_t                         entry   [COLLARS_PER_GROUP];
  logic     [         COLLAR_W-1:0] chosen;
  logic                             arrive;
  logic                             load;
  logic                             offer;
  event_t                           offered;

  assign arrive = fail_in.valid && infield;

  // Move the chosen memory's event to the output once the output is free
  assign load   = pending[chosen] && (!offer || evt_ready);

  // Open or merge the pending event of each memory. A fail that arrives
  // while its memory's event moves to the output opens a new one.
  for (genvar i = 0; i < COLLARS_PER_GROUP; i++) begin : g_memory
    logic hit;
    logic leaving;

    assign hit     = arrive && (fail_in.fail.collar == COLLAR_W'(i));
    assign leaving = load && (chosen == COLLAR_W'(i));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending[i] <= 1'b0;
        entry[i]   <= '0;
      end else if (hit && (!pending[i] || leaving)) begin
        pending[i]       <= 1'b1;
        entry[i].addr    <= fail_in.fail.addr;
        entry[i].element <= fail_in.fail.element;
        entry[i].bg      <= fail_in.fail.bg;
        entry[i].count   <= LOG_COUNT_W'(1);
      end else if (hit) begin
        if (entry[i].count != COUNT_MAX) entry[i].count <= entry[i].count + 1'b1;
      end else if (leaving) begin
        pending[i] <= 1'b0;
      end
    end
  end

  // Choose the next memory after a load, or when the chosen one has nothing
  always_comb begin
    left = pending;
    if (load) left[chosen] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen <= '0;
    end else if (load || !pending[chosen]) begin
      chosen <= next_after(left, chosen);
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
