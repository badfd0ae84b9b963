// March address generator

module nmb_agen
  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;
#(
    parameter int unsigned GROUP                = 0,
    parameter geom_t       GEOM_TABLE[NUM_MEMS] = nmb_cfg::GEOM
) (
    input logic clk,
    input logic rst_n,

    // Job geometry
    input  logic                 geom_load,
    input  logic  [COLLAR_W-1:0] collar,
    output word_t                width_mask,

    // Next element
    input logic next_load,
    input logic next_down,
    input logic next_col_fast,
    input logic next_complement,

    // Transparent walk from a saved word
    input logic   resume,
    input maddr_t resume_addr,

    // Current element
    input  logic   start,
    input  logic   advance,
    output maddr_t addr,
    output logic   last,
    output logic   last_next
);

  localparam int unsigned MODES = 2;
  localparam int unsigned ROW_FAST = 0;
  localparam int unsigned COL_FAST = 1;

  // Field limits, the two halves of the linear order and the second address
  // of each element start, per address mode
  typedef struct packed {
    maddr_t             limit;
    maddr_t [MODES-1:0] half;
    maddr_t [MODES-1:0] half_last;
    maddr_t [MODES-1:0] second_up;
    maddr_t [MODES-1:0] second_down;
    maddr_t [MODES-1:0] second_half;
  } span_t;

  function automatic span_t span_of(int unsigned rows, int unsigned mux, int unsigned banks);
    span_t s;
    s = '0;

    s.limit.bank = BANK_W'(banks - 1);
    s.limit.row = ROW_W'(rows - 1);
    s.limit.col = COL_W'(mux - 1);

    // Split on the bank when there are two or more
    if (banks > 1) begin
      for (int unsigned m = 0; m < MODES; m++) begin
        s.half[m].bank      = BANK_W'(banks / 2);
        s.half_last[m].bank = BANK_W'(banks / 2 - 1);
        s.half_last[m].row  = ROW_W'(rows - 1);
        s.half_last[m].col  = COL_W'(mux - 1);
      end
    end else begin
      s.half[ROW_FAST].col      = COL_W'(mux / 2);
      s.half_last[ROW_FAST].row = ROW_W'(rows - 1);
      s.half_last[ROW_FAST].col = COL_W'(mux / 2 - 1);

      // An odd row count splits inside the middle row
      s.half[COL_FAST].row      = ROW_W'(rows / 2);
      s.half_last[COL_FAST].row = ROW_W'((rows - 1) / 2);
      if (rows % 2 == 1) begin
        s.half[COL_FAST].col      = COL_W'(mux / 2);
        s.half_last[COL_FAST].col = COL_W'(mux / 2 - 1);
      end else begin
        s.half_last[COL_FAST].col = COL_W'(mux - 1);
      end
    end

    // Step once from each start: word 0 up, the last word down, the upper half up
    for (int unsigned m = 0; m < MODES; m++) begin
      s.second_up[m]   = step('0, 1'b1, 1'(m), s.limit.row, s.limit.col);
      s.second_down[m] = step(s.limit, 1'b0, 1'(m), s.limit.row, s.limit.col);
      s.second_half[m] = step(s.half[m], 1'b1, 1'(m), s.limit.row, s.limit.col);
    end
    return s;
  endfunction

  // Step one place in the linear order of the mode, up or down
  function automatic maddr_t step(maddr_t a, logic up, logic col_fast, logic [ROW_W-1:0] row_limit,
                                  logic [COL_W-1:0] col_limit);
    maddr_t n;
    logic   row_wrap;
    logic   col_wrap;
    n        = a;
    row_wrap = up ? (a.row == row_limit) : (a.row == '0);
    col_wrap = up ? (a.col == col_limit) : (a.col == '0);

    if (!col_fast || col_wrap) begin
      if (row_wrap) n.row = up ? '0 : row_limit;
      else n.row = up ? a.row + 1'b1 : a.row - 1'b1;
    end

    if (col_fast || row_wrap) begin
      if (col_wrap) n.col = up ? '0 : col_limit;
      else n.col = up ? a.col + 1'b1 : a.col - 1'b1;
    end

    if (row_wrap && col_wrap) begin
      n.bank = up ? a.bank + 1'b1 : a.bank - 1'b1;
    end
    return n;
  endfunction

  // Ones over the data width
  function automatic word_t mask_of(int unsigned width);
    word_t mask;
    for (int unsigned i = 0; i < MAX_WIDTH; i++) mask[i] = (i < width);
    return mask;
  endfunction

  // Constant tables of this group
  word_t mask_rom[COLLARS_PER_GROUP];
  span_t span_rom[COLLARS_PER_GROUP];

  for (genvar i = 0; i < COLLARS_PER_GROUP; i++) begin : g_rom
    localparam geom_t G = GEOM_TABLE[GROUP*COLLARS_PER_GROUP+i];
    assign mask_rom[i] = mask_of(int'(G.width));
    assign span_rom[i] = span_of(int'(G.rows), 1 << G.col_bits, 1 << G.bank_bits);
  end

  // Job geometry
  span_t span;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      width_mask <= '0;
      span       <= '0;
    end else if (geom_load) begin
      width_mask <= mask_rom[collar];
      span       <= span_rom[collar];
    end
  end

  // Next element: first address, its mirror and the terminal address
  maddr_t first_value;
  maddr_t ahead_value;
  maddr_t mirror_value;
  maddr_t term_value;
  maddr_t resume_second;
  logic   up_value;

  always_comb begin
    resume_second = step(resume_addr, 1'b1, next_col_fast, span.limit.row, span.limit.col);
    up_value = !next_down || next_complement;
    case ({
      next_complement, next_down
    })
      2'b00: begin
        first_value  = resume ? resume_addr : '0;
        ahead_value  = resume ? resume_second : span.second_up[next_col_fast];
        mirror_value = '0;
        term_value   = span.limit;
      end
      2'b01: begin
        first_value  = span.limit;
        ahead_value  = span.second_down[next_col_fast];
        mirror_value = '0;
        term_value   = '0;
      end
      2'b10: begin
        first_value  = '0;
        ahead_value  = span.second_up[next_col_fast];
        mirror_value = span.limit;
        term_value   = span.half_last[next_col_fast];
      end
      default: begin
        first_value  = span.half[next_col_fast];
        ahead_value  = span.second_half[next_col_fast];
        mirror_value = span.half_last[next_col_fast];
        term_value   = span.limit;
      end
    endcase
  end

  // Take the second address and the terminal test of the next element here
  // too, so that start only moves flops. Only a resumed walk steps here, and
  // every other second address is a constant of the memory.
  maddr_t next_first;
  maddr_t next_ahead;
  logic   next_at_term;
  maddr_t next_mirror;
  maddr_t next_term;
  logic   next_up;
  logic   next_comp;
  logic   next_cf;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_first   <= '0;
      next_ahead   <= '0;
      next_at_term <= 1'b1;
      next_mirror  <= '0;
      next_term    <= '0;
      next_up      <= 1'b1;
      next_comp    <= 1'b0;
      next_cf      <= 1'b0;
    end else if (next_load) begin
      next_first   <= first_value;
      next_ahead   <= ahead_value;
      next_at_term <= (first_value == term_value);
      next_mirror  <= mirror_value;
      next_term    <= term_value;
      next_up      <= up_value;
      next_comp    <= next_complement;
      next_cf      <= next_col_fast;
    end
  end

  // Current element. With complement, the pointer only counts up through one
  // half and the mirror counts down through the other, so no subtract is needed.
  maddr_t pointer;
  maddr_t mirror;
  maddr_t term;
  logic   up;
  logic   comp;
  logic   col_fast;
  logic   on_mirror;

  // Keep the pointer's next step and its terminal test a cycle ahead, so that
  // last is a flop. Last returns through the element sequencer into start and
  // advance, and a compare on that loop missed the clock, so the sequencer
  // takes its decisions a cycle early from last_next.
  maddr_t ahead;
  logic   at_term;
  logic   at_term_next;
  logic   comp_next;
  logic   on_mirror_next;

  // Copies of the mirror flag for the step enables, because the flag itself
  // drives the address select and was too slow with that load
  logic   step_pointer;
  logic   step_mirror;

  // Step the mirror a cycle early in every cycle, so that its step is only a
  // select. The mirror moves at most every second cycle and never in the cycle
  // after a start, so the stepped copy is always current when it is taken.
  maddr_t mirror_ahead;

  always_comb begin
    at_term_next   = at_term;
    comp_next      = comp;
    on_mirror_next = on_mirror;
    if (start) begin
      at_term_next   = next_at_term;
      comp_next      = next_comp;
      on_mirror_next = 1'b0;
    end else if (advance) begin
      on_mirror_next = !step_pointer;
      if (step_pointer) at_term_next = (ahead == term);
    end
  end

  assign last_next = at_term_next && (!comp_next || on_mirror_next);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer      <= '0;
      ahead        <= '0;
      at_term      <= 1'b1;
      mirror       <= '0;
      term         <= '0;
      up           <= 1'b1;
      comp         <= 1'b0;
      col_fast     <= 1'b0;
      on_mirror    <= 1'b0;
      last         <= 1'b1;
      step_pointer <= 1'b1;
      step_mirror  <= 1'b0;
      mirror_ahead <= '0;
    end else begin
      at_term      <= at_term_next;
      comp         <= comp_next;
      on_mirror    <= on_mirror_next;
      last         <= last_next;
      step_pointer <= !comp_next || on_mirror_next;
      step_mirror  <= comp_next && on_mirror_next;
      mirror_ahead <= step(mirror, 1'b0, col_fast, span.limit.row, span.limit.col);
      if (start) begin
        pointer  <= next_first;
        ahead    <= next_ahead;
        mirror   <= next_mirror;
        term     <= next_term;
        up       <= next_up;
        col_fast <= next_cf;
      end else if (advance && step_pointer) begin
        pointer <= ahead;
        ahead   <= step(ahead, up, col_fast, span.limit.row, span.limit.col);
        if (step_mirror) mirror <= mirror_ahead;
      end
    end
  end

  assign addr = on_mirror ? mirror : pointer;

endmodule
