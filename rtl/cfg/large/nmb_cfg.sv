// Large build configuration

package nmb_cfg;

  import nmb_geom_pkg::*;

  // Array size
  localparam int unsigned NUM_GROUPS        = 8;
  localparam int unsigned COLLARS_PER_GROUP = 16;
  localparam int unsigned NUM_MEMS          = NUM_GROUPS * COLLARS_PER_GROUP;

  // Largest memory
  localparam int unsigned MAX_WIDTH = 144;
  localparam int unsigned ADDR_W    = 14;
  localparam int unsigned BANK_W    = 2;
  localparam int unsigned ROW_W     = 12;
  localparam int unsigned COL_W     = 4;

  // Redundancy per memory
  localparam int unsigned SPARE_ROWS = 2;
  localparam int unsigned SPARE_COLS = 2;

  // Fail log entries per group
  localparam int unsigned LOG_DEPTH = 64;
  localparam int unsigned LOG_AW    = $clog2(LOG_DEPTH);

  // Word backgrounds, ceil(log2(MAX_WIDTH)) + 1
  localparam int unsigned NUM_BG = 9;

  // Memory instances, indexed by group * COLLARS_PER_GROUP + collar
  localparam geom_t GEOM[NUM_MEMS] = '{
    geom(1024, 16, 1, 144, 3),  //   0: 16384 words, weight 10
    geom(  16,  4, 1,   8, 1),  //   1: 64 words, weight 1
    geom(  17,  4, 1,  16, 2),  //   2: 68 words, weight 1
    geom(  16,  4, 1,  32, 3),  //   3: 64 words, weight 1
    geom(  18,  4, 1, 144, 1),  //   4: 72 words, weight 1
    geom(  16,  8, 1,  72, 2),  //   5: 128 words, weight 1
    geom(  16,  4, 2,  36, 3),  //   6: 128 words, weight 1
    geom(  19,  4, 1,  64, 1),  //   7: 76 words, weight 1
    geom(  16,  4, 1,   1, 2),  //   8: 64 words, weight 1
    geom(  16, 16, 1,  20, 3),  //   9: 256 words, weight 1
    geom(  21,  4, 1,  72, 1),  //  10: 84 words, weight 1
    geom(  16,  4, 4,  12, 2),  //  11: 256 words, weight 1
    geom(  16,  4, 1, 100, 3),  //  12: 64 words, weight 1
    geom_no_compare(  22,  4, 1,  48, 1),  //  13: 88 words, weight 1, no compare data
    geom(  16,  8, 1, 144, 2),  //  14: 128 words, weight 1
    geom(  16,  4, 1,  72, 2),  //  15: 64 words, weight 1
    geom( 256,  4, 4,  72, 2),  //  16: 4096 words, weight 2
    geom(1000,  4, 1,  72, 3),  //  17: 4000 words, weight 2
    geom(  64, 16, 2, 144, 1),  //  18: 2048 words, weight 2
    geom( 512,  4, 1, 128, 2),  //  19: 2048 words, weight 2
    geom( 200,  8, 1, 144, 3),  //  20: 1600 words, weight 1
    geom( 256,  4, 1, 144, 1),  //  21: 1024 words, weight 1
    geom(  96,  8, 1, 100, 2),  //  22: 768 words, weight 1
    geom(  64,  8, 1,  64, 3),  //  23: 512 words, weight 1
    geom(  40,  4, 2,  72, 1),  //  24: 320 words, weight 1
    geom(  64,  4, 1,  32, 2),  //  25: 256 words, weight 1
    geom(  32,  8, 1, 144, 3),  //  26: 256 words, weight 1
    geom(  16, 16, 1,  80, 1),  //  27: 256 words, weight 1
    geom(  33,  4, 1,  16, 2),  //  28: 132 words, weight 1
    geom(  16,  4, 2,  64, 3),  //  29: 128 words, weight 1
    geom(  16,  4, 1,   8, 1),  //  30: 64 words, weight 1
    geom(  20,  4, 1,   1, 2),  //  31: 80 words, weight 1
    geom(1024,  4, 1,  72, 3),  //  32: 4096 words, weight 2
    geom(1000,  4, 1,  72, 1),  //  33: 4000 words, weight 2
    geom( 128, 16, 1, 144, 2),  //  34: 2048 words, weight 2
    geom( 512,  4, 1, 128, 3),  //  35: 2048 words, weight 2
    geom( 200,  8, 1, 144, 1),  //  36: 1600 words, weight 1
    geom_no_compare( 256,  4, 1, 144, 2),  //  37: 1024 words, weight 1, no compare data
    geom(  96,  8, 1, 100, 3),  //  38: 768 words, weight 1
    geom(  64,  8, 1,  64, 1),  //  39: 512 words, weight 1
    geom(  40,  4, 2,  72, 2),  //  40: 320 words, weight 1
    geom(  64,  4, 1,  32, 3),  //  41: 256 words, weight 1
    geom(  32,  8, 1, 144, 1),  //  42: 256 words, weight 1
    geom(  16, 16, 1,  80, 2),  //  43: 256 words, weight 1
    geom(  33,  4, 1,  16, 3),  //  44: 132 words, weight 1
    geom(  16,  4, 2,  64, 1),  //  45: 128 words, weight 1
    geom(  16,  4, 1,   8, 2),  //  46: 64 words, weight 1
    geom(  20,  4, 1,   1, 3),  //  47: 80 words, weight 1
    geom( 256,  4, 4,  72, 1),  //  48: 4096 words, weight 2
    geom(1000,  4, 1,  72, 2),  //  49: 4000 words, weight 2
    geom(  64, 16, 2, 144, 3),  //  50: 2048 words, weight 2
    geom( 512,  4, 1, 128, 1),  //  51: 2048 words, weight 2
    geom( 200,  8, 1, 144, 2),  //  52: 1600 words, weight 1
    geom( 256,  4, 1, 144, 3),  //  53: 1024 words, weight 1
    geom(  96,  8, 1, 100, 1),  //  54: 768 words, weight 1
    geom(  64,  8, 1,  64, 2),  //  55: 512 words, weight 1
    geom(  40,  4, 2,  72, 3),  //  56: 320 words, weight 1
    geom(  64,  4, 1,  32, 1),  //  57: 256 words, weight 1
    geom(  32,  8, 1, 144, 2),  //  58: 256 words, weight 1
    geom(  16, 16, 1,  80, 3),  //  59: 256 words, weight 1
    geom(  33,  4, 1,  16, 1),  //  60: 132 words, weight 1
    geom(  16,  4, 2,  64, 2),  //  61: 128 words, weight 1
    geom(  16,  4, 1,   8, 3),  //  62: 64 words, weight 1
    geom(  20,  4, 1,   1, 1),  //  63: 80 words, weight 1
    geom(1024,  4, 1,  72, 2),  //  64: 4096 words, weight 2
    geom(1000,  4, 1,  72, 3),  //  65: 4000 words, weight 2
    geom( 128, 16, 1, 144, 1),  //  66: 2048 words, weight 2
    geom( 512,  4, 1, 128, 2),  //  67: 2048 words, weight 2
    geom( 200,  8, 1, 144, 3),  //  68: 1600 words, weight 1
    geom( 256,  4, 1, 144, 1),  //  69: 1024 words, weight 1
    geom(  96,  8, 1, 100, 2),  //  70: 768 words, weight 1
    geom(  64,  8, 1,  64, 3),  //  71: 512 words, weight 1
    geom(  40,  4, 2,  72, 1),  //  72: 320 words, weight 1
    geom(  64,  4, 1,  32, 2),  //  73: 256 words, weight 1
    geom(  32,  8, 1, 144, 3),  //  74: 256 words, weight 1
    geom(  16, 16, 1,  80, 1),  //  75: 256 words, weight 1
    geom(  33,  4, 1,  16, 2),  //  76: 132 words, weight 1
    geom(  16,  4, 2,  64, 3),  //  77: 128 words, weight 1
    geom(  16,  4, 1,   8, 1),  //  78: 64 words, weight 1
    geom(  20,  4, 1,   1, 2),  //  79: 80 words, weight 1
    geom( 256,  4, 4,  72, 3),  //  80: 4096 words, weight 2
    geom(1000,  4, 1,  72, 1),  //  81: 4000 words, weight 2
    geom(  64, 16, 2, 144, 2),  //  82: 2048 words, weight 2
    geom( 512,  4, 1, 128, 3),  //  83: 2048 words, weight 2
    geom( 200,  8, 1, 144, 1),  //  84: 1600 words, weight 1
    geom( 256,  4, 1, 144, 2),  //  85: 1024 words, weight 1
    geom(  96,  8, 1, 100, 3),  //  86: 768 words, weight 1
    geom(  64,  8, 1,  64, 1),  //  87: 512 words, weight 1
    geom(  40,  4, 2,  72, 2),  //  88: 320 words, weight 1
    geom(  64,  4, 1,  32, 3),  //  89: 256 words, weight 1
    geom_no_compare(  32,  8, 1, 144, 1),  //  90: 256 words, weight 1, no compare data
    geom(  16, 16, 1,  80, 2),  //  91: 256 words, weight 1
    geom(  33,  4, 1,  16, 3),  //  92: 132 words, weight 1
    geom(  16,  4, 2,  64, 1),  //  93: 128 words, weight 1
    geom(  16,  4, 1,   8, 2),  //  94: 64 words, weight 1
    geom(  20,  4, 1,   1, 3),  //  95: 80 words, weight 1
    geom(1024,  4, 1,  72, 1),  //  96: 4096 words, weight 2
    geom(1000,  4, 1,  72, 2),  //  97: 4000 words, weight 2
    geom( 128, 16, 1, 144, 3),  //  98: 2048 words, weight 2
    geom( 512,  4, 1, 128, 1),  //  99: 2048 words, weight 2
    geom( 200,  8, 1, 144, 2),  // 100: 1600 words, weight 1
    geom( 256,  4, 1, 144, 3),  // 101: 1024 words, weight 1
    geom(  96,  8, 1, 100, 1),  // 102: 768 words, weight 1
    geom(  64,  8, 1,  64, 2),  // 103: 512 words, weight 1
    geom(  40,  4, 2,  72, 3),  // 104: 320 words, weight 1
    geom(  64,  4, 1,  32, 1),  // 105: 256 words, weight 1
    geom(  32,  8, 1, 144, 2),  // 106: 256 words, weight 1
    geom(  16, 16, 1,  80, 3),  // 107: 256 words, weight 1
    geom(  33,  4, 1,  16, 1),  // 108: 132 words, weight 1
    geom(  16,  4, 2,  64, 2),  // 109: 128 words, weight 1
    geom(  16,  4, 1,   8, 3),  // 110: 64 words, weight 1
    geom(  20,  4, 1,   1, 1),  // 111: 80 words, weight 1
    geom( 256,  4, 4,  72, 2),  // 112: 4096 words, weight 2
    geom(1000,  4, 1,  72, 3),  // 113: 4000 words, weight 2
    geom(  64, 16, 2, 144, 1),  // 114: 2048 words, weight 2
    geom( 512,  4, 1, 128, 2),  // 115: 2048 words, weight 2
    geom( 200,  8, 1, 144, 3),  // 116: 1600 words, weight 1
    geom( 256,  4, 1, 144, 1),  // 117: 1024 words, weight 1
    geom(  96,  8, 1, 100, 2),  // 118: 768 words, weight 1
    geom(  64,  8, 1,  64, 3),  // 119: 512 words, weight 1
    geom(  40,  4, 2,  72, 1),  // 120: 320 words, weight 1
    geom(  64,  4, 1,  32, 2),  // 121: 256 words, weight 1
    geom(  32,  8, 1, 144, 3),  // 122: 256 words, weight 1
    geom(  16, 16, 1,  80, 1),  // 123: 256 words, weight 1
    geom(  33,  4, 1,  16, 2),  // 124: 132 words, weight 1
    geom(  16,  4, 2,  64, 3),  // 125: 128 words, weight 1
    geom(  16,  4, 1,   8, 1),  // 126: 64 words, weight 1
    geom(  20,  4, 1,   1, 2)  // 127: 80 words, weight 1
  };

endpackage
