// ASAP7 fakeregfile_128x64 model

module fakeregfile_128x64 (
    input logic wclk,
    input logic wen_in,
    input logic [6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in,
    input logic rclk,
    input logic ren_in,
    input logic [6:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [63:0] array[128];

  // Write the bits whose mask bit is set. The Liberty gives no mask polarity,
  // and the RAM wrapper drives all ones.
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      array[waddr_in] <= (array[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read at the clock edge. The Liberty gives rdata_out no value after an edge
  // without a read, so X is driven there. A read and a write of one word at one
  // edge return the old word, a case the Liberty leaves open.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= array[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
