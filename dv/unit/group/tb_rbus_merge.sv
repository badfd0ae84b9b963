// Return bus merge testbench

module tb_rbus_merge;
  import nmb_cfg::*;

  localparam longint unsigned TEST_TIMEOUT = 200_000;

  logic clk = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Arities and input counts around the build's own
  localparam int unsigned CASES = 6;
  localparam int unsigned CASE_INPUTS[CASES] = '{COLLARS_PER_GROUP, COLLARS_PER_GROUP, 16, 5, 2, 1};
  localparam int unsigned CASE_ARITY[CASES] = '{4, 2, 4, 3, 4, 4};

  logic [CASES-1:0] done;
  int unsigned errors[CASES];

  for (genvar k = 0; k < CASES; k++) begin : g_case
    tb_rbus_merge_case #(
        .INPUTS(CASE_INPUTS[k]),
        .ARITY (CASE_ARITY[k])
    ) u_case (
        .clk   (clk),
        .done  (done[k]),
        .errors(errors[k])
    );
  end

  always @(posedge clk) begin
    if (cycle == TEST_TIMEOUT) $fatal(1, "rbus_merge: cycle watchdog, %0d cycles", cycle);
  end

  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    foreach (errors[k]) total += errors[k];
    if (total != 0) $fatal(1, "rbus_merge tb failed with %0d errors", total);
    $display("PASS: rbus_merge tb, %0d cycles", cycle);
    $finish;
  end

endmodule
