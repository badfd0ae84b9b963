// Return bus merge checker

module nmb_rbus_merge_chk #(
    parameter int unsigned INPUTS   = 8,
    parameter int unsigned STAGES   = 1,
    parameter int unsigned RESULT_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [  INPUTS-1:0][RESULT_W-1:0] inputs,
    input logic [RESULT_W-1:0]               merged
);

  logic [  INPUTS-1:0] valid;
  logic [RESULT_W-1:0] combined;

  always_comb begin
    combined = '0;
    for (int i = 0; i < INPUTS; i++) begin
      valid[i] = inputs[i][RESULT_W-1];
      combined = combined | inputs[i];
    end
  end

  // Only the addressed collar drives, every other one drives zeros
  a_one_driver :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(valid));

  for (genvar i = 0; i < INPUTS; i++) begin : g_input
    a_idle_zero :
    assert property (@(posedge clk) disable iff (!rst_n) !valid[i] |-> inputs[i] == '0);
  end

  // The merge is the OR of its inputs, one register per stage
  a_merge_delay :
  assert property (@(posedge clk) disable iff (!rst_n) ##STAGES merged == $past(combined, STAGES));

endmodule

bind nmb_rbus_merge nmb_rbus_merge_chk #(
    .INPUTS  (INPUTS),
    .STAGES  (STAGES),
    .RESULT_W($bits(result_t))
) u_rbus_merge_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .inputs(inputs),
    .merged(node[STAGES][0])
);
