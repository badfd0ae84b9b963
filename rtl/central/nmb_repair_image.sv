// Repair image RAM and its ports

module nmb_repair_image
  import nmb_pkg::*;
  import nmb_cfg::*;
(
    input logic clk,
    input logic rst_n,

    // Scheduler side, open while no sequence owns the RAM
    input  logic               open,
    input  logic               host_rd_valid,
    input  logic   [MEM_W-1:0] host_rd_mem,
    output logic               host_rd_data_valid,
    output image_t             host_rd_data,
    input  logic               host_wr_valid,
    input  logic   [MEM_W-1:0] host_wr_mem,
    input  image_t             host_wr_data,

    // Sequence side, read data one cycle after the read
    input  logic               seq_rd_en,
    input  logic   [MEM_W-1:0] seq_rd_mem,
    output image_t             seq_rd_data,
    input  logic               seq_wr_en,
    input  logic   [MEM_W-1:0] seq_wr_mem,
    input  image_t             seq_wr_data
);

  logic host_rd;
  logic host_wr;
  logic ram_rd_en;
  logic [MEM_W-1:0] ram_rd_addr;
  logic ram_wr_en;
  logic [MEM_W-1:0] ram_wr_addr;
  image_t ram_wr_data;
  image_t ram_rd_data;
  logic host_pending_q;
  logic forward_q;
  image_t forward_data_q;

  assign host_rd = open && host_rd_valid;
  assign host_wr = open && host_wr_valid;

  // Select the RAM's owner
  always_comb begin
    if (open) begin
      ram_rd_en   = host_rd;
      ram_rd_addr = host_rd_mem;
      ram_wr_en   = host_wr;
      ram_wr_addr = host_wr_mem;
      ram_wr_data = host_wr_data;
    end else begin
      ram_rd_en   = seq_rd_en;
      ram_rd_addr = seq_rd_mem;
      ram_wr_en   = seq_wr_en;
      ram_wr_addr = seq_wr_mem;
      ram_wr_data = seq_wr_data;
    end
  end

  nmb_ram_1r1w #(
      .DEPTH(NUM_MEMS),
      .WIDTH(IMAGE_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  assign seq_rd_data = ram_rd_data;

  // Forward a write of the read's own cycle, as the RAM returns the old entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_pending_q     <= 1'b0;
      host_rd_data_valid <= 1'b0;
    end else begin
      host_pending_q     <= host_rd;
      host_rd_data_valid <= host_pending_q;
    end
  end

  always_ff @(posedge clk) begin
    if (host_rd) begin
      forward_q      <= host_wr && host_wr_mem == host_rd_mem;
      forward_data_q <= host_wr_data;
    end
    if (host_pending_q) begin
      host_rd_data <= forward_q ? forward_data_q : ram_rd_data;
    end
  end

endmodule
