// Single-port RAM wrapper

module nmb_ram_1rw #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] array[DEPTH];

  // Access the array, read data one cycle later. A write leaves rd_data as it was.
  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        array[addr] <= wr_data;
      end else begin
        rd_data <= array[addr];
      end
    end
  end

endmodule
