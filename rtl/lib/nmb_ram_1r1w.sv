// Two-port RAM wrapper

module nmb_ram_1r1w #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] array[DEPTH];

  // Write port
  always_ff @(posedge clk) begin
    if (wr_en) begin
      array[wr_addr] <= wr_data;
    end
  end

  // Read port, one cycle. A read and a write of one address at the same edge
  // return the old word, so a caller that needs the new one must forward it.
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= array[rd_addr];
    end
  end

endmodule
