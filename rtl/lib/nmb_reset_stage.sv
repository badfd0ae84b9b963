// Reset tree stage

module nmb_reset_stage (
    input  logic clk,
    input  logic reset_in,
    output logic reset_out
);

  // Keep every stage apart, because equal leaves would otherwise be joined into
  // one flop that drives the whole die. The flop has no reset of its own, since
  // it samples the reset, and two cycles of por_n low flush the tree.
  (* keep *) logic held;

  always_ff @(posedge clk) begin
    held <= reset_in;
  end

  assign reset_out = held;

endmodule
