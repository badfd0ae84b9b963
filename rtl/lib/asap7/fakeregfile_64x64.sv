// Simulation model of the ASAP7 fakeregfile_64x64 macro

module fakeregfile_64x64 (
    input logic wclk,
    input logic wen_in,
    input logic [5:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in,
    input logic rclk,
    input logic ren_in,
    input logic [5:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [63:0] array[64];

  // Write the bits whose mask bit is 1. The Liberty gives no mask polarity, and
  // the RAM wrapper assumes this one when it drives all ones.
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      array[waddr_in] <= (array[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Register the read word at the rising edge of rclk, as the Liberty times
  // rdata_out. A read and a write of one word at the same edge return the old
  // word, which the Liberty does not state. It gives rdata_out no value after an
  // edge without a read, so the model drives X there and the RAM wrapper keeps
  // its own copy.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= array[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
