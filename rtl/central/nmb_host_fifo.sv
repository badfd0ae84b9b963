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
    output logic [COUNT_W-1:0] count,
    output logic               filled
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  if (DEPTH < 2 || (1 << PTR_W) != DEPTH) begin : g_depth_check
    $error("nmb_host_fifo needs a power-of-two depth of at least two");
  end

  logic [WIDTH-1:0] storage   [DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] read_next;
  logic             do_push;
  logic             do_pop;
  logic             head_load;
  logic [WIDTH-1:0] head_next;

  assign do_push   = push && count != FULL;
  assign do_pop    = pop && filled;
  assign read_next = read_ptr + 1'b1;

  // Store the pushed word
  always_ff @(posedge clk) begin
    if (do_push) begin
      storage[write_ptr] <= push_data;
    end
  end

  // Hold the oldest word in a register, so that readers of the head start
  // from a flop and not from the read mux behind read_ptr. Below two words the
  // next head can only be the pushed word, and a pop that empties the FIFO may
  // load anything, so the level alone picks the data and push or pop only
  // enables the load.
  assign head_load = filled ? pop : push;
  assign head_next = (count <= COUNT_W'(1)) ? push_data : storage[read_next];

  always_ff @(posedge clk) begin
    if (head_load) begin
      head <= head_next;
    end
  end

  // Move the pointers and the level. filled repeats count != 0 in a flop, so
  // that the readers of the head start from a register and not from the
  // level's decode, which has many loads.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
      filled    <= 1'b0;
    end else begin
      if (do_push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (do_pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      if (do_push && !do_pop) begin
        count  <= count + 1'b1;
        filled <= 1'b1;
      end else if (do_pop && !do_push) begin
        count  <= count - 1'b1;
        filled <= count != COUNT_W'(1);
      end
    end
  end

endmodule
