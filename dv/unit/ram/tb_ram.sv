// RAM wrapper testbench

module tb_ram;

  import nmb_cfg::*;
  import nmb_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 100_000;

  // Fail log record and repair image widths of the small and the large build
  localparam int unsigned SMALL_RECORD_W = 89;
  localparam int unsigned LARGE_RECORD_W = 161;
  localparam int unsigned SMALL_IMAGE_W = 124;
  localparam int unsigned LARGE_IMAGE_W = 164;

  typedef struct packed {
    bit single_port;
    int unsigned depth;
    int unsigned width;
    int unsigned macro_depth;
    int unsigned macro_width;
  } lane_t;

  // Lanes: port kind, depth, width and the macro the wrapper should choose with
  // the macro body, 0 x 0 for the flop array
  localparam int unsigned LANES = 21;

  function automatic lane_t lane_config(int unsigned lane);
    case (lane)
      0: return '{1'b0, 16, 32, 0, 0};
      1: return '{1'b0, 64, 64, 0, 0};
      2: return '{1'b0, 64, SMALL_RECORD_W, 64, 64};
      3: return '{1'b0, 64, LARGE_RECORD_W, 64, 64};
      4: return '{1'b0, 128, 64, 128, 64};
      5: return '{1'b0, 32, 200, 32, 46};
      6: return '{1'b0, 300, 50, 128, 64};
      7: return '{1'b0, 1024, 8, 128, 64};
      8: return '{1'b1, 16, 8, 0, 0};
      9: return '{1'b1, 64, 64, 0, 0};
      10: return '{1'b1, 64, SMALL_RECORD_W, 128, 64};
      11: return '{1'b1, 256, 64, 256, 64};
      12: return '{1'b1, 2048, 8, 512, 8};
      13: return '{1'b1, 4096, 39, 2048, 39};
      14: return '{1'b1, 256, 200, 256, 256};
      15: return '{1'b1, 64, 256, 64, 256};
      16: return '{1'b1, 300, 30, 256, 32};
      17: return '{1'b1, 200, 128, 256, 128};
      18: return '{1'b1, 128, 48, 128, 64};
      19: return '{1'b0, 16, SMALL_IMAGE_W, 0, 0};
      default: return '{1'b0, 128, LARGE_IMAGE_W, 128, 64};
    endcase
  endfunction

  logic clk;
  logic start;
  logic [LANES-1:0] done;
  int unsigned errors[LANES];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam lane_t CONFIG = lane_config(lane);

    tb_ram_lane #(
        .SINGLE_PORT       (CONFIG.single_port),
        .DEPTH             (CONFIG.depth),
        .WIDTH             (CONFIG.width),
        .EXPECT_MACRO_DEPTH(CONFIG.macro_depth),
        .EXPECT_MACRO_WIDTH(CONFIG.macro_width)
    ) u_lane (
        .clk   (clk),
        .start (start),
        .done  (done[lane]),
        .errors(errors[lane])
    );
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "FAIL tb_ram: time-out after %0d cycles, lanes done %b", TIMEOUT_CYCLES, done);
  end

  initial begin
    int unsigned total;
    int unsigned record_w;

    start = 1'b0;
    repeat (2) @(posedge clk);

    // Make sure the lanes still cover this build's fail log record and image
    record_w = MAX_WIDTH + LOG_COUNT_W + ELEM_W + BG_W;
    $display("fail log record of this build: 64 x %0d", record_w);
    if (record_w != SMALL_RECORD_W && record_w != LARGE_RECORD_W) begin
      $fatal(1, "FAIL tb_ram: no lane has the fail log record width %0d", record_w);
    end
    $display("repair image of this build: %0d x %0d", NUM_MEMS, IMAGE_W);
    if (IMAGE_W != SMALL_IMAGE_W && IMAGE_W != LARGE_IMAGE_W) begin
      $fatal(1, "FAIL tb_ram: no lane has the repair image width %0d", IMAGE_W);
    end
`ifdef NMB_RAM_MACROS
    $display("body: macros where an array is over 4096 bits");
`else
    $display("body: flops");
`endif

    $display("starting %0d lanes", LANES);
    start = 1'b1;
    wait (&done);

    total = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      total += errors[lane];
    end
    if (total != 0) begin
      $fatal(1, "FAIL tb_ram: %0d errors", total);
    end
    $display("PASS tb_ram");
    $finish;
  end

endmodule
