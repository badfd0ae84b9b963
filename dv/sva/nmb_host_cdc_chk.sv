// JTAG push crossing checker

module nmb_host_cdc_chk (
    input logic        tck,
    input logic        cmd_update,
    input logic [63:0] cmd_shifted,
    input logic        clk,
    input logic        rst_n,
    input logic        jtag_cmd_take,
    input logic [63:0] jtag_cmd
);

  int unsigned              updates;
  int unsigned              raised;
  int unsigned              stale;
  int unsigned              taken_last;
  int unsigned              taken_before;
  logic        [3:0][63:0] words;
  logic        [3:0]       written_in_reset;

  int unsigned              take_id;
  logic                     take_known;
  logic                     take_repeated;
  logic                     take_in_reset;

  // Count from power-up, across every reset
  initial begin
    updates      = 0;
    raised       = 0;
    stale        = 0;
    taken_last   = 0;
    taken_before = 0;
  end

  // Number every Update-DR, its request being up by the next tck edge
  always @(posedge tck) begin
    raised <= updates;
    if (cmd_update) begin
      words[2'(updates+1)]            <= cmd_shifted;
      written_in_reset[2'(updates+1)] <= !rst_n;
      updates                         <= updates + 1;
    end
  end

  // A clk reset makes every raised request stale
  always @(posedge clk) begin
    if (!rst_n) begin
      stale <= raised;
    end
  end

  // Match a take with one of the last two writes, a newer one while the
  // older is still crossing being dropped. Equal words cannot be told apart,
  // so an untaken write that may be pushed is preferred, and a repeat is
  // flagged only when every matching write was taken.
  always_comb begin
    logic allowed;
    take_known    = 1'b0;
    take_repeated = 1'b0;
    take_id       = 0;
    allowed       = 1'b0;
    for (int unsigned id = (updates > 1) ? updates - 1 : 1; id <= updates; id++) begin
      if (id != 0 && words[2'(id)] == jtag_cmd) begin
        if (id == taken_last || id == taken_before) begin
          take_repeated = 1'b1;
        end else if (!allowed) begin
          take_known = 1'b1;
          take_id    = id;
          allowed    = !written_in_reset[2'(id)] && id > stale;
        end
      end
    end
    take_repeated = take_repeated && !take_known;
    take_in_reset = take_known && written_in_reset[2'(take_id)];
  end

  always @(posedge clk) begin
    if (rst_n && jtag_cmd_take && take_known) begin
      taken_last   <= take_id;
      taken_before <= taken_last;
    end
  end

  // Push only a written word, at most once, never one written in reset
  // and never across a clk reset once its request is up
  a_cdc_push_written :
  assert property (@(posedge clk) disable iff (!rst_n) jtag_cmd_take |-> take_known || take_repeated);

  a_cdc_push_once :
  assert property (@(posedge clk) disable iff (!rst_n) jtag_cmd_take |-> !take_repeated);

  a_cdc_push_not_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) jtag_cmd_take |-> !take_in_reset);

  a_cdc_push_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n) jtag_cmd_take && take_known |-> take_id > stale);

endmodule

bind nmb_host_cdc nmb_host_cdc_chk u_cdc_chk (
    .tck          (tck),
    .cmd_update   (cmd_update),
    .cmd_shifted  (cmd_shifted),
    .clk          (clk),
    .rst_n        (rst_n),
    .jtag_cmd_take(jtag_cmd_take),
    .jtag_cmd     (jtag_cmd)
);
