// March engine testbench

module tb_march;

  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;

  localparam int unsigned LANES = NUM_GROUPS + 1;
  localparam int unsigned MAX_ERROR = 20;

  // Geometries beyond the build tables: every column mux and bank count, odd and even rows
  function automatic geom_t corner(int unsigned i);
    int unsigned width;
    width = 1 + (i * 37) % MAX_WIDTH;
    case (i)
      0:       return geom(1021, 4, 1, width, 1);
      1:       return geom(17, 4, 2, width, 2);
      2:       return geom(18, 4, 4, width, 3);
      3:       return geom(19, 8, 1, width, 1);
      4:       return geom(20, 8, 2, width, 2);
      5:       return geom(21, 8, 4, width, 3);
      6:       return geom(22, 16, 1, width, 1);
      7:       return geom(25, 16, 4, width, 2);
      8:       return geom(23, 16, 2, width, 3);
      9:       return geom(31, 4, 1, width, 1);
      10:      return geom(63, 8, 1, width, 2);
      11:      return geom(127, 16, 1, width, 3);
      12:      return geom(255, 4, 2, width, 1);
      13:      return geom(16, 4, 1, width, 2);
      14:      return geom(333, 8, 1, width, 3);
      default: return geom(24, 16, 4, width, 1);
    endcase
  endfunction

  // Group 0 of this table holds the corners, the small build uses the first eight
  localparam geom_t CORNER_GEOM[NUM_MEMS] = '{
      0: corner(0),
      1: corner(1),
      2: corner(2),
      3: corner(3),
      4: corner(4),
      5: corner(5),
      6: corner(6),
      7: corner(7),
      8: corner(8),
      9: corner(9),
      10: corner(10),
      11: corner(11),
      12: corner(12),
      13: corner(13),
      14: corner(14),
      15: corner(15),
      default: corner(13)
  };

  logic clk;
  logic rst_n;
  int   random_jobs;
  bit   long_pause;
  bit   done        [LANES];
  int   errors      [LANES];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // One lane per group of the build, and one on the corner geometries
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    tb_march_lane #(
        .CORNERS   (1'b0),
        .GROUP     (g),
        .GEOM_TABLE(nmb_cfg::GEOM)
    ) u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .random_jobs(random_jobs),
        .long_pause (long_pause && g == 0),
        .done       (done[g]),
        .errors     (errors[g])
    );
  end

  tb_march_lane #(
      .CORNERS   (1'b1),
      .GROUP     (0),
      .GEOM_TABLE(CORNER_GEOM)
  ) u_corner (
      .clk        (clk),
      .rst_n      (rst_n),
      .random_jobs(random_jobs),
      .long_pause (1'b0),
      .done       (done[NUM_GROUPS]),
      .errors     (errors[NUM_GROUPS])
  );

  function automatic int total_errors();
    int n;
    n = 0;
    foreach (errors[i]) n += errors[i];
    return n;
  endfunction

  function automatic bit all_done();
    foreach (done[i]) if (!done[i]) return 0;
    return 1;
  endfunction

  initial begin
    int unsigned seed;
    longint      limit;
    longint      cycles;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("user_jobs=%d", random_jobs)) random_jobs = 6;
    long_pause = $test$plusargs("long_pause");
    limit = long_pause ? 64'd5_000_000 : 64'd3_000_000;
    $display("tb_march: %0d groups of %0d collars, %0d random user jobs per lane%s", NUM_GROUPS,
             COLLARS_PER_GROUP, random_jobs, long_pause ? ", long pause only" : "");

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n  = 1'b1;

    cycles = 0;
    while (!all_done()) begin
      @(negedge clk);
      cycles++;
      if (cycles % 100000 == 0)
        $display("tb_march: %0d cycles, %0d errors", cycles, total_errors());
      if (total_errors() > MAX_ERROR) begin
        $display("FAIL: tb_march stopped after %0d errors", total_errors());
        $fatal(1, "too many errors");
      end
      if (cycles > limit) begin
        $display("FAIL: tb_march timed out after %0d cycles", cycles);
        $fatal(1, "time-out");
      end
    end

    if (total_errors() != 0) begin
      $display("FAIL: tb_march with %0d errors in %0d cycles", total_errors(), cycles);
      $fatal(1, "errors");
    end
    $display("PASS: tb_march, %0d cycles", cycles);
    $finish;
  end

endmodule
