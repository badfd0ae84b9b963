// Fail log checker

module nmb_diag_chk
  import nmb_pkg::*;
  import nmb_cfg::*;
#(
    parameter int unsigned KEY_W = COLLAR_W + $bits(maddr_t),
    parameter int unsigned RECORD_W = MAX_WIDTH + LOG_COUNT_W + ELEM_W + BG_W
) (
    input logic clk,
    input logic rst_n,

    input logic  fail_clear,
    input logic  fail_valid,
    input fail_t fail,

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
    input logic [    KEY_W-1:0]            new_key,
    input logic [ RECORD_W-1:0]            written_record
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

  // Every answer comes exactly four cycles after its request, whatever the
  // fail stream, and a request is taken whenever none is open
  a_rsp_bound :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_ready |-> ##4 rsp_valid);

  a_rsp_early :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_ready |=> !rsp_valid [* 3]);

  a_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !outstanding |-> req_ready);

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

  // Follow each fail through the three stages as the log's specification
  // times them. A clear drops the fails in the stages, and a fail beside a
  // clear starts the new log.
  logic  [2:1] stage_valid;
  fail_t [2:1] stage_fail;
  logic        merge_valid;
  fail_t       merge_fail;
  logic [KEY_W-1:0] merge_key;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      merge_valid <= 1'b0;
    end else begin
      stage_valid[1] <= fail_valid;
      stage_valid[2] <= stage_valid[1] && !fail_clear;
      merge_valid    <= stage_valid[2] && !fail_clear;
    end
    stage_fail[1] <= fail;
    stage_fail[2] <= stage_fail[1];
    merge_fail    <= stage_fail[2];
  end

  assign merge_key = {merge_fail.collar, merge_fail.addr};

  // Count every fail of each collar in stage two
  logic [COLLARS_PER_GROUP-1:0][JOB_FAILS_W-1:0] fails_model;

  always_ff @(posedge clk) begin
    if (!rst_n || fail_clear) begin
      fails_model <= '0;
    end else if (stage_valid[2] && fails_model[stage_fail[2].collar] != '1) begin
      fails_model[stage_fail[2].collar] <= fails_model[stage_fail[2].collar] + 1'b1;
    end
  end

  // Flag an overflow only for the collar of the fail in stage two
  for (genvar c = 0; c < COLLARS_PER_GROUP; c++) begin : g_overflow
    a_overflow_collar :
    assert property (@(posedge clk) disable iff (!rst_n)
      !fail_clear && !overflow[c] |=> !overflow[c] || $past(
        stage_valid[2] && stage_fail[2].collar == COLLAR_W'(c)
    ))
    else $error("overflow flag of collar %0d set by a fail of another collar", c);
  end

  a_fails_exact :
  assert property (@(posedge clk) disable iff (!rst_n) fails == fails_model)
  else $error("fail counts differ from the fails that reached stage two");

  // Keep every fail written, unless its collar overflowed
  function automatic logic key_stored(logic [LOG_DEPTH-1:0] valid,
                                      logic [LOG_DEPTH-1:0][KEY_W-1:0] keys,
                                      logic [KEY_W-1:0] key);
    for (int i = 0; i < LOG_DEPTH; i++) begin
      if (valid[i] && keys[i] == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  a_fail_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_valid && !fail_clear |=> key_stored(entry_valid, entry_key, $past(merge_key)) || overflow[$past(merge_fail.collar)])
  else $error("fail lost without an overflow flag");

  // Hold one entry per key at all times
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < LOG_DEPTH; i++) begin
      for (int j = i + 1; j < LOG_DEPTH; j++) begin
        if (entry_valid[i] && entry_valid[j] && entry_key[i] == entry_key[j]) duplicate = 1'b1;
      end
    end
  end

  a_one_entry_per_key :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate)
  else $error("two log entries hold one key");

  // Merge the fails of one watched key, the first written after each clear,
  // and compare every answer for it with the merge before and after its request
  logic                   watch_valid;
  logic [      KEY_W-1:0] watch_key;
  logic [  MAX_WIDTH-1:0] watch_map;
  logic [LOG_COUNT_W-1:0] watch_count;
  logic [     ELEM_W-1:0] watch_element;
  logic [       BG_W-1:0] watch_bg;
  logic [   RECORD_W-1:0] watch_record;
  logic [  MAX_WIDTH-1:0] watch_map_req;
  logic [LOG_COUNT_W-1:0] watch_count_req;

  always_ff @(posedge clk) begin
    if (!rst_n || fail_clear) begin
      watch_valid <= 1'b0;
    end else if (merge_valid && (!watch_valid || merge_key == watch_key)) begin
      watch_valid <= 1'b1;
      watch_key   <= merge_key;
      if (!watch_valid) begin
        watch_map     <= merge_fail.map;
        watch_count   <= LOG_COUNT_W'(1);
        watch_element <= merge_fail.element;
        watch_bg      <= merge_fail.bg;
      end else begin
        watch_map   <= watch_map | merge_fail.map;
        watch_count <= watch_count + LOG_COUNT_W'(watch_count != '1);
      end
    end
  end

  // Write the watched word's record as the OR of its fail maps, their count
  // and the element and background of the first
  always_comb begin
    if (!watch_valid) begin
      watch_record = {merge_fail.map, LOG_COUNT_W'(1), merge_fail.element, merge_fail.bg};
    end else begin
      watch_record = {
        watch_map | merge_fail.map,
        watch_count + LOG_COUNT_W'(watch_count != '1),
        watch_element,
        watch_bg
      };
    end
  end

  a_watch_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_valid && (!watch_valid || merge_key == watch_key) && ram_wr_en
    |-> written_record == watch_record)
  else $error("record written for the watched word is not the merge of its fails");

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      watch_map_req   <= watch_valid ? watch_map : '0;
      watch_count_req <= watch_valid ? watch_count : '0;
    end
  end

  a_watch_merged :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && rsp.found && watch_valid && {rsp.entry.collar, rsp.entry.addr} == watch_key
    |-> (rsp.entry.map & watch_map) == rsp.entry.map
        && (rsp.entry.map & watch_map_req) == watch_map_req
        && rsp.entry.count <= watch_count && rsp.entry.count >= watch_count_req)
  else $error("answer for the watched word is not the OR and count of its fails");

endmodule

bind nmb_diag nmb_diag_chk u_diag_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .fail_clear (fail_in.clear),
    .fail_valid (fail_in.valid),
    .fail       (fail_in.fail),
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
    .new_key    (s3_key),
    .written_record(s3_record)
);
