// Address generator checks

module nmb_agen_chk
  import nmb_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   next_load,
    input logic   start,
    input logic   advance,
    input logic   comp,
    input logic   on_mirror,
    input logic   step_pointer,
    input logic   step_mirror,
    input maddr_t mirror_ahead,
    input maddr_t mirror_stepped,
    input logic   last,
    input maddr_t addr,
    input maddr_t limit,
    input maddr_t next_first,
    input maddr_t term,
    input maddr_t pointer
);

  // Failures, read by testbenches for their final verdict
  int unsigned failures = 0;

  // Control inputs never meet
  a_start_advance :
  assert property (@(posedge clk) disable iff (!rst_n) !(start && advance))
  else begin
    failures++;
    $error("%m: a_start_advance");
  end

  a_start_next_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(start && next_load))
  else begin
    failures++;
    $error("%m: a_start_next_load");
  end

  // Address stays inside the memory while it steps
  a_bank_range :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> addr.bank <= limit.bank)
  else begin
    failures++;
    $error("%m: a_bank_range");
  end

  a_row_range :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> addr.row <= limit.row)
  else begin
    failures++;
    $error("%m: a_row_range");
  end

  a_col_range :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> addr.col <= limit.col)
  else begin
    failures++;
    $error("%m: a_col_range");
  end

  // Element starts at its precomputed first address
  a_start_first :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> addr == $past(next_first))
  else begin
    failures++;
    $error("%m: a_start_first");
  end

  // Mirror visits exist only with complement
  a_mirror_comp :
  assert property (@(posedge clk) disable iff (!rst_n) on_mirror |-> comp)
  else begin
    failures++;
    $error("%m: a_mirror_comp");
  end

  // Step enables copy the mirror flag
  a_step_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_pointer == (!comp || on_mirror) && step_mirror == (comp && on_mirror))
  else begin
    failures++;
    $error("%m: a_step_copies");
  end

  // Early mirror step is current whenever the mirror steps
  a_mirror_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    advance && step_mirror |-> mirror_ahead == mirror_stepped)
  else begin
    failures++;
    $error("%m: a_mirror_ahead");
  end

  // Last means the pointer sits on the terminal
  a_last_term :
  assert property (@(posedge clk) disable iff (!rst_n) last |-> pointer == term)
  else begin
    failures++;
    $error("%m: a_last_term");
  end

  // Precomputed last matches the pointer and the terminal
  a_last_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    last == ((pointer == term) && (!comp || on_mirror)))
  else begin
    failures++;
    $error("%m: a_last_exact");
  end

  // No step past the terminal
  a_no_step_past :
  assert property (@(posedge clk) disable iff (!rst_n) last |-> !advance)
  else begin
    failures++;
    $error("%m: a_no_step_past");
  end

endmodule

bind nmb_agen nmb_agen_chk u_agen_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .next_load     (next_load),
    .start         (start),
    .advance       (advance),
    .comp          (comp),
    .on_mirror     (on_mirror),
    .step_pointer  (step_pointer),
    .step_mirror   (step_mirror),
    .mirror_ahead  (mirror_ahead),
    .mirror_stepped(step(mirror, 1'b0, col_fast, span.limit.row, span.limit.col)),
    .last          (last),
    .addr          (addr),
    .limit         (span.limit),
    .next_first    (next_first),
    .term          (term),
    .pointer       (pointer)
);
