// Redundancy analysis definitions

package nmb_bira_pkg;

  import nmb_cfg::*;
  import nmb_pkg::*;

  // A word that is not a must-repair row holds at most SPARE_COLS points, and
  // the front end extracts them as its lowest and highest failing bit.
  localparam int unsigned WORD_POINTS = 2;

  // Spare counts, and point counts on one line of the CAM plus one word
  localparam int unsigned SPARE_CNT_W = 3;
  localparam int unsigned POINT_CNT_W = $clog2(CAM_DEPTH + WORD_POINTS + 1);

  // Saturating failing-bit count of a word: 0, 1, 2 or more
  localparam int unsigned BITS_CNT_W = 2;

  // Words waiting for the must-repair stage, enough for every stall of one job
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_AW = 3;

  // Solve orders: every arrangement of the spare rows and columns
  localparam int unsigned STEPS = SPARE_ROWS + SPARE_COLS;

  function automatic int unsigned count_orders();
    int unsigned total;
    total = 0;
    for (int unsigned code = 0; code < (1 << STEPS); code++) begin
      if ($countones(code) == SPARE_COLS) total++;
    end
    return total;
  endfunction

  localparam int unsigned ORDERS = count_orders();

  // Bit s of an order is set when step s takes a spare column. Orders are
  // numbered by their code, so the order that takes every row first is 0.
  function automatic logic [ORDERS-1:0][STEPS-1:0] order_table();
    logic [ORDERS-1:0][STEPS-1:0] table_bits;
    int unsigned index;
    table_bits = '0;
    index = 0;
    for (int unsigned code = 0; code < (1 << STEPS); code++) begin
      if ($countones(code) == SPARE_COLS) begin
        for (int unsigned s = 0; s < STEPS; s++) begin
          table_bits[index][s] = code[STEPS-1-s];
        end
        index++;
      end
    end
    return table_bits;
  endfunction

  localparam logic [ORDERS-1:0][STEPS-1:0] ORDER_TABLE = order_table();

  // Worst case from finish to done: four cycles to reach the must-repair
  // stage, one stall per allocation and one more for each column taken by a
  // word that also writes a point, one cycle to write the last point, one
  // cycle per solve step, then scoring, the order choice and the result
  // register.
  localparam int unsigned BIRA_SOLVE_CYCLES = 4 + STEPS + SPARE_COLS + 1 + STEPS + 3;

  // A failing word after the front end
  typedef struct packed {
    logic [RADDR_W-1:0]                line;
    logic                              wide;
    logic [WORD_POINTS-1:0]            bit_valid;
    logic [WORD_POINTS-1:0][BIT_W-1:0] bits;
  } pword_t;

endpackage
