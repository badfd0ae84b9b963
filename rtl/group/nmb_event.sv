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

  // Memory whose event goes out next, with the memories above it
  typedef struct packed {
    logic [COLLAR_W-1:0]          index;
    logic [COLLARS_PER_GROUP-1:0] hot;
    logic [COLLARS_PER_GROUP-1:0] above;
  } pointer_t;

  localparam pointer_t POINTER_RESET = '{
      index: '0,
      hot: COLLARS_PER_GROUP'(1),
      above: ~COLLARS_PER_GROUP'(1)
  };

  logic     [COLLARS_PER_GROUP-1:0] pending;
  logic     [COLLARS_PER_GROUP-1:0] pending_stay;
  logic     [COLLARS_PER_GROUP-1:0] pending_load;
  logic     [COLLARS_PER_GROUP-1:0] hit;
  pending_t                         entry          [COLLARS_PER_GROUP];
  logic     [COLLARS_PER_GROUP-1:0] reopen_hot;
  logic     [COLLARS_PER_GROUP-1:0] reopened;
  pending_t                         fresh;
  logic     [         COLLAR_W-1:0] chosen_index;
  logic     [COLLARS_PER_GROUP-1:0] chosen_hot;
  pointer_t                         chosen_stay;
  pointer_t                         chosen_load;
  pending_t                         chosen_entry;
  logic                             chosen_pending;
  logic                             arrive;
  logic                             load;
  logic                             offer;
  event_t                           offered_stay;
  event_t                           offered_load;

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

  for (genvar i = 0; i < COLLARS_PER_GROUP; i++) begin : g_hit
    assign hit[i] = arrive && (fail_q.collar == COLLAR_W'(i));
  end

  // Move the chosen memory's event to the output once the output is free
  assign load = chosen_pending && (!offer || evt_ready);

  // Register the load decision alone, because evt_ready comes late from the
  // node. Every register that a load changes holds its next value both with
  // and without the load, and the registered decision picks one of them in
  // the next cycle. Each group of readers has a copy of the decision of its
  // own, which synthesis must keep apart.
  (* keep *)logic loaded_output;
  (* keep *)logic loaded_pointer;
  (* keep *)logic loaded_pending;
  (* keep *)logic loaded_stay;
  (* keep *)logic loaded_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer          <= 1'b0;
      loaded_output  <= 1'b0;
      loaded_pointer <= 1'b0;
      loaded_pending <= 1'b0;
      loaded_stay    <= 1'b0;
      loaded_next    <= 1'b0;
    end else begin
      offer          <= load || (offer && !evt_ready);
      loaded_output  <= load;
      loaded_pointer <= load;
      loaded_pending <= load;
      loaded_stay    <= load;
      loaded_next    <= load;
    end
  end

  // Pending flags
  assign pending = loaded_pending ? pending_load : pending_stay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_stay <= '0;
      pending_load <= '0;
    end else begin
      pending_stay <= pending | hit;
      pending_load <= (pending & ~chosen_hot) | hit;
    end
  end

  // Keep the arriving fail as a new event for one cycle. A fail that arrives
  // while its memory's event moves to the output merges into the entry
  // register like any other, and the entry is taken from this copy in the
  // next cycle, so that the load decision does not reach the entries.
  always_ff @(posedge clk) begin
    fresh.addr    <= fail_q.addr;
    fresh.element <= fail_q.element;
    fresh.bg      <= fail_q.bg;
    fresh.count   <= LOG_COUNT_W'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reopen_hot <= '0;
    end else begin
      reopen_hot <= hit & chosen_hot;
    end
  end

  assign reopened = {COLLARS_PER_GROUP{loaded_pending}} & reopen_hot;

  // Open or merge the pending event of each memory
  for (genvar i = 0; i < COLLARS_PER_GROUP; i++) begin : g_memory
    pending_t current;

    assign current = reopened[i] ? fresh : entry[i];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry[i] <= '0;
      end else if (hit[i] && !pending[i]) begin
        entry[i].addr    <= fail_q.addr;
        entry[i].element <= fail_q.element;
        entry[i].bg      <= fail_q.bg;
        entry[i].count   <= LOG_COUNT_W'(1);
      end else begin
        entry[i] <= current;
        if (hit[i] && (current.count != COUNT_MAX)) entry[i].count <= current.count + 1'b1;
      end
    end
  end

  // Search the other pending memories after the chosen one, round robin. The
  // chosen one is left out even when it does not load, so that evt_ready only
  // enables the update. The bits below the first request are those above it.
  function automatic pointer_t round_robin(logic [COLLARS_PER_GROUP-1:0] waiting,
                                           logic [COLLARS_PER_GROUP-1:0] hot,
                                           logic [COLLARS_PER_GROUP-1:0] above);
    logic [COLLARS_PER_GROUP-1:0] others;
    logic [COLLARS_PER_GROUP-1:0] upper;
    logic [COLLARS_PER_GROUP-1:0] others_below;
    logic [COLLARS_PER_GROUP-1:0] upper_below;
    pointer_t result;

    others = waiting & ~hot;
    upper  = others & above;
    for (int i = 0; i < COLLARS_PER_GROUP; i++) begin
      others_below[i] = |(others & COLLARS_PER_GROUP'((1 << i) - 1));
      upper_below[i]  = |(upper & COLLARS_PER_GROUP'((1 << i) - 1));
    end

    if (upper != '0) begin
      result.hot   = upper & ~upper_below;
      result.above = upper_below;
    end else if (others != '0) begin
      result.hot   = others & ~others_below;
      result.above = others_below;
    end else begin
      result.hot   = hot;
      result.above = above;
    end

    result.index = '0;
    for (int i = 0; i < COLLARS_PER_GROUP; i++) begin
      if (result.hot[i]) result.index = result.index | COLLAR_W'(i);
    end
    return result;
  endfunction

  // Search from both outcomes of the last load decision, which then picks one
  // result, so that the decision does not lead the search
  logic     chosen_pending_stay;
  logic     chosen_pending_load;
  pointer_t next_stay;
  pointer_t next_load;
  pointer_t hold_stay;
  pointer_t hold_load;

  assign chosen_pending_stay = |(pending_stay & chosen_stay.hot);
  assign chosen_pending_load = |(pending_load & chosen_load.hot);
  assign next_stay = round_robin(pending_stay, chosen_stay.hot, chosen_stay.above);
  assign next_load = round_robin(pending_load, chosen_load.hot, chosen_load.above);
  assign hold_stay = chosen_pending_stay ? chosen_stay : next_stay;
  assign hold_load = chosen_pending_load ? chosen_load : next_load;

  // Move on after a load, or when the chosen memory has nothing
  assign chosen_index = loaded_pointer ? chosen_load.index : chosen_stay.index;
  assign chosen_hot = loaded_pointer ? chosen_load.hot : chosen_stay.hot;
  assign chosen_pending = loaded_pointer ? chosen_pending_load : chosen_pending_stay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen_stay <= POINTER_RESET;
      chosen_load <= POINTER_RESET;
    end else begin
      chosen_stay <= loaded_stay ? hold_load : hold_stay;
      chosen_load <= loaded_next ? next_load : next_stay;
    end
  end

  // Hold the offered event until the node takes it
  assign chosen_entry = |(reopened & chosen_hot) ? fresh : entry[chosen_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered_stay <= '0;
      offered_load <= '0;
    end else begin
      offered_stay         <= evt;
      offered_load.collar  <= chosen_index;
      offered_load.addr    <= chosen_entry.addr;
      offered_load.element <= chosen_entry.element;
      offered_load.bg      <= chosen_entry.bg;
      offered_load.count   <= chosen_entry.count;
    end
  end

  assign evt_valid = offer;
  assign evt       = loaded_output ? offered_load : offered_stay;

endmodule
