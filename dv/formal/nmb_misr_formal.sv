// Signature unit proof harness

module nmb_misr_formal
  import nmb_cfg::*;
  import nmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Engine
    input logic                    start,
    input logic     [COLLAR_W-1:0] collar,
    input sig_key_t                key,
    input logic                    fold,
    input logic     [  MISR_W-1:0] answer,
    input logic                    finish,
    input logic                    abort,

    // Node
    input logic     sig_valid,
    input sig_wr_t  sig,
    input logic     ucode_valid,
    input logic     sreq_valid,
    input sig_req_t sreq,
    input logic     srsp_ready,
    input logic     stop
);

  localparam int unsigned CHUNKS = SIG_CHUNKS;
  localparam int unsigned PADDED_W = CHUNKS * SIG_CHUNK_W;
  localparam int unsigned CHECK_FIRST = 2;
  localparam int unsigned CHECK_LAST = CHUNKS + 1;
  localparam int unsigned COMPARE_LAST = 2 * CHUNKS;
  localparam int unsigned STORE_FIRST = 2 * CHUNKS + 2;
  localparam int unsigned DONE_AT = 3 * CHUNKS + 2;
  localparam int unsigned SINCE_W = 4;

  // Feedback terms of the polynomials of the proof and build widths
  function automatic logic [MISR_W-1:0] ref_taps();
    logic [143:0] taps;
    case (MISR_W)
      4: taps = (144'd1 << 3) | 144'd1;
      72: taps = (144'd1 << 66) | (144'd1 << 25) | (144'd1 << 19) | 144'd1;
      144: taps = (144'd1 << 143) | (144'd1 << 75) | (144'd1 << 74) | 144'd1;
      default: taps = '0;
    endcase
    return MISR_W'(taps);
  endfunction

  localparam logic [MISR_W-1:0] TAPS = ref_taps();

  if (TAPS == '0) begin : g_width
    $error("nmb_misr_formal: no polynomial for this width");
  end

  // Multiply by x modulo the polynomial, then add the answer
  function automatic logic [MISR_W-1:0] ref_fold(logic [MISR_W-1:0] value, logic [MISR_W-1:0] word);
    return {value[MISR_W-2:0], 1'b0} ^ (value[MISR_W-1] ? TAPS : '0) ^ word;
  endfunction

  function automatic logic [SIG_CHUNK_W-1:0] chunk_of(logic [MISR_W-1:0] value, int unsigned k);
    logic [PADDED_W-1:0] wide;
    wide = PADDED_W'(value);
    return wide[k*SIG_CHUNK_W+:SIG_CHUNK_W];
  endfunction

  nmb_sig_if ctl ();

  logic     sig_ready;
  logic     sreq_ready;
  logic     srsp_valid;
  sig_rsp_t srsp;

  assign ctl.start       = start;
  assign ctl.collar      = collar;
  assign ctl.key         = key;
  assign ctl.fold        = fold;
  assign ctl.answer      = answer;
  assign ctl.finish      = finish;
  assign ctl.abort       = abort;
  assign ctl.check_error = 1'b0;

  nmb_misr u_misr (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl        (ctl.misr),
      .sig_valid  (sig_valid),
      .sig        (sig),
      .sig_ready  (sig_ready),
      .ucode_valid(ucode_valid),
      .sreq_valid (sreq_valid),
      .sreq       (sreq),
      .sreq_ready (sreq_ready),
      .srsp_valid (srsp_valid),
      .srsp       (srsp),
      .srsp_ready (srsp_ready),
      .stop       (stop)
  );

  // Start in reset
  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) checking <= 1'b1;
  end

  assume property (@(posedge clk) checking || !rst_n);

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
      if (since == SINCE_W'(DONE_AT)) pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_collar <= '0;
      job_key    <= '0;
    end else if (start) begin
      job_collar <= collar;
      job_key    <= key;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      ref_sig <= '0;
    end else if (fold && open) begin
      ref_sig <= ref_fold(ref_sig, answer);
    end
  end

  // The engine folds and finishes inside its job, and starts one only
  // between jobs, in the cycle of done or with an abort
  always_comb begin
    if (checking && rst_n) begin
      assume (!fold || (open && !start));
      assume (!finish || (open && !start));
      assume (!start || (!open && (!pending || since == SINCE_W'(DONE_AT))) || abort);
    end
  end

  // Expected signatures as written
  logic     [COLLARS_PER_GROUP-1:0][CHUNKS-1:0][SIG_CHUNK_W-1:0] ref_expected;
  logic     [COLLARS_PER_GROUP-1:0][CHUNKS-1:0]                  ref_chunk_written;
  sig_key_t [COLLARS_PER_GROUP-1:0]                              ref_key;
  logic     [COLLARS_PER_GROUP-1:0]                              ref_key_written;
  logic                                                          written;
  sig_key_t                                                      written_key;

  assign written = sig_valid && sig_ready;
  assign written_key.alg = alg_e'(sig.data[15:14]);
  assign written_key.start = sig.data[13:9];
  assign written_key.bg_mask = sig.data[NUM_BG-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_chunk_written <= '0;
      ref_key_written   <= '0;
      ref_key           <= '0;
    end else begin
      for (int c = 0; c < COLLARS_PER_GROUP; c++) begin
        if (ucode_valid && ref_key[c].alg == ALG_USER) ref_key_written[c] <= 1'b0;
        if (written && sig.collar == COLLAR_W'(c) && sig.chunk == 2'd3) begin
          ref_key_written[c] <= 1'b1;
          ref_key[c]         <= written_key;
        end
        for (int k = 0; k < CHUNKS; k++) begin
          if (written && sig.collar == COLLAR_W'(c) && sig.chunk == 2'(k)) begin
            ref_chunk_written[c][k] <= 1'b1;
            ref_expected[c][k]      <= sig.data;
          end
        end
      end
    end
  end

  // Compare as of the first cycle after finish
  logic       found_now;
  logic       equal_now;
  jres_code_e expect_outcome;

  assign found_now = ref_key_written[job_collar] && (&ref_chunk_written[job_collar]) &&
      (ref_key[job_collar] == job_key);

  always_comb begin
    equal_now = 1'b1;
    for (int k = 0; k < CHUNKS; k++) begin
      if (((ref_expected[job_collar][k] ^ chunk_of(ref_sig, k)) & chunk_of('1, k)) != '0) begin
        equal_now = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pending && since == SINCE_W'(1)) begin
      expect_outcome <= !found_now ? JR_NO_SIGNATURE : (equal_now ? JR_PASS : JR_FAIL);
    end
  end

  // Last signatures
  logic [COLLARS_PER_GROUP-1:0]             ref_last_valid;
  logic [COLLARS_PER_GROUP-1:0]             ref_last_matched;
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
  logic     fetch_open;
  logic     fetch_due;
  sig_rsp_t expect_rsp;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      fetch_open <= 1'b0;
      fetch_due  <= 1'b0;
    end else if (sreq_valid && sreq_ready) begin
      fetch_open <= 1'b1;
      fetch_due  <= 1'b0;
    end else if (srsp_valid && srsp_ready) begin
      fetch_open <= 1'b0;
      fetch_due  <= 1'b0;
    end else if (fetch_open) begin
      fetch_due <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sreq_valid && sreq_ready) begin
      expect_rsp.valid   <= ref_last_valid[sreq.collar];
      expect_rsp.matched <= ref_last_matched[sreq.collar];
      expect_rsp.chunk   <= sreq.chunk;
      expect_rsp.data    <= '0;
      for (int k = 0; k < CHUNKS; k++) begin
        if (ref_last_valid[sreq.collar] && sreq.chunk == 2'(k)) begin
          expect_rsp.data <= chunk_of(ref_last[sreq.collar], k);
        end
      end
    end
  end

  // Mask of the chunk that the check shows in this cycle
  logic [SIG_CHUNK_W-1:0] check_mask;

  always_comb begin
    check_mask = '0;
    for (int k = 0; k < CHUNKS; k++) begin
      if (since == SINCE_W'(CHECK_FIRST + k)) check_mask = chunk_of('1, k);
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
      // The signature is the reference fold of the job's answers
      a_signature : assert (!seen || u_misr.signature == ref_sig);

      // Forced check through the compare, before the compare
      a_check_time :
      assert (ctl.check_valid == (pending && since >= SINCE_W'(CHECK_FIRST)
                                         && since <= SINCE_W'(CHECK_LAST)));
      a_check_diff :
      assert (!ctl.check_valid || ((ctl.check_diff | ~ctl.check_mask) == '1
                                   && ctl.check_mask == check_mask));

      // Done once per finished job, with the compare's outcome
      a_done : assert (ctl.done == (pending && since == SINCE_W'(DONE_AT)));
      a_outcome : assert (!ctl.done || ctl.outcome == expect_outcome);

      // Writes of the compared memory wait
      a_write_waits :
      assert (!(written && pending && since >= SINCE_W'(1) && since <= SINCE_W'(COMPARE_LAST)
                && sig.collar == job_collar));

      // Last signatures, and no store after an abort
      a_last_flags :
      assert (u_misr.last_valid == ref_last_valid && u_misr.last_matched == ref_last_matched);
      a_no_store_aborted : assert (!(aborted && u_misr.store_write));

      // Fetch answers
      a_srsp_time : assert (srsp_valid == (fetch_open && fetch_due));
      a_srsp_answer : assert (!srsp_valid || srsp == expect_rsp);
      a_closed_in_stop : assert (!stop || (!sig_ready && !sreq_ready));
    end
  end

  // Tie the unit's own registers to the harness. These are needed only to
  // make the properties above inductive.
  localparam int unsigned SLOT_W = $clog2(CHUNKS);

  function automatic int unsigned row(int unsigned memory, int unsigned which, int unsigned k);
    return (memory << (SLOT_W + 1)) | (which << SLOT_W) | k;
  endfunction

  logic [2:0] want_state;
  logic [1:0] want_step;
  logic       store_expected;
  logic       store_last;
  logic       store_running;
  logic       compare_rows;
  logic       differ_so_far;
  logic       compare_diff;
  logic       fetch_step;

  always_comb begin
    want_state = 3'd0;
    want_step  = '0;
    if (open) begin
      want_state = 3'd1;
    end else if (pending) begin
      for (int k = 0; k < CHUNKS; k++) begin
        if (since == SINCE_W'(1 + k)) begin
          want_state = 3'd2;
          want_step  = 2'(k);
        end
        if (since == SINCE_W'(CHUNKS + 1 + k)) begin
          want_state = 3'd3;
          want_step  = 2'(k);
        end
        if (since == SINCE_W'(STORE_FIRST + k)) begin
          want_state = 3'd5;
          want_step  = 2'(k);
        end
      end
      if (since == SINCE_W'(STORE_FIRST - 1)) want_state = 3'd4;
    end
  end

  always_comb begin
    store_expected = 1'b1;
    store_last     = 1'b1;
    for (int c = 0; c < COLLARS_PER_GROUP; c++) begin
      for (int k = 0; k < CHUNKS; k++) begin
        if (ref_chunk_written[c][k] && u_misr.u_store.g_flop.array[row(
                c, 0, k
            )] != ref_expected[c][k]) begin
          store_expected = 1'b0;
        end
        if (ref_last_valid[c] && u_misr.u_store.g_flop.array[row(
                c, 1, k
            )] != chunk_of(
                ref_last[c], k
            )) begin
          store_last = 1'b0;
        end
      end
    end

    // Chunks that the running store has written
    store_running = 1'b1;
    for (int k = 0; k < CHUNKS; k++) begin
      if (pending && since > SINCE_W'(STORE_FIRST + k) && u_misr.u_store.g_flop.array[row(
              job_collar, 1, k
          )] != chunk_of(
              ref_sig, k
          )) begin
        store_running = 1'b0;
      end
    end
  end

  // Reads, differences and their reduction of the compare, from the store's rows
  always_comb begin
    compare_rows  = 1'b1;
    differ_so_far = 1'b0;
    compare_diff  = 1'b1;
    for (int k = 0; k < CHUNKS; k++) begin
      if (pending && since == SINCE_W'(CHUNKS + 1 + k) &&
          u_misr.rd_data != u_misr.u_store.g_flop.array[row(
              job_collar, 0, k
          )]) begin
        compare_rows = 1'b0;
      end
      if (pending && since == SINCE_W'(CHUNKS + 2 + k) &&
          u_misr.diff != ((u_misr.u_store.g_flop.array[row(
              job_collar, 0, k
          )] ^ chunk_of(
              ref_sig, k
          )) & chunk_of(
              '1, k
          ))) begin
        compare_diff = 1'b0;
      end
      if (pending && since > SINCE_W'(CHUNKS + 2 + k) && ((u_misr.u_store.g_flop.array[row(
              job_collar, 0, k
          )] ^ chunk_of(
              ref_sig, k
          )) & chunk_of(
              '1, k
          )) != '0) begin
        differ_so_far = 1'b1;
      end
    end
  end

  assign fetch_step = fetch_open && !fetch_due;

  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
      i_job : assert (!(open && pending) && (!aborted || (!open && !pending)));
      i_since : assert (!pending || (since >= SINCE_W'(1) && since <= SINCE_W'(DONE_AT)));
      i_unseen : assert (seen || (!open && !pending && ref_last_valid == '0));
      i_state : assert (u_misr.state == want_state && u_misr.step == want_step);
      i_latched : assert (u_misr.job_collar == job_collar && u_misr.job_key == job_key);
      i_keys :
      assert (u_misr.key == ref_key && u_misr.key_written == ref_key_written
              && u_misr.chunk_written == ref_chunk_written);
      i_store_expected : assert (store_expected);
      i_store_last : assert (store_last);
      i_store_running : assert (store_running);
      i_store_not_valid :
      assert (!(pending && since >= SINCE_W'(STORE_FIRST) && since < SINCE_W'(DONE_AT))
              || !ref_last_valid[job_collar]);
      i_outcome_code :
      assert (!(pending && since >= SINCE_W'(2)) || expect_outcome == JR_PASS
              || expect_outcome == JR_FAIL || expect_outcome == JR_NO_SIGNATURE);
      i_found :
      assert (!(pending && since >= SINCE_W'(2) && expect_outcome != JR_NO_SIGNATURE)
              || (&ref_chunk_written[job_collar]));
      i_key_ok :
      assert (!(pending && since >= SINCE_W'(2))
              || u_misr.key_ok == (expect_outcome != JR_NO_SIGNATURE));
      i_snapshot :
      assert (!(pending && since >= SINCE_W'(2) && since <= SINCE_W'(STORE_FIRST - 1)
                && expect_outcome != JR_NO_SIGNATURE) || (expect_outcome == JR_PASS) == equal_now);
      i_compare_rows : assert (compare_rows);
      i_compare_read :
      assert (u_misr.compare_read == (pending && since >= SINCE_W'(CHUNKS)
                                      && since <= SINCE_W'(COMPARE_LAST - 1))
              && (!u_misr.compare_read || 32'(u_misr.compare_chunk) == 32'(since) - CHUNKS));
      i_compare_valid :
      assert (u_misr.compare_valid == (pending && since >= SINCE_W'(CHUNKS + 2)
                                       && since <= SINCE_W'(COMPARE_LAST + 1)));
      i_compare_diff : assert (compare_diff);
      i_check_diff :
      assert (!ctl.check_valid || (u_misr.diff == check_mask && u_misr.diff_mask == check_mask));
      i_differ_partial :
      assert (!(pending && since >= SINCE_W'(CHUNKS + 2) && since <= SINCE_W'(STORE_FIRST - 1))
              || u_misr.differ == differ_so_far);
      i_differ_end :
      assert (!(pending && since >= SINCE_W'(STORE_FIRST) && u_misr.key_ok)
              || u_misr.differ == (expect_outcome == JR_FAIL));
      i_fetch_closed : assert (fetch_open || (!u_misr.fetch_pending && !u_misr.answer_valid));
      i_fetch_pending :
      assert (!fetch_step || (u_misr.fetch_pending && !u_misr.answer_valid
                              && u_misr.fetched_valid == expect_rsp.valid
                              && u_misr.fetched_matched == expect_rsp.matched
                              && u_misr.fetched_chunk == expect_rsp.chunk
                              && u_misr.fetched_in_range == (32'(expect_rsp.chunk) < CHUNKS)
                              && expect_rsp.data == ((u_misr.fetched_valid
                                                      && u_misr.fetched_in_range) ?
                                                     u_misr.rd_data : '0)));
      i_fetch_answer : assert (!(fetch_open && fetch_due) || !u_misr.fetch_pending);
    end
  end

  // Cases that the assumptions leave open
  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
      c_pass :
      cover (ctl.done && ctl.outcome == JR_PASS && since == SINCE_W'(DONE_AT) && ref_sig != '0);
      c_fail : cover (ctl.done && ctl.outcome == JR_FAIL);
      c_no_signature : cover (ctl.done && ctl.outcome == JR_NO_SIGNATURE && ref_key_written != '0);
      c_fetch_valid : cover (srsp_valid && srsp.valid && srsp.matched);
      c_fetch_in_store :
      cover (sreq_valid && sreq_ready && pending && sreq.collar == job_collar &&
             since >= SINCE_W'(STORE_FIRST) && ref_last_valid[job_collar] == 1'b0 &&
             u_misr.last_valid[job_collar] == 1'b0);
      c_write_waits : cover (sig_valid && !sig_ready && pending && sig.collar == job_collar);
      c_abort_in_store : cover (abort && pending && since >= SINCE_W'(STORE_FIRST));
    end
  end

endmodule
