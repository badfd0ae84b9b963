// ASAP7 fakeram7_64x256 model

module fakeram7_64x256 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] array[64];

  // Write the word
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      array[addr_in] <= wd_in;
    end
  end

  // Read at the clock edge. The Liberty gives rd_out no value after a write or
  // an idle edge, so X is driven there.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= array[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
