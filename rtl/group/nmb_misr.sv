// Signature unit

module nmb_misr
  import nmb_cfg::*;
  import nmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Engine and group safety unit
    nmb_sig_if.misr ctl,

    // SIGNATURE chunk writes and microcode writes from the node
    input  logic    sig_valid,
    input  sig_wr_t sig,
    output logic    sig_ready,
    input  logic    ucode_valid,

    // Fetch of a last signature
    input  logic     sreq_valid,
    input  sig_req_t sreq,
    output logic     sreq_ready,
    output logic     srsp_valid,
    output sig_rsp_t srsp,
    input  logic     srsp_ready,

    input logic stop
);

  localparam int unsigned CHUNKS = SIG_CHUNKS;
  localparam int unsigned PADDED_W = CHUNKS * SIG_CHUNK_W;
  localparam logic [SIG_CHUNK_IDX_W-1:0] LAST_STEP = SIG_CHUNK_IDX_W'(CHUNKS - 1);

  // Place rows as {collar, which, chunk}, the chunk field padded to a power of two
  localparam int unsigned SLOT_W = $clog2(CHUNKS);
  localparam logic [SIG_CHUNK_IDX_W-1:0] SLOT_MASK = SIG_CHUNK_IDX_W'((1 << SLOT_W) - 1);
  localparam int unsigned STORE_DEPTH = COLLARS_PER_GROUP * 2 * (1 << SLOT_W);
  localparam int unsigned STORE_AW = $clog2(STORE_DEPTH);
  localparam logic ROW_EXPECTED = 1'b0;
  localparam logic ROW_LAST = 1'b1;

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_FOLD    = 3'd1,
    ST_CHECK   = 3'd2,
    ST_COMPARE = 3'd3,
    ST_REDUCE  = 3'd4,
    ST_STORE   = 3'd5
  } state_e;

  function automatic logic [STORE_AW-1:0] store_row(logic [COLLAR_W-1:0] memory, logic which,
                                                    logic [SIG_CHUNK_IDX_W-1:0] chunk);
    return (STORE_AW'(memory) << (SLOT_W + 1)) | (STORE_AW'(which) << SLOT_W) |
        STORE_AW'(chunk & SLOT_MASK);
  endfunction

  // Mask the bits of a chunk at and above MISR_W
  function automatic logic [SIG_CHUNK_W-1:0] chunk_mask(logic [SIG_CHUNK_IDX_W-1:0] chunk);
    logic [PADDED_W-1:0] ones;
    logic [SIG_CHUNK_W-1:0] mask;
    ones = PADDED_W'({MISR_W{1'b1}});
    mask = '0;
    for (int k = 0; k < CHUNKS; k++) begin
      if (chunk == SIG_CHUNK_IDX_W'(k)) mask = ones[k*SIG_CHUNK_W+:SIG_CHUNK_W];
    end
    return mask;
  endfunction

  state_e                         state;
  logic     [SIG_CHUNK_IDX_W-1:0] step;
  logic                           last_step;
  logic     [       COLLAR_W-1:0] job_collar;
  sig_key_t                       job_key;
  logic     [         MISR_W-1:0] signature;
  logic                           folding;
  logic                           advance;
  logic                           reading;

  assign last_step = (step == LAST_STEP);
  assign folding   = ctl.fold && (state == ST_FOLD) && !ctl.start;
  assign advance   = !ctl.start && !ctl.abort;
  assign reading   = (state == ST_CHECK) || (state == ST_COMPARE);

  // Step through the job stages
  state_e                       state_next;
  logic   [SIG_CHUNK_IDX_W-1:0] step_next;
  logic   [SIG_CHUNK_IDX_W-1:0] step_wrap;

  assign step_wrap = last_step ? '0 : step + 1'b1;

  always_comb begin
    state_next = state;
    step_next  = step;
    if (ctl.start) begin
      state_next = ST_FOLD;
      step_next  = '0;
    end else if (ctl.abort) begin
      state_next = ST_IDLE;
      step_next  = '0;
    end else begin
      case (state)
        ST_FOLD: begin
          if (ctl.finish) state_next = ST_CHECK;
        end
        ST_CHECK: begin
          step_next = step_wrap;
          if (last_step) state_next = ST_COMPARE;
        end
        ST_COMPARE: begin
          step_next = step_wrap;
          if (last_step) state_next = ST_REDUCE;
        end
        ST_REDUCE: state_next = ST_STORE;
        ST_STORE: begin
          step_next = step_wrap;
          if (last_step) state_next = ST_IDLE;
        end
        default:   state_next = ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      step  <= '0;
    end else begin
      state <= state_next;
      step  <= step_next;
    end
  end

  // Latch the job, whose memory an abort refers to until the next start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_collar <= '0;
      job_key <= '0;
    end else if (ctl.start) begin
      job_collar <= ctl.collar;
      job_key <= ctl.key;
    end
  end

  // Fold the answers
  always_ff @(posedge clk) begin
    if (ctl.start) begin
      signature <= '0;
    end else if (folding) begin
      signature <= misr_fold(signature, ctl.answer);
    end
  end

  // Select the signature chunk of this step
  logic [PADDED_W-1:0] padded;
  logic [SIG_CHUNK_W-1:0] own_chunk;
  logic [SIG_CHUNK_W-1:0] own_mask;

  assign padded = PADDED_W'(signature);

  always_comb begin
    own_chunk = '0;
    for (int k = 0; k < CHUNKS; k++) begin
      if (step == SIG_CHUNK_IDX_W'(k)) own_chunk = padded[k*SIG_CHUNK_W+:SIG_CHUNK_W];
    end
  end

  assign own_mask = chunk_mask(step);

  // Keep the expected keys and written flags
  sig_key_t [COLLARS_PER_GROUP-1:0] key;
  logic [COLLARS_PER_GROUP-1:0] key_written;
  logic [COLLARS_PER_GROUP-1:0][CHUNKS-1:0] chunk_written;
  logic write;
  logic write_key;
  logic write_chunk;
  sig_key_t written_key;

  assign write               = sig_valid && sig_ready;
  assign write_key           = write && (sig.chunk == SIG_KEY_CHUNK);
  assign write_chunk         = write && (32'(sig.chunk) < CHUNKS);

  assign written_key.alg     = alg_e'(sig.data[CF_KEY_ALG_LSB+:CF_KEY_ALG_W]);
  assign written_key.start   = sig.data[CF_KEY_START_LSB+:UCODE_AW];
  assign written_key.bg_mask = sig.data[CF_KEY_BG_LSB+:NUM_BG];

  // Take a key write beside a microcode write as the later of the two, so that
  // its key stays written.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key           <= '0;
      key_written   <= '0;
      chunk_written <= '0;
    end else begin
      for (int c = 0; c < COLLARS_PER_GROUP; c++) begin
        if (ucode_valid && key[c].alg == ALG_USER) key_written[c] <= 1'b0;
        if (write_key && sig.collar == COLLAR_W'(c)) begin
          key[c]         <= written_key;
          key_written[c] <= 1'b1;
        end
        for (int k = 0; k < CHUNKS; k++) begin
          if (write_chunk && sig.collar == COLLAR_W'(c) && sig.chunk == SIG_CHUNK_IDX_W'(k)) begin
            chunk_written[c][k] <= 1'b1;
          end
        end
      end
    end
  end

  // Hold chunk writes during the store, and writes of the compared memory
  assign sig_ready = rst_n && !stop && (state != ST_STORE) && !(reading && sig.collar == job_collar);

  // Compare the key in the first check cycle
  logic key_found;
  logic key_ok;

  assign key_found = key_written[job_collar] && (&chunk_written[job_collar]);

  always_ff @(posedge clk) begin
    if (state == ST_CHECK && step == '0) begin
      key_ok <= key_found && (key[job_collar] == job_key);
    end
  end

  // Share the store ports. The compare reads one chunk ahead, the fetch reads only
  // outside the check and compare, and the store writes ahead of chunk writes.
  // The write port does not look at start or abort, which would put the
  // engine's inputs in front of the write decode. A row written in an abort
  // cycle stays unseen, because its memory's valid flag is low through the store.
  logic                       store_write;
  logic                       compare_read;
  logic                       fetch_take;
  logic [SIG_CHUNK_IDX_W-1:0] compare_chunk;
  logic                       rd_en;
  logic [       STORE_AW-1:0] rd_addr;
  logic [    SIG_CHUNK_W-1:0] rd_data;
  logic [       STORE_AW-1:0] compare_row;
  logic [       STORE_AW-1:0] fetch_row;
  logic [       STORE_AW-1:0] last_row;
  logic [       STORE_AW-1:0] expected_row;
  logic                       wr_en;
  logic [       STORE_AW-1:0] wr_addr;
  logic [    SIG_CHUNK_W-1:0] wr_data;

  assign store_write = (state == ST_STORE);
  assign fetch_take  = sreq_valid && sreq_ready;

  // Decide each compare read a cycle ahead, so that the store's read address
  // leaves flops. The read in the last check cycle takes chunk 0.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compare_read <= 1'b0;
    end else begin
      compare_read <= ((state_next == ST_CHECK) && (step_next == LAST_STEP)) ||
          ((state_next == ST_COMPARE) && (step_next != LAST_STEP));
    end
  end

  always_ff @(posedge clk) begin
    compare_chunk <= (state_next == ST_CHECK) ? '0 : step_next + 1'b1;
  end

  assign compare_row = store_row(job_collar, ROW_EXPECTED, compare_chunk);
  assign fetch_row = store_row(sreq.collar, ROW_LAST, sreq.chunk);
  assign last_row = store_row(job_collar, ROW_LAST, step);
  assign expected_row = store_row(sig.collar, ROW_EXPECTED, sig.chunk);

  assign rd_en = compare_read || fetch_take;
  assign rd_addr = compare_read ? compare_row : fetch_row;
  assign wr_en = store_write || write_chunk;
  assign wr_addr = store_write ? last_row : expected_row;
  assign wr_data = store_write ? own_chunk : sig.data;

  nmb_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(SIG_CHUNK_W)
  ) u_store (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Drive the difference register from the check or the compare
  logic [SIG_CHUNK_W-1:0] operand;
  logic [SIG_CHUNK_W-1:0] diff;
  logic [SIG_CHUNK_W-1:0] diff_mask;
  logic                   check_valid;
  logic                   compare_valid;
  logic                   differ;

  assign operand = (state == ST_CHECK) ? ~own_chunk : rd_data;

  always_ff @(posedge clk) begin
    diff      <= (own_chunk ^ operand) & own_mask;
    diff_mask <= own_mask;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid   <= 1'b0;
      compare_valid <= 1'b0;
    end else begin
      check_valid   <= (state == ST_CHECK) && advance;
      compare_valid <= (state == ST_COMPARE) && advance;
    end
  end

  // Reduce each compared chunk
  always_ff @(posedge clk) begin
    if (state == ST_CHECK) begin
      differ <= 1'b0;
    end else if (compare_valid) begin
      differ <= differ || (|diff);
    end
  end

  assign ctl.check_valid = check_valid;
  assign ctl.check_diff  = diff;
  assign ctl.check_mask  = diff_mask;

  // Flag the last signatures. The valid flag falls as the store starts and rises
  // in its last cycle, so a fetch of the memory meanwhile answers not valid.
  logic [COLLARS_PER_GROUP-1:0] last_valid;
  logic [COLLARS_PER_GROUP-1:0] last_matched;
  logic                         clear_valid;
  logic                         set_valid;
  logic                         matched;

  assign clear_valid = ctl.abort || ((state == ST_REDUCE) && advance);
  assign set_valid   = store_write && last_step && advance;
  assign matched     = key_ok && !differ;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid   <= '0;
      last_matched <= '0;
    end else if (clear_valid) begin
      last_valid[job_collar]   <= 1'b0;
      last_matched[job_collar] <= 1'b0;
    end else if (set_valid) begin
      last_valid[job_collar]   <= 1'b1;
      last_matched[job_collar] <= matched;
    end
  end

  // Report the outcome after the store
  logic       done;
  jres_code_e outcome;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done    <= 1'b0;
      outcome <= JR_NO_SIGNATURE;
    end else begin
      done <= set_valid;
      if (set_valid) begin
        outcome <= !key_ok ? JR_NO_SIGNATURE : (differ ? JR_FAIL : JR_PASS);
      end
    end
  end

  assign ctl.done    = done;
  assign ctl.outcome = outcome;

  // Answer one fetch at a time, held until taken and dropped by a stop
  logic                           fetch_pending;
  logic                           fetched_valid;
  logic                           fetched_matched;
  logic                           fetched_in_range;
  logic     [SIG_CHUNK_IDX_W-1:0] fetched_chunk;
  logic                           answer_valid;
  sig_rsp_t                       answer;

  assign sreq_ready = rst_n && !stop && !reading && !fetch_pending && !answer_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_pending <= 1'b0;
    end else begin
      fetch_pending <= fetch_take;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_take) begin
      fetched_valid    <= last_valid[sreq.collar];
      fetched_matched  <= last_matched[sreq.collar];
      fetched_in_range <= (32'(sreq.chunk) < CHUNKS);
      fetched_chunk    <= sreq.chunk;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      answer_valid <= 1'b0;
    end else if (fetch_pending) begin
      answer_valid <= 1'b1;
    end else if (srsp_ready) begin
      answer_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_pending) begin
      answer.valid   <= fetched_valid;
      answer.matched <= fetched_matched;
      answer.chunk   <= fetched_chunk;
      answer.data    <= (fetched_valid && fetched_in_range) ? rd_data : '0;
    end
  end

  assign srsp_valid = answer_valid;
  assign srsp       = answer;

endmodule
