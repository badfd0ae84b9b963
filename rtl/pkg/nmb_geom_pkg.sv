// Memory geometry record

package nmb_geom_pkg;

  // One hard memory instance as seen from its collar
  typedef struct packed {
    logic [12:0] rows;       // 16 .. 4096, need not be a power of two
    logic [2:0]  col_bits;   // column mux 4, 8 or 16 as 2, 3 or 4
    logic [1:0]  bank_bits;  // banks 1, 2 or 4 as 0, 1 or 2
    logic [7:0]  width;      // data bits, 1 .. 144
    logic [1:0]  latency;    // read latency 1 .. 3
    logic [3:0]  weight;     // default power weight 1 .. 15
    logic        compare;    // 0: no compare data, the memory runs in signature mode
  } geom_t;

  // Apply the default weight rule: one unit per 2^18 bits, plus one, at most 15
  function automatic int unsigned weight_rule(int unsigned words, int unsigned width);
    int unsigned w;
    w = 1 + ((words * width) >> 18);
    return (w > 15) ? 15 : w;
  endfunction

  // Build a record from readable values
  function automatic geom_t geom(int unsigned rows, int unsigned col_mux, int unsigned banks,
                                 int unsigned width, int unsigned latency);
    geom_t g;
    g.rows      = 13'(rows);
    g.col_bits  = 3'($clog2(col_mux));
    g.bank_bits = 2'($clog2(banks));
    g.width     = 8'(width);
    g.latency   = 2'(latency);
    g.weight    = 4'(weight_rule(rows * col_mux * banks, width));
    g.compare   = 1'b1;
    return g;
  endfunction

  // Build a record of a memory without compare data
  function automatic geom_t geom_no_compare(int unsigned rows, int unsigned col_mux,
                                            int unsigned banks, int unsigned width,
                                            int unsigned latency);
    geom_t g;
    g = geom(rows, col_mux, banks, width, latency);
    g.compare = 1'b0;
    return g;
  endfunction

  // Count valid words
  function automatic int unsigned geom_words(geom_t g);
    return int'(g.rows) << (int'(g.col_bits) + int'(g.bank_bits));
  endfunction

  // Count row address bits
  function automatic int unsigned geom_row_bits(geom_t g);
    return $clog2(int'(g.rows));
  endfunction

endpackage
