// Host flop FIFO

module nmb_host_fifo #(
    parameter int unsigned WIDTH   = 64,
    parameter int unsigned DEPTH   = 8,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] head,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  if (DEPTH < 2 || (1 << PTR_W) != DEPTH) begin : g_depth_check
    $error("nmb_host_fifo needs a power-of-two depth of at least two");
  end

  logic [WIDTH-1:0] storage   [DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic             do_push;
  logic             do_pop;

  assign do_push = push && count != FULL;
  assign do_pop  = pop && count != '0;
  assign head    = storage[read_ptr];

  // Store the pushed word
  always_ff @(posedge clk) begin
    if (do_push) begin
      storage[write_ptr] <= push_data;
    end
  end

  // Move the pointers and the level
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (do_push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (do_pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      if (do_push && !do_pop) begin
        count <= count + 1'b1;
      end else if (do_pop && !do_push) begin
        count <= count - 1'b1;
      end
    end
  end

endmodule
