// Fail log checker

module nmb_diag_chk
  import nmb_pkg::*;
  import nmb_cfg::*;
#(
    parameter int unsigned KEY_W = COLLAR_W + $bits(maddr_t)
) (
    input logic clk,
    input logic rst_n,

    input logic fail_clear,

    input logic      req_valid,
    input diag_req_t req,
    input logic      req_ready,
    input logic      rsp_valid,
    input diag_rsp_t rsp,

    input logic [COLLARS_PER_GROUP-1:0]                  overflow,
    input logic [COLLARS_PER_GROUP-1:0][JOB_FAILS_W-1:0] fails,

    input logic [LOG_DEPTH-1:0]            entry_valid,
    input logic [LOG_DEPTH-1:0][KEY_W-1:0] entry_key,
    input logic [     LOG_AW:0]            next_free,
    input logic                            log_full,
    input logic                            ram_wr_en,
    input logic                            s3_new,
    input logic [   LOG_AW-1:0]            s3_index,
    input logic [    KEY_W-1:0]            new_key
);

  logic outstanding;
  diag_req_t held_req;
  logic [LOG_AW:0] valid_count;

  // Track the open read-out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
    end else if (req_valid && req_ready) begin
      outstanding <= 1'b1;
    end else if (rsp_valid) begin
      outstanding <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      held_req <= req;
    end
  end

  always_comb begin
    valid_count = '0;
    for (int i = 0; i < LOG_DEPTH; i++) begin
      valid_count = valid_count + (LOG_AW + 1)'(entry_valid[i]);
    end
  end

  // Reader holds its request until taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  // One answer per request, never two open
  a_rsp_open :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> outstanding);

  a_req_single :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_ready |-> !outstanding);

  a_rsp_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && rsp.found |->
      rsp.entry.collar == held_req.collar && rsp.index >= held_req.from && rsp.entry.count != 0);

  // Entries fill from index 0 and at most two allocations are still in flight
  a_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_valid & (entry_valid + 1'b1)) == '0);

  a_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
    next_free >= valid_count && next_free <= valid_count + 2 && next_free <= LOG_DEPTH);

  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) log_full == (next_free == LOG_DEPTH));

  a_new_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_wr_en && s3_new |-> !entry_valid[s3_index]);

  // Every answer comes four cycles after its request, whatever the fail stream
  a_rsp_bound :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_ready |-> ##4 rsp_valid);

  // A found entry was counted in its collar's fail count
  a_rsp_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && rsp.found |-> rsp.fails >= JOB_FAILS_W'(rsp.entry.count));

  // Clear empties everything in one cycle
  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    fail_clear |=> entry_valid == '0 && next_free == '0 && overflow == '0 && fails == '0);

  for (genvar c = 0; c < COLLARS_PER_GROUP; c++) begin : g_collar
    a_fails_grow :
    assert property (@(posedge clk) disable iff (!rst_n) !fail_clear |=> fails[c] >= $past(
        fails[c]
    ));

    a_overflow_when_full :
    assert property (@(posedge clk) disable iff (!rst_n)
      !fail_clear && !overflow[c] |=> !overflow[c] || $past(
        log_full
    ));
  end

  // A new entry never repeats the key of a valid one
  always_ff @(posedge clk) begin
    if (rst_n && ram_wr_en && s3_new) begin
      for (int i = 0; i < LOG_DEPTH; i++) begin
        a_unique :
        assert (!(entry_valid[i] && entry_key[i] == new_key))
        else $error("new log entry %0d repeats the key of entry %0d", s3_index, i);
      end
    end
  end

endmodule

bind nmb_diag nmb_diag_chk u_diag_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .fail_clear (fail_in.clear),
    .req_valid  (diag.req_valid),
    .req        (diag.req),
    .req_ready  (diag.req_ready),
    .rsp_valid  (diag.rsp_valid),
    .rsp        (diag.rsp),
    .overflow   (overflow),
    .fails      (fails),
    .entry_valid(entry_valid),
    .entry_key  (entry_key),
    .next_free  (next_free),
    .log_full   (log_full),
    .ram_wr_en  (ram_wr_en),
    .s3_new     (s3_new),
    .s3_index   (s3_index),
    .new_key    (s3_key)
);
