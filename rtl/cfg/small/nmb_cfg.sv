// Small build configuration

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
    geom(1024,  4, 1,  72, 1),  //  0: 4096 words, weight 2
    geom(  25,  8, 2,  64, 2),  //  1: 400 words, weight 1
    geom(  32, 16, 1,  72, 3),  //  2: 512 words, weight 1
    geom(  16,  4, 4,  32, 1),  //  3: 256 words, weight 1
    geom( 100,  4, 1,  16, 2),  //  4: 400 words, weight 1
    geom_no_compare(  16,  4, 1,   8, 1),  //  5: 64 words, weight 1, no compare data
    geom(  64,  8, 1,  39, 3),  //  6: 512 words, weight 1
    geom(  24, 16, 2,  72, 2),  //  7: 768 words, weight 1
    geom(1000,  4, 1,  72, 3),  //  8: 4000 words, weight 2
    geom(  17,  4, 1,   1, 1),  //  9: 68 words, weight 1
    geom( 128,  8, 1,  72, 2),  // 10: 1024 words, weight 1
    geom(  33,  4, 2,  20, 3),  // 11: 264 words, weight 1
    geom(  16, 16, 4,  36, 1),  // 12: 1024 words, weight 1
    geom(  50,  8, 1,  72, 2),  // 13: 400 words, weight 1
    geom_no_compare(  20,  4, 1,  12, 3),  // 14: 80 words, weight 1, no compare data
    geom(  64,  4, 2,  48, 1)  // 15: 512 words, weight 1
  };

endpackage
