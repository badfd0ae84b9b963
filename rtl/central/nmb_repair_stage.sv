// Repair chain stage of one group

module nmb_repair_stage (
    input logic clk,
    input logic rst_n,

    // Commands from the repair unit, data from the unit or the previous group
    input logic capture_in,
    input logic shift_in,
    input logic update_in,
    input logic data_in,

    // To the group's collars
    output logic capture_out,
    output logic shift_out,
    output logic update_out,
    output logic data_out
);

  // Register the commands once per group to cut their fan-out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_out <= 1'b0;
      shift_out   <= 1'b0;
      update_out  <= 1'b0;
    end else begin
      capture_out <= capture_in;
      shift_out   <= shift_in;
      update_out  <= update_in;
    end
  end

  // The data flop is one more chain bit, shifted with the collars
  always_ff @(posedge clk) begin
    if (shift_out) begin
      data_out <= data_in;
    end
  end

endmodule
