// Signature unit checker

module nmb_misr_chk
  import nmb_cfg::*;
  import nmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Engine and safety side
    input logic                         start,
    input logic       [   COLLAR_W-1:0] collar,
    input sig_key_t                     key,
    input logic                         fold,
    input logic       [     MISR_W-1:0] answer,
    input logic                         finish,
    input logic                         abort,
    input logic                         done,
    input jres_code_e                   outcome,
    input logic                         check_valid,
    input logic       [SIG_CHUNK_W-1:0] check_diff,
    input logic       [SIG_CHUNK_W-1:0] check_mask,

    // Node side
    input logic     sig_valid,
    input sig_wr_t  sig,
    input logic     sig_ready,
    input logic     ucode_valid,
    input logic     sreq_valid,
    input sig_req_t sreq,
    input logic     sreq_ready,
    input logic     srsp_valid,
    input sig_rsp_t srsp,
    input logic     srsp_ready,
    input logic     stop,

    // Signature register, last signature flags and the store's write of a last signature
    input logic [           MISR_W-1:0] signature,
    input logic [COLLARS_PER_GROUP-1:0] last_valid,
    input logic [COLLARS_PER_GROUP-1:0] last_matched,
    input logic                         store_write
);

  localparam int unsigned CHUNKS = SIG_CHUNKS;
  localparam int unsigned PADDED_W = CHUNKS * SIG_CHUNK_W;
  localparam int unsigned CHECK_FIRST = 2;
  localparam int unsigned CHECK_LAST = CHUNKS + 1;
  localparam int unsigned COMPARE_LAST = 2 * CHUNKS;
  localparam int unsigned STORE_FIRST = 2 * CHUNKS + 2;
  localparam int unsigned DONE_AT = 3 * CHUNKS + 2;
  localparam int unsigned SINCE_W = 8;

  // Fold as the specification writes it, bit by bit
  function automatic logic [MISR_W-1:0] ref_fold(logic [MISR_W-1:0] value, logic [MISR_W-1:0] word);
    logic [MISR_W-1:0] next;
    next = word;
    if (value[MISR_W-1]) next = next ^ misr_taps(MISR_W);
    for (int i = 1; i < MISR_W; i++) next[i] = next[i] ^ value[i-1];
    return next;
  endfunction

  function automatic logic [SIG_CHUNK_W-1:0] ref_chunk(logic [MISR_W-1:0] value, int unsigned k);
    logic [PADDED_W-1:0] padded;
    padded = PADDED_W'(value);
    return padded[k*SIG_CHUNK_W+:SIG_CHUNK_W];
  endfunction

  // Follow the job: open from start to finish, pending from finish to done
  logic                    seen;
  logic                    open;
  logic                    pending;
  logic                    aborted;
  logic     [ SINCE_W-1:0] since;
  logic     [COLLAR_W-1:0] job_collar;
  sig_key_t                job_key;
  logic     [  MISR_W-1:0] ref_sig;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen    <= 1'b0;
      open    <= 1'b0;
      pending <= 1'b0;
      aborted <= 1'b0;
      since   <= '0;
    end else if (start) begin
      seen    <= 1'b1;
      open    <= 1'b1;
      pending <= 1'b0;
      aborted <= 1'b0;
      since   <= '0;
    end else if (abort) begin
      open    <= 1'b0;
      pending <= 1'b0;
      aborted <= 1'b1;
    end else if (open && finish) begin
      open    <= 1'b0;
      pending <= 1'b1;
      since   <= SINCE_W'(1);
    end else if (pending) begin
      since <= since + 1'b1;
      if (done) pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      job_collar <= collar;
      job_key    <= key;
      ref_sig    <= '0;
    end else if (fold && open) begin
      ref_sig <= ref_fold(ref_sig, answer);
    end
  end

  // Expected signatures as written
  logic [COLLARS_PER_GROUP-1:0][CHUNKS-1:0][SIG_CHUNK_W-1:0] ref_expected;
  logic [COLLARS_PER_GROUP-1:0][CHUNKS-1:0] ref_chunk_written;
  sig_key_t [COLLARS_PER_GROUP-1:0] ref_key;
  logic [COLLARS_PER_GROUP-1:0] ref_key_written;
  logic written;

  assign written = sig_valid && sig_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_chunk_written <= '0;
      ref_key_written   <= '0;
    end else begin
      for (int c = 0; c < COLLARS_PER_GROUP; c++) begin
        if (ucode_valid && ref_key[c].alg == ALG_USER) ref_key_written[c] <= 1'b0;
        if (written && sig.collar == COLLAR_W'(c) && sig.chunk == SIG_KEY_CHUNK) begin
          ref_key_written[c] <= 1'b1;
          ref_key[c].alg     <= alg_e'(sig.data[CF_KEY_ALG_LSB+:CF_KEY_ALG_W]);
          ref_key[c].start   <= sig.data[CF_KEY_START_LSB+:UCODE_AW];
          ref_key[c].bg_mask <= sig.data[CF_KEY_BG_LSB+:NUM_BG];
        end
        for (int k = 0; k < CHUNKS; k++) begin
          if (written && sig.collar == COLLAR_W'(c) && sig.chunk == SIG_CHUNK_IDX_W'(k)) begin
            ref_chunk_written[c][k] <= 1'b1;
            ref_expected[c][k]      <= sig.data;
          end
        end
      end
    end
  end

  // Outcome of the compare, taken in the first cycle after finish. Writes of
  // the memory wait through the compare, so any cycle of it gives the same.
  logic       found_now;
  logic       equal_now;
  jres_code_e expect_outcome;

  always_comb begin
    found_now = ref_key_written[job_collar] && (&ref_chunk_written[job_collar]) &&
        (ref_key[job_collar] == job_key);
    equal_now = 1'b1;
    for (int k = 0; k < CHUNKS; k++) begin
      if (((ref_expected[job_collar][k] ^ ref_chunk(
              ref_sig, k
          )) & ref_chunk(
              {MISR_W{1'b1}}, k
          )) != '0) begin
        equal_now = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pending && since == SINCE_W'(1)) begin
      expect_outcome <= !found_now ? JR_NO_SIGNATURE : (equal_now ? JR_PASS : JR_FAIL);
    end
  end

  // Last signatures: valid falls as the store starts and rises with done
  logic [COLLARS_PER_GROUP-1:0] ref_last_valid;
  logic [COLLARS_PER_GROUP-1:0] ref_last_matched;
  logic [COLLARS_PER_GROUP-1:0][MISR_W-1:0] ref_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_last_valid   <= '0;
      ref_last_matched <= '0;
    end else if (abort) begin
      ref_last_valid[job_collar]   <= 1'b0;
      ref_last_matched[job_collar] <= 1'b0;
    end else if (pending && !start && since == SINCE_W'(STORE_FIRST - 1)) begin
      ref_last_valid[job_collar]   <= 1'b0;
      ref_last_matched[job_collar] <= 1'b0;
    end else if (pending && !start && since == SINCE_W'(DONE_AT - 1)) begin
      ref_last_valid[job_collar]   <= 1'b1;
      ref_last_matched[job_collar] <= (expect_outcome == JR_PASS);
      ref_last[job_collar]         <= ref_sig;
    end
  end

  // Open fetch and its expected answer
  logic           fetch_open;
  logic     [1:0] fetch_age;
  sig_rsp_t       expect_rsp;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      fetch_open <= 1'b0;
    end else if (sreq_valid && sreq_ready) begin
      fetch_open <= 1'b1;
      fetch_age  <= '0;
    end else if (srsp_valid && srsp_ready) begin
      fetch_open <= 1'b0;
    end else if (fetch_open && fetch_age != 2'd3) begin
      fetch_age <= fetch_age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sreq_valid && sreq_ready) begin
      expect_rsp.valid   <= ref_last_valid[sreq.collar];
      expect_rsp.matched <= ref_last_matched[sreq.collar];
      expect_rsp.chunk   <= sreq.chunk;
      expect_rsp.data    <= '0;
      for (int k = 0; k < CHUNKS; k++) begin
        if (ref_last_valid[sreq.collar] && sreq.chunk == SIG_CHUNK_IDX_W'(k)) begin
          expect_rsp.data <= ref_chunk(ref_last[sreq.collar], k);
        end
      end
    end
  end

  // Engine: folds and finish inside an open job, a start only between jobs or at done
  a_fold_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) fold |-> open && !start);

  a_finish_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> open && !start);

  a_start_between_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> (!open && (!pending || done)) || abort);

  // The signature is the reference fold of the job's answers, one fold per answer
  a_signature_ref :
  assert property (@(posedge clk) disable iff (!rst_n) seen |-> signature == ref_sig);

  a_fold_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    fold && open && !start |=> signature == ref_fold(
      $past(signature), $past(answer)
  ));

  a_fold_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    seen && !start && !(fold && open) |=> $stable(
      signature
  ));

  // Forced check through the compare, before the compare
  a_check_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_valid |-> pending && since >= SINCE_W'(CHECK_FIRST) && since <= SINCE_W'(CHECK_LAST));

  a_check_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending && since >= SINCE_W'(CHECK_FIRST) && since <= SINCE_W'(CHECK_LAST) |-> check_valid);

  // Set by a test that forces the compare, for the span of the force
  bit excuse_check_diff = 1'b0;

  a_check_diff :
  assert property (@(posedge clk) disable iff (!rst_n || excuse_check_diff)
    check_valid |-> (check_diff | ~check_mask) == '1 &&
      check_mask == ref_chunk(
      {MISR_W{1'b1}}, 32'(since) - CHECK_FIRST
  ));

  // Done exactly once per finished job, with the compare's outcome
  a_done_time :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> pending && since == SINCE_W'(DONE_AT));

  a_done_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending && since == SINCE_W'(DONE_AT) |-> done);

  a_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> outcome == expect_outcome);

  // A write of the memory waits while the compare reads its expected signature
  a_write_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    written && pending && since >= SINCE_W'(1) && since <= SINCE_W'(COMPARE_LAST)
    |-> sig.collar != job_collar);

  // Last signature flags, and no store after an abort
  a_last_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    last_valid == ref_last_valid && last_matched == ref_last_matched);

  a_store_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_write |-> pending && since >= SINCE_W'(STORE_FIRST) && since < SINCE_W'(DONE_AT));

  a_no_store_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) aborted |-> !store_write);

  // Fetch answers
  a_sreq_single :
  assert property (@(posedge clk) disable iff (!rst_n) sreq_valid && sreq_ready |-> !fetch_open);

  a_srsp_open :
  assert property (@(posedge clk) disable iff (!rst_n) srsp_valid |-> fetch_open && fetch_age >= 2'd1);

  a_srsp_due :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_open && fetch_age >= 2'd1 |-> srsp_valid);

  a_srsp_answer :
  assert property (@(posedge clk) disable iff (!rst_n) srsp_valid |-> srsp == expect_rsp);

  // Handshakes
  a_sig_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sig_valid && !sig_ready && !stop |=> stop || (sig_valid && $stable(
      sig
  )));

  a_sreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sreq_valid && !sreq_ready && !stop |=> stop || (sreq_valid && $stable(
      sreq
  )));

  a_srsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    srsp_valid && !srsp_ready && !stop |=> srsp_valid && $stable(
      srsp
  ));

  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !sig_ready && !sreq_ready);

  a_closed_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> !sig_ready && !sreq_ready);

  // Cases worth reaching
  c_pass :
  cover property (@(posedge clk) disable iff (!rst_n) done && outcome == JR_PASS);

  c_fail :
  cover property (@(posedge clk) disable iff (!rst_n) done && outcome == JR_FAIL);

  c_no_signature :
  cover property (@(posedge clk) disable iff (!rst_n) done && outcome == JR_NO_SIGNATURE);

  c_abort_in_store :
  cover property (@(posedge clk) disable iff (!rst_n)
    abort && pending && since >= SINCE_W'(STORE_FIRST) && since < SINCE_W'(DONE_AT));

  c_write_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
    sig_valid && !sig_ready && pending && sig.collar == job_collar);

  c_fetch_in_store :
  cover property (@(posedge clk) disable iff (!rst_n)
    sreq_valid && sreq_ready && pending && sreq.collar == job_collar &&
    since >= SINCE_W'(STORE_FIRST));

endmodule

bind nmb_misr nmb_misr_chk u_misr_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (ctl.start),
    .collar      (ctl.collar),
    .key         (ctl.key),
    .fold        (ctl.fold),
    .answer      (ctl.answer),
    .finish      (ctl.finish),
    .abort       (ctl.abort),
    .done        (ctl.done),
    .outcome     (ctl.outcome),
    .check_valid (ctl.check_valid),
    .check_diff  (ctl.check_diff),
    .check_mask  (ctl.check_mask),
    .sig_valid   (sig_valid),
    .sig         (sig),
    .sig_ready   (sig_ready),
    .ucode_valid (ucode_valid),
    .sreq_valid  (sreq_valid),
    .sreq        (sreq),
    .sreq_ready  (sreq_ready),
    .srsp_valid  (srsp_valid),
    .srsp        (srsp),
    .srsp_ready  (srsp_ready),
    .stop        (stop),
    .signature   (signature),
    .last_valid  (last_valid),
    .last_matched(last_matched),
    .store_write (store_write)
);
