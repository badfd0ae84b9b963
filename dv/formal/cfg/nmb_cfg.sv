// Proof configuration

package nmb_cfg;

  import nmb_geom_pkg::*;

  // Array size
  localparam int unsigned NUM_GROUPS        = 1;
  localparam int unsigned COLLARS_PER_GROUP = 2;
  localparam int unsigned NUM_MEMS          = NUM_GROUPS * COLLARS_PER_GROUP;

  // Largest memory
  localparam int unsigned MAX_WIDTH = 4;
  localparam int unsigned ADDR_W    = 5;
  localparam int unsigned BANK_W    = 1;
  localparam int unsigned ROW_W     = 2;
  localparam int unsigned COL_W     = 2;

  // Redundancy per memory, as in the small build
  localparam int unsigned SPARE_ROWS = 1;
  localparam int unsigned SPARE_COLS = 1;

  // Fail log entries per group
  localparam int unsigned LOG_DEPTH = 8;
  localparam int unsigned LOG_AW    = $clog2(LOG_DEPTH);

  // Word backgrounds, ceil(log2(MAX_WIDTH)) + 1
  localparam int unsigned NUM_BG = 3;

  // Memory instances
  localparam geom_t GEOM[NUM_MEMS] = '{geom(4, 4, 2, 4, 1), geom(4, 4, 2, 3, 2)};

endpackage
