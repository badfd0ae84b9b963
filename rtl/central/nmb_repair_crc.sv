// Fuse segment CRC

module nmb_repair_crc
  import nmb_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               update,
    input  logic [FUSE_DW-1:0] word,
    output logic [       15:0] crc
);

  // Advance the CRC by one word, most significant bit first
  function automatic logic [15:0] next_crc(logic [15:0] value, logic [FUSE_DW-1:0] data);
    logic [15:0] result;
    result = value;
    for (int i = FUSE_DW - 1; i >= 0; i--) begin
      result = (result[15] ^ data[i]) ? ((result << 1) ^ FUSE_CRC_POLY) : (result << 1);
    end
    return result;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      crc <= FUSE_CRC_INIT;
    end else if (update) begin
      crc <= next_crc(crc, word);
    end
  end

endmodule
