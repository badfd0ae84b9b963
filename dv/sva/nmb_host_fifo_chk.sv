// Host FIFO checker

module nmb_host_fifo_chk #(
    parameter int unsigned WIDTH   = 64,
    parameter int unsigned DEPTH   = 8,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop,
    input logic [  WIDTH-1:0] head,
    input logic [COUNT_W-1:0] count,
    input logic               filled
);

  logic [COUNT_W-1:0]            model_count;
  logic [  DEPTH-1:0][WIDTH-1:0] model_words;

  // Follow the words in order, head at index 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      model_count <= model_count + COUNT_W'(push) - COUNT_W'(pop);
      for (int i = 0; i < DEPTH; i++) begin
        if (pop) begin
          model_words[i] <= (i + 1 < DEPTH) ? model_words[i+1] : model_words[i];
        end
        if (push && i == int'(model_count) - int'(pop)) begin
          model_words[i] <= push_data;
        end
      end
    end
  end

  // Writer keeps to the level
  a_fifo_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> model_count < COUNT_W'(DEPTH));

  a_fifo_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> model_count != '0);

  // Same level and head as the reference, so no word is lost, repeated or reordered
  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count);

  a_fifo_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_fifo_filled :
  assert property (@(posedge clk) disable iff (!rst_n) filled == (model_count != '0));

  a_fifo_head :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 || head == model_words[0]);

endmodule

bind nmb_host_fifo nmb_host_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .head     (head),
    .count    (count),
    .filled   (filled)
);
