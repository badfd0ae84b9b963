// ANALYZE, REPAIR SOFT and fuse commands

module nmb_sched_repair
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Command
    input  logic                     start,
    input  opcode_e                  opcode,
    input  logic    [NUM_GROUPS-1:0] groups,
    input  logic                     abort,
    output logic                     done,
    output rcode_e                   code,
    output logic    [          51:0] payload,

    // Records
    output logic        rec_valid,
    output logic [63:0] rec,
    input  logic        rec_ready,

    // Image
    output logic                       rd_valid,
    output logic   [        MEM_W-1:0] rd_mem,
    input  logic                       rd_ready,
    input  logic                       rd_data_valid,
    input  image_t                     rd_data,
    input  logic   [SETTING_SLOTS-1:0] rd_stale,
    output logic                       wr_valid,
    output logic   [        MEM_W-1:0] wr_mem,
    output image_t                     wr_data,
    input  logic                       wr_ready,

    // Repair unit operations
    output logic              op_valid,
    output repair_op_e        op,
    input  logic              op_ready,
    output logic              op_abort,
    input  logic              op_done,
    input  rcode_e            op_code,
    input  logic       [31:0] op_info,

    // Re-test passes through the dispatcher
    output logic                                      rt_start,
    output retest_pass_e                              rt_pass,
    output logic         [  NUM_MEMS-1:0]             rt_mask,
    output logic         [NUM_GROUPS-1:0][WORK_W-1:0] rt_work,
    input  logic                                      rt_done,

    // Outcomes the dispatcher writes to the result table
    input logic                             tw_en,
    input logic     [            MEM_W-1:0] tw_mem,
    input outcome_e                         tw_outcome,
    input logic                             tc_en,
    input logic     [          GROUP_W-1:0] tc_group,
    input logic     [COLLARS_PER_GROUP-1:0] tc_mask,
    input outcome_e                         tc_outcome,

    // Signature-fail flags of the result table
    input logic [NUM_MEMS-1:0] sig_fail
);

  localparam int unsigned CPG = COLLARS_PER_GROUP;
  localparam int unsigned SPARES = SPARE_ROWS + SPARE_COLS;
  localparam int unsigned SPARE_W = $clog2(SPARES + 1);
  localparam int unsigned ROUND_W = $clog2(REPAIR_ROUNDS + 1);

  typedef enum logic [3:0] {
    S_IDLE,
    S_OP,
    S_OP_WAIT,
    S_SCAN,
    S_READ,
    S_WAIT,
    S_VERDICT,
    S_SPARE,
    S_WRITE,
    S_PASS,
    S_PASS_WAIT,
    S_APPLY,
    S_DONE
  } state_e;

  typedef enum logic [1:0] {
    SC_ANALYZE,
    SC_ROUND,
    SC_PASS,
    SC_FINAL
  } scan_e;

  // Flag and scan set updates of the apply state
  typedef enum logic [2:0] {
    APPLY_ANALYZE,
    APPLY_REPAIR,
    APPLY_FINAL,
    APPLY_CHAIN_ERROR,
    APPLY_PASS,
    APPLY_EMPTY,
    APPLY_ROUND,
    APPLY_LAST_ROUND
  } apply_e;

  // Word count of every memory
  function automatic logic [NUM_MEMS-1:0][WORDS_W-1:0] word_table();
    logic [NUM_MEMS-1:0][WORDS_W-1:0] table_value;
    for (int unsigned m = 0; m < NUM_MEMS; m++) table_value[m] = WORDS_W'(mem_words(m));
    return table_value;
  endfunction

  localparam logic [NUM_MEMS-1:0][WORDS_W-1:0] MEM_WORDS = word_table();

  state_e state;
  logic writing;
  scan_e scan;
  apply_e update;
  opcode_e opcode_q;
  logic [NUM_GROUPS-1:0] groups_q;
  logic aborting;
  logic abort_sent;
  logic [MEM_W:0] index;
  logic [NUM_MEMS-1:0] scan_set;
  image_t entry;
  logic [SPARE_W-1:0] spare;
  logic [ROUND_W-1:0] round;
  logic rt_any;
  logic round_member;
  logic final_repaired;
  logic chain_error;
  rcode_e op_code_q;
  logic [31:0] op_info_q;

  // Memory flags of REPAIR SOFT
  logic [NUM_MEMS-1:0] took;
  logic [NUM_MEMS-1:0] part;
  logic [NUM_MEMS-1:0] failed;
  logic [NUM_MEMS-1:0] not_run;
  logic [NUM_MEMS-1:0] passed;

  // Counts in payload order: ANALYZE by verdict, REPAIR SOFT by result
  localparam int unsigned CNT_UNREPAIRABLE = 0;
  localparam int unsigned CNT_EXHAUSTED = 1;
  localparam int unsigned CNT_NOT_RUN = 0;
  localparam int unsigned CNT_NOT_REPAIRED = 1;
  localparam int unsigned CNT_REPAIRED = 2;

  logic [3:0][COUNT_W-1:0] counts;
  logic [1:0] verdict_slot;
  logic entry_sig;
  verdict_e shown_verdict;

  logic [MEM_W-1:0] mem;
  logic [GROUP_W-1:0] mem_group;
  logic scan_end;
  logic [NUM_MEMS-1:0] all_groups;

  assign mem = index[MEM_W-1:0];
  assign mem_group = mem[MEM_W-1:COLLAR_W];
  assign scan_end = index[MEM_W];

  // Look up the memory's signature-fail flag one cycle behind the walk. The memory holds from
  // before its read request until its record, so the flag is ready with the read data.
  always_ff @(posedge clk) begin
    if (!rst_n) entry_sig <= 1'b0;
    else entry_sig <= sig_fail[mem];
  end

  // Report a memory with the flag set as unrepairable, whatever its entry holds
  assign shown_verdict = entry_sig ? VD_UNREPAIRABLE : entry.tested ? entry.verdict : VD_CLEAN;
  assign verdict_slot  = 2'd3 - shown_verdict;

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_groups
    assign all_groups[m] = groups_q[m/CPG];
  end

  // Drive the image and the repair unit
  assign rd_valid = (state == S_READ);
  assign rd_mem   = mem;
  assign wr_valid = writing;
  assign wr_mem   = mem;
  assign wr_data  = entry;
  assign op_valid = (state == S_OP);
  assign rt_start = (state == S_PASS) && !aborting && !abort;

  always_comb begin
    unique case (opcode_q)
      OP_FUSE_PROGRAM: op = RO_FUSE_PROGRAM;
      OP_FUSE_LOAD: op = RO_FUSE_LOAD;
      default: op = RO_SHIFT;
    endcase
  end

  // Pass ABORT to a fuse program only, as a cut shift or load would leave the chain unknown
  assign op_abort = (state == S_OP_WAIT) && (opcode_q == OP_FUSE_PROGRAM) &&
      (abort || aborting) && !abort_sent;

  // Pick the spare a SPARE record reports
  logic spare_is_col;
  spare_state_t spare_state;
  logic [13:0] spare_line;
  logic spare_shown;
  logic spare_number;

  always_comb begin
    spare_is_col = (spare >= SPARE_W'(SPARE_ROWS));
    spare_state  = '0;
    spare_line   = '0;
    spare_number = 1'b0;
    for (int unsigned i = 0; i < SPARE_ROWS; i++) begin
      if (spare == SPARE_W'(i)) begin
        spare_state  = entry.rows[i].state;
        spare_line   = 14'(entry.rows[i].row);
        spare_number = 1'(i);
      end
    end
    for (int unsigned i = 0; i < SPARE_COLS; i++) begin
      if (spare == SPARE_W'(SPARE_ROWS + i)) begin
        spare_state  = entry.cols[i].state;
        spare_line   = 14'(entry.cols[i].bit_index);
        spare_number = 1'(i);
      end
    end
    spare_shown = spare_state.used || spare_state.defective;
  end

  // Build the records
  rec_verdict_t verdict_rec;
  rec_spare_t   spare_rec;

  always_comb begin
    verdict_rec = '0;
    verdict_rec.kind = REC_VERDICT;
    verdict_rec.mem = REC_MEM_W'(mem);
    verdict_rec.verdict = shown_verdict;
    verdict_rec.tested = entry.tested;
    verdict_rec.analysed = entry.analysed;
    verdict_rec.repaired = (scan == SC_FINAL) && final_repaired;
    verdict_rec.algs[ALG_MARCH_C] = entry.failing.march_c;
    verdict_rec.algs[ALG_TRANSPARENT] = entry.failing.transparent;
    verdict_rec.bg = 9'(entry.failing.march_c_bg);
    for (int unsigned s = 0; s < SETTING_SLOTS; s++) begin
      if (entry.failing.slots[s].used) begin
        if (entry.failing.slots[s].key.user) verdict_rec.algs[ALG_USER] = 1'b1;
        else verdict_rec.algs[ALG_MARCH_9N] = 1'b1;
        verdict_rec.bg = verdict_rec.bg | 9'(entry.failing.slots[s].bg_mask);
      end
    end
    if (entry.failing.transparent) verdict_rec.bg = verdict_rec.bg | 9'({NUM_BG{1'b1}});
    verdict_rec.signature = entry_sig;
    verdict_rec.lost = entry.failing.lost;

    spare_rec = '0;
    spare_rec.kind = REC_SPARE;
    spare_rec.mem = REC_MEM_W'(mem);
    spare_rec.column = spare_is_col;
    spare_rec.spare = spare_number;
    spare_rec.state = spare_state;
    spare_rec.line = spare_line;
  end

  always_comb begin
    rec = '0;
    rec_valid = 1'b0;
    if (state == S_VERDICT) begin
      rec_valid = !abort && !aborting;
      rec = verdict_rec;
    end else if (state == S_SPARE) begin
      rec_valid = !abort && !aborting && spare_shown;
      rec = spare_rec;
    end
  end

  // Work out the completion
  rcode_e analyze_code;
  rcode_e repair_code;

  always_comb begin
    analyze_code = ((counts[CNT_EXHAUSTED] != '0) || (counts[CNT_UNREPAIRABLE] != '0)) ? RC_FAIL :
        RC_OK;
    if (chain_error) repair_code = RC_CHAIN_ERROR;
    else if (counts[CNT_NOT_RUN] != '0) repair_code = RC_NOT_TESTED;
    else if (counts[CNT_NOT_REPAIRED] != '0) repair_code = RC_FAIL;
    else repair_code = RC_OK;
  end

  pay_analyze_t analyze_payload;
  pay_repair_t repair_payload;
  pay_fuse_t fuse_payload;

  always_comb begin
    analyze_payload = '0;
    analyze_payload.by_verdict = counts;
    repair_payload = '0;
    repair_payload.by_result = counts[2:0];
    fuse_payload = '0;
    fuse_payload.info = op_info_q;
  end

  always_comb begin
    code = RC_OK;
    payload = '0;
    unique case (opcode_q)
      OP_ANALYZE: begin
        code = analyze_code;
        payload = analyze_payload;
      end
      OP_REPAIR_SOFT: begin
        code = repair_code;
        payload = repair_payload;
      end
      default: begin
        code = op_code_q;
        payload = fuse_payload;
      end
    endcase
    if (aborting) begin
      code = RC_ABORTED;
      if (opcode_q == OP_REPAIR_SOFT) payload = '0;
    end
  end

  assign done = (state == S_DONE);

  // Select the memories of the next re-test pass. The scan ends at least
  // NUM_MEMS cycles after part or failed last changed, so a registered test
  // for a failed memory in the round is exact there and keeps the 128-bit
  // reduction off the scan set's select.
  logic [NUM_MEMS-1:0] pass_set;
  logic [NUM_MEMS-1:0] round_end_passed;
  logic any_failed;
  logic more_rounds;

  assign pass_set = part & ~failed & ~not_run;
  assign round_end_passed = passed | (part & ~failed & ~not_run);
  assign more_rounds = (round < ROUND_W'(REPAIR_ROUNDS)) && any_failed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_failed <= 1'b0;
    end else begin
      any_failed <= ((part & failed) != '0);
    end
  end

  // Register the outcome writes of a re-test pass, and its end with them, so
  // that the memory decode starts from flops. The pass waits one cycle longer.
  // A write in the cycle of the pass end is not taken, as the pass is over.
  logic                             pass_end;
  logic                             tw_en_q;
  logic     [            MEM_W-1:0] tw_mem_q;
  outcome_e                         tw_outcome_q;
  logic                             tc_en_q;
  logic     [          GROUP_W-1:0] tc_group_q;
  logic     [COLLARS_PER_GROUP-1:0] tc_mask_q;
  outcome_e                         tc_outcome_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_end <= 1'b0;
      tw_en_q  <= 1'b0;
      tc_en_q  <= 1'b0;
    end else begin
      pass_end <= (state == S_PASS_WAIT) && rt_done;
      tw_en_q  <= (state == S_PASS_WAIT) && !pass_end && tw_en;
      tc_en_q  <= (state == S_PASS_WAIT) && !pass_end && tc_en;
    end
  end

  always_ff @(posedge clk) begin
    tw_mem_q     <= tw_mem;
    tw_outcome_q <= tw_outcome;
    tc_group_q   <= tc_group;
    tc_mask_q    <= tc_mask;
    tc_outcome_q <= tc_outcome;
  end

  // Note the outcome of each re-test as the dispatcher writes it
  logic [NUM_MEMS-1:0] outcome_fail;
  logic [NUM_MEMS-1:0] outcome_missed;

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_outcome
    logic single;
    logic cleared;

    assign single = tw_en_q && (tw_mem_q == MEM_W'(m));
    assign cleared = tc_en_q && (tc_group_q == GROUP_W'(m / CPG)) && tc_mask_q[m%CPG];
    assign outcome_fail[m] = single && (tw_outcome_q == MO_FAIL);
    assign outcome_missed[m] = (single && (tw_outcome_q != MO_FAIL) && (tw_outcome_q != MO_PASS))
        || (cleared && (tc_outcome_q != MO_PASS) && (tc_outcome_q != MO_FAIL));
  end

  // Add the memory's word count to its group's work while its entry is read.
  // Both are picked in one registered step and added in the next, in every
  // cycle. The memory holds from the cycle before its read request until the
  // read data, which come two cycles after the request at the earliest, and the
  // work changes only with read data and between passes.
  logic [WORDS_W-1:0] read_words;
  logic [ WORK_W-1:0] group_work;
  logic [ WORK_W-1:0] work_sum;

  always_ff @(posedge clk) begin
    read_words <= MEM_WORDS[mem];
    group_work <= rt_work[mem_group];
    work_sum   <= group_work + WORK_W'(read_words);
  end

  // Mark a memory of a round or of the re-test pass one cycle after its entry
  // is read, and clear the mask one cycle after a shift or a pass ends, from
  // registered flags alone, so that neither the read data nor the repair
  // unit's answer fans out to the flags of every memory. The next pass starts
  // two cycles later at the earliest, and the end of a round's scan counts a
  // part mark still in flight.
  logic any_held;
  logic pass_held;
  logic mark_took;
  logic mark_part;
  logic mark_not_run;
  logic rt_mark;
  logic [MEM_W-1:0] mark_mem;
  logic rt_clear;

  // Note whether the entry read holds a re-test, and one of the current pass. A stale slot of
  // alg 3 is never re-tested.
  logic [SETTING_SLOTS-1:0] slot_held;

  for (genvar s = 0; s < SETTING_SLOTS; s++) begin : g_slot_held
    assign slot_held[s] = rd_data.failing.slots[s].used && !rd_stale[s];
  end

  assign any_held = rd_data.failing.march_c || (slot_held != '0);

  always_comb begin
    unique case (rt_pass)
      RT_MARCH_C: pass_held = rd_data.failing.march_c;
      RT_SLOT_0: pass_held = slot_held[0];
      default: pass_held = slot_held[1];
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_took <= 1'b0;
      mark_part <= 1'b0;
      mark_not_run <= 1'b0;
      rt_mark <= 1'b0;
      mark_mem <= '0;
      rt_clear <= 1'b0;
    end else begin
      mark_took <= 1'b0;
      mark_part <= 1'b0;
      mark_not_run <= 1'b0;

      // An analysed memory whose signature failed takes no part and is not repaired
      if ((state == S_WAIT) && rd_data_valid && (scan == SC_ROUND)) begin
        if ((round == ROUND_W'(1)) && rd_data.analysed && entry_sig) begin
          mark_took <= 1'b1;
        end else if ((rd_data.verdict == VD_REPAIRABLE) &&
                     (round != ROUND_W'(1) || rd_data.analysed)) begin
          mark_took <= 1'b1;
          if (any_held) begin
            mark_part <= 1'b1;
          end else begin
            mark_not_run <= 1'b1;
          end
        end
      end

      rt_mark  <= (state == S_WAIT) && rd_data_valid && (scan == SC_PASS) && pass_held;
      mark_mem <= mem;
      rt_clear <= ((state == S_OP_WAIT) && op_done) || ((state == S_PASS_WAIT) && pass_end);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rt_mask <= '0;
    end else if (rt_clear) begin
      rt_mask <= '0;
    end else if (rt_mark) begin
      rt_mask[mark_mem] <= 1'b1;
    end
  end

  // Step to the next re-test pass, or to the end of the round
  function automatic logic last_pass(retest_pass_e pass);
    return pass == RT_SLOT_1;
  endfunction

  function automatic retest_pass_e next_pass(retest_pass_e pass);
    return (pass == RT_MARCH_C) ? RT_SLOT_0 : RT_SLOT_1;
  endfunction

  // Sequence the commands. A command start, the end of a scan and the end of a
  // re-test pass register their update of the per-memory flags and scan set, and
  // S_APPLY makes it, so that these decisions drive only a few flops.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      writing <= 1'b0;
      scan <= SC_ANALYZE;
      update <= APPLY_ANALYZE;
      opcode_q <= OP_ANALYZE;
      groups_q <= '0;
      aborting <= 1'b0;
      abort_sent <= 1'b0;
      index <= '0;
      scan_set <= '0;
      entry <= '0;
      spare <= '0;
      round <= '0;
      chain_error <= 1'b0;
      op_code_q <= RC_OK;
      op_info_q <= '0;
      took <= '0;
      part <= '0;
      failed <= '0;
      not_run <= '0;
      passed <= '0;
      counts <= '0;
      rt_pass <= RT_MARCH_C;
      rt_any <= 1'b0;
      round_member <= 1'b0;
      final_repaired <= 1'b0;
      rt_work <= '0;
    end else begin
      if (abort && (state != S_IDLE)) aborting <= 1'b1;
      if (op_abort) abort_sent <= 1'b1;

      // Take the outcomes and the round marks
      failed  <= failed | outcome_fail;
      not_run <= not_run | outcome_missed;
      if (mark_took) took[mark_mem] <= 1'b1;
      if (mark_part) part[mark_mem] <= 1'b1;
      if (mark_not_run) not_run[mark_mem] <= 1'b1;
      if (mark_part || mark_not_run) round_member <= 1'b1;

      unique case (state)
        S_IDLE: begin
          if (start) begin
            opcode_q <= opcode;
            groups_q <= groups;
            aborting <= 1'b0;
            abort_sent <= 1'b0;
            counts <= '0;
            chain_error <= 1'b0;
            unique case (opcode)
              OP_ANALYZE: begin
                scan   <= SC_ANALYZE;
                update <= APPLY_ANALYZE;
                state  <= S_APPLY;
              end
              OP_REPAIR_SOFT: begin
                scan   <= SC_ROUND;
                round  <= ROUND_W'(1);
                update <= APPLY_REPAIR;
                state  <= S_APPLY;
              end
              default: state <= S_OP;
            endcase
          end
        end

        // Repair unit operation
        S_OP: begin
          if (op_ready) state <= S_OP_WAIT;
        end

        S_OP_WAIT: begin
          if (op_done) begin
            op_code_q <= op_code;
            op_info_q <= op_info;
            if (opcode_q != OP_REPAIR_SOFT || aborting || abort) begin
              state <= S_DONE;
            end else if (op_code != RC_OK) begin
              chain_error <= 1'b1;
              scan <= SC_FINAL;
              update <= APPLY_CHAIN_ERROR;
              state <= S_APPLY;
            end else begin
              rt_pass <= RT_MARCH_C;
              scan <= SC_PASS;
              rt_any <= 1'b0;
              rt_work <= '0;
              update <= APPLY_PASS;
              state <= S_APPLY;
            end
          end
        end

        // Walk the memories of the scan set
        S_SCAN: begin
          if (aborting || abort) begin
            state <= S_DONE;
          end else if (!scan_end) begin
            if (scan_set[mem]) state <= S_READ;
            else index <= index + 1'b1;
          end else begin
            unique case (scan)
              // Shift in every round with a memory taking part, also when none has a re-test
              SC_ROUND: begin
                if (!round_member && !mark_part && !mark_not_run) begin
                  scan   <= SC_FINAL;
                  update <= APPLY_FINAL;
                  state  <= S_APPLY;
                end else begin
                  state <= S_OP;
                end
              end
              SC_PASS: begin
                if (rt_any) begin
                  state <= S_PASS;
                end else if (!last_pass(rt_pass)) begin
                  rt_pass <= next_pass(rt_pass);
                  update  <= APPLY_PASS;
                  state   <= S_APPLY;
                end else if (more_rounds) begin
                  round  <= round + 1'b1;
                  scan   <= SC_ROUND;
                  update <= APPLY_ROUND;
                  state  <= S_APPLY;
                end else begin
                  scan   <= SC_FINAL;
                  update <= APPLY_LAST_ROUND;
                  state  <= S_APPLY;
                end
              end
              default: state <= S_DONE;
            endcase
          end
        end

        S_READ: begin
          if (rd_ready) state <= S_WAIT;
        end

        S_WAIT: begin
          if (rd_data_valid) begin
            entry <= rd_data;
            state <= S_SCAN;
            index <= index + 1'b1;
            unique case (scan)
              SC_ANALYZE: begin
                index <= index;
                state <= S_VERDICT;
              end
              // The round's flags are marked a cycle later
              SC_ROUND: ;
              SC_PASS: begin
                if (pass_held) begin
                  rt_any <= 1'b1;
                  rt_work[mem_group] <= work_sum;
                end
              end
              // A memory with the lost flag that passed every re-test counts as not run
              default: begin
                index <= index;
                state <= S_VERDICT;
                final_repaired <= passed[mem] && !rd_data.failing.lost;
                if (passed[mem] && !rd_data.failing.lost) begin
                  entry.verdict <= VD_CLEAN;
                  entry.tested <= 1'b0;
                  entry.analysed <= 1'b0;
                  entry.failing <= '0;
                  counts[CNT_REPAIRED] <= counts[CNT_REPAIRED] + 1'b1;
                end else if (not_run[mem] || passed[mem]) begin
                  counts[CNT_NOT_RUN] <= counts[CNT_NOT_RUN] + 1'b1;
                end else begin
                  counts[CNT_NOT_REPAIRED] <= counts[CNT_NOT_REPAIRED] + 1'b1;
                end
              end
            endcase
          end
        end

        // ANALYZE reports the entry as it was read, and both commands then write it back
        S_VERDICT: begin
          if (aborting || abort) begin
            state <= S_DONE;
          end else if (rec_ready) begin
            // Count the memory once its VERDICT record is written
            if (scan == SC_ANALYZE) counts[verdict_slot] <= counts[verdict_slot] + 1'b1;
            spare <= '0;
            if (scan == SC_ANALYZE) state <= S_SPARE;
            else if (final_repaired) begin
              writing <= 1'b1;
              state   <= S_WRITE;
            end else begin
              index <= index + 1'b1;
              state <= S_SCAN;
            end
          end
        end

        S_SPARE: begin
          if (aborting || abort) begin
            state <= S_DONE;
          end else if (!spare_shown || rec_ready) begin
            spare <= spare + 1'b1;
            if (spare == SPARE_W'(SPARES - 1)) begin
              entry.analysed <= 1'b1;
              writing <= 1'b1;
              state <= S_WRITE;
            end
          end
        end

        S_WRITE: begin
          if (wr_ready) begin
            writing <= 1'b0;
            index   <= index + 1'b1;
            state   <= S_SCAN;
          end
        end

        // Re-test pass
        S_PASS: begin
          state <= (aborting || abort) ? S_DONE : S_PASS_WAIT;
        end

        // The pass set is taken in S_APPLY, after the last outcomes of the
        // pass are in failed and not_run
        S_PASS_WAIT: begin
          if (pass_end) begin
            rt_any <= 1'b0;
            rt_work <= '0;
            scan <= SC_PASS;
            state <= S_APPLY;
            if (!last_pass(rt_pass)) begin
              rt_pass <= next_pass(rt_pass);
              update  <= APPLY_PASS;
            end else begin
              update <= APPLY_EMPTY;
            end
          end
        end

        // Update the flags and start the scan
        S_APPLY: begin
          index <= '0;
          state <= S_SCAN;
          unique case (update)
            APPLY_ANALYZE: scan_set <= all_groups;
            APPLY_REPAIR: begin
              scan_set <= '1;
              round_member <= 1'b0;
              took <= '0;
              part <= '0;
              failed <= '0;
              not_run <= '0;
              passed <= '0;
            end
            APPLY_FINAL: scan_set <= took;
            APPLY_CHAIN_ERROR: begin
              not_run  <= not_run | part;
              scan_set <= took;
            end
            APPLY_PASS: scan_set <= pass_set;
            APPLY_EMPTY: scan_set <= '0;
            APPLY_ROUND: begin
              passed <= round_end_passed;
              round_member <= 1'b0;
              scan_set <= part & failed;
              part <= '0;
              failed <= '0;
            end
            APPLY_LAST_ROUND: begin
              passed   <= round_end_passed;
              scan_set <= took;
            end
          endcase
        end

        S_DONE: state <= S_IDLE;

        default: state <= S_IDLE;
      endcase
    end
  end

endmodule
