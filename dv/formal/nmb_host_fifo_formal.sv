// Host FIFO proof harness

module nmb_host_fifo_formal #(
    parameter int unsigned WIDTH = 3,
    parameter int unsigned DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [  WIDTH-1:0]            head;
  logic [COUNT_W-1:0]            count;
  logic                          filled;
  logic                          started;
  logic [COUNT_W-1:0]            model_count;
  logic [  DEPTH-1:0][WIDTH-1:0] model_words;

  nmb_host_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .head     (head),
      .count    (count),
      .filled   (filled)
  );

  // Start in reset
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume property (@(posedge clk) started || !rst_n);

  // Keep to the host's own rules, no push when full and no pop when empty
  assume property (@(posedge clk) !push || model_count < COUNT_W'(DEPTH) || !rst_n);
  assume property (@(posedge clk) !pop || model_count != '0 || !rst_n);

  // Reference queue, head at index 0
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

  // Compare level and head with the reference
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_count : assert (count == model_count);
      a_bounded : assert (count <= COUNT_W'(DEPTH));
      a_filled : assert (filled == (model_count != '0));
      a_head : assert (count == '0 || head == model_words[0]);
    end
  end

  // Reach full, empty again after full, and a push that replaces the last word
  logic was_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      was_full <= 1'b0;
    end else if (count == COUNT_W'(DEPTH)) begin
      was_full <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_full : cover (count == COUNT_W'(DEPTH));
      c_drained : cover (was_full && count == '0);
      c_pass_head : cover (count == COUNT_W'(1) && push && pop);
    end
  end

endmodule
