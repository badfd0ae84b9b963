// ASAP7 fakeram7_128x64 model

module fakeram7_128x64 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [6:0] addr_in,
    input logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] array[128];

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
