// Fault campaign configuration

// Same RTL and field widths as the small build, with memories of 64 to 256
// words so that one RUN of March C over every background stays short.
package nmb_cfg;

  import nmb_geom_pkg::*;

  // Array size
  localparam int unsigned NUM_GROUPS        = 2;
  localparam int unsigned COLLARS_PER_GROUP = 8;
  localparam int unsigned NUM_MEMS          = NUM_GROUPS * COLLARS_PER_GROUP;

  // Largest memory
  localparam int unsigned MAX_WIDTH = 72;
  localparam int unsigned ADDR_W    = 12;
  localparam int unsigned BANK_W    = 2;
  localparam int unsigned ROW_W     = 10;
  localparam int unsigned COL_W     = 4;

  // Redundancy per memory
  localparam int unsigned SPARE_ROWS = 1;
  localparam int unsigned SPARE_COLS = 1;

  // Fail log entries per group
  localparam int unsigned LOG_DEPTH = 64;
  localparam int unsigned LOG_AW    = $clog2(LOG_DEPTH);

  // Word backgrounds, ceil(log2(MAX_WIDTH)) + 1
  localparam int unsigned NUM_BG = 8;

  // Memory instances, indexed by group * COLLARS_PER_GROUP + collar
  localparam geom_t GEOM[NUM_MEMS] = '{
    geom(16, 4, 1, 72, 1),  //  0: 64 words
    geom(17, 4, 2, 33, 2),  //  1: 136 words
    geom(32, 8, 1, 64, 3),  //  2: 256 words
    geom(16, 16, 1, 8, 1),  //  3: 256 words
    geom(20, 4, 2, 16, 2),  //  4: 160 words
    geom(24, 4, 1, 1, 3),  //  5: 96 words
    geom(16, 4, 4, 40, 1),  //  6: 256 words
    geom(50, 4, 1, 72, 2),  //  7: 200 words
    geom(16, 8, 1, 12, 3),  //  8: 128 words
    geom(33, 4, 1, 72, 1),  //  9: 132 words
    geom(16, 4, 2, 24, 2),  // 10: 128 words
    geom(64, 4, 1, 36, 3),  // 11: 256 words
    geom(18, 8, 1, 5, 1),  // 12: 144 words
    geom(25, 4, 2, 48, 2),  // 13: 200 words
    geom(16, 16, 1, 72, 3),  // 14: 256 words
    geom(40, 4, 1, 20, 1)  // 15: 160 words
  };

endpackage
