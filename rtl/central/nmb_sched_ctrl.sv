// Command sequencer

module nmb_sched_ctrl
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Command queue
    input  logic        cmd_valid,
    input  logic [63:0] cmd,
    input  logic        cmd_killed,
    output logic        cmd_ready,
    input  logic        abort,
    input  logic        fault_abort,

    // Decoder
    output logic  [63:0] word,
    output logic         killed,
    input  dcmd_t        dcmd,

    // Registers
    input  logic [BUDGET_W-1:0] budget,
    input  logic [ PAUSE_W-1:0] pause,
    output logic                cfg_valid,
    output logic [ PADDR_W-1:0] cfg_addr,
    output logic [        31:0] cfg_data,
    input  logic                ucode_settled,

    // Ring
    output logic link_retry,

    // RUN
    output logic                    run_start,
    output logic   [NUM_GROUPS-1:0] run_groups,
    output logic                    run_by_mem,
    output logic   [     MEM_W-1:0] run_mem,
    output logic   [  BUDGET_W-1:0] run_budget,
    output job_t                    run_job,
    input  logic                    run_done,
    input  tally_t                  tally,

    // DIAG
    output logic                       diag_valid,
    output logic      [   GROUP_W-1:0] diag_group,
    output diag_req_t                  diag_req,
    input  logic                       diag_ready,
    input  logic                       drsp_valid,
    input  logic      [   GROUP_W-1:0] drsp_group,
    input  diag_rsp_t                  drsp,
    input  logic      [NUM_GROUPS-1:0] lost_edge,
    output logic      [     MEM_W-1:0] diag_mem,
    input  outcome_e                   diag_outcome,

    // SIGNATURE and the signature fetch of DIAG
    input  logic   [     NUM_GROUPS-1:0] unreachable,
    output logic                         sig_start,
    output logic                         sig_fetch,
    output logic   [        GROUP_W-1:0] sig_group,
    output logic   [       COLLAR_W-1:0] sig_collar,
    output logic   [SIG_CHUNK_IDX_W-1:0] sig_chunk,
    output logic   [    SIG_CHUNK_W-1:0] sig_data,
    output logic                         sig_unreachable,
    output logic                         sig_lost,
    input  logic                         sig_done,
    input  rcode_e                       sig_code,
    input  logic                         sig_streamed,
    input  logic                         sig_matched,
    input  logic                         sig_rec_valid,
    input  logic   [               63:0] sig_rec,

    // INFIELD
    output logic                    infield_start,
    output logic   [  WINDOW_W-1:0] infield_window,
    output logic   [WORD_OPS_W-1:0] infield_word_ops,
    output logic   [  PERIOD_W-1:0] infield_period,
    input  logic                    infield_done,
    input  rcode_e                  infield_code,

    // Repair commands
    input  logic                     repair_ready,
    output logic                     rep_start,
    output opcode_e                  rep_opcode,
    output logic    [NUM_GROUPS-1:0] rep_groups,
    input  logic                     rep_done,
    input  rcode_e                   rep_code,
    input  logic    [          51:0] rep_payload,
    input  logic                     rep_rec_valid,
    input  logic    [          63:0] rep_rec,

    // Records
    output logic        rec_valid,
    output logic [63:0] rec,
    input  logic        rec_ready,

    // Status
    output logic       busy,
    output logic [3:0] opcode
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_DECODE,
    ST_EXEC,
    ST_RUN,
    ST_DIAG_START,
    ST_DIAG_REQ,
    ST_DIAG_WAIT,
    ST_DIAG_ENTRY,
    ST_DIAG_MAP,
    ST_REPAIR,
    ST_INFIELD,
    ST_SIG_START,
    ST_SIG,
    ST_FINISH,
    ST_ABORT_ACK
  } state_e;

  localparam int unsigned CHUNK_W = (MAP_CHUNKS > 1) ? $clog2(MAP_CHUNKS) : 1;

  state_e state;
  logic [PENDING_W-1:0] abort_pending;
  logic abort_seen;
  logic [3:0] finish_code;
  logic [REC_PAYLOAD_W-1:0] finish_payload;

  // DIAG progress
  logic [GROUP_W-1:0] group_q;
  logic [COLLAR_W-1:0] collar_q;
  logic [LOG_AW-1:0] from_q;
  logic [COUNT_W-1:0] entries_q;
  maddr_t entry_addr_q;
  word_t entry_map_q;
  logic [LOG_COUNT_W-1:0] entry_count_q;
  logic [ELEM_W-1:0] entry_element_q;
  logic [BG_W-1:0] entry_bg_q;
  logic [LOG_AW-1:0] index_q;
  logic [CHUNK_W-1:0] chunk_q;
  outcome_e outcome_q;
  logic overflow_q;
  logic [JOB_FAILS_W-1:0] fails_q;
  logic diag_lost;
  logic run_stopped;
  logic diag_last;

  // A safety fault aborts like ABORT but writes no ABORT completion. One that meets a word in
  // its decode cycle is kept for the next cycle, where the word is acted on, because a fault
  // leaves no pending count behind.
  logic fault_in_decode;

  // Flag the execute cycle and a pending ABORT in registers of their own. The strobes of the
  // execute cycle reach every flag of the dispatcher, and decoded from the state they made the
  // ring side's payload miss the clock.
  (* keep *) logic exec_q;
  logic pending_q;
  logic [PENDING_W-1:0] pending_next;

  assign pending_next = abort_pending + PENDING_W'(abort && (abort_pending != '1)) -
      PENDING_W'((state == ST_ABORT_ACK) && rec_ready);
  assign abort_seen = abort || fault_abort || fault_in_decode || pending_q;
  assign busy = (state != ST_IDLE);
  assign opcode = (state == ST_ABORT_ACK) ? OP_ABORT : busy ? cmd_opcode(word) : 4'd0;
  assign cmd_ready = (state == ST_IDLE) && !abort_seen && repair_ready && ucode_settled;

  // Feed the registers and the dispatcher from the decoded word
  assign cfg_valid = exec_q && !abort_seen && (dcmd.action == ACT_CONFIG);
  assign cfg_addr = dcmd.reg_addr;
  assign cfg_data = dcmd.reg_data;

  assign run_start = exec_q && !abort_seen && (dcmd.action == ACT_RUN);
  assign infield_start = exec_q && !abort_seen && (dcmd.action == ACT_INFIELD);
  assign infield_window = dcmd.window;
  assign infield_word_ops = dcmd.word_ops;
  assign infield_period = dcmd.period;
  assign link_retry = exec_q && !abort_seen &&
      ((dcmd.action == ACT_RUN) || (dcmd.action == ACT_DIAG) || (dcmd.action == ACT_INFIELD) ||
       ((dcmd.action == ACT_REPAIR) && (rep_opcode == OP_ANALYZE || rep_opcode == OP_REPAIR_SOFT)));
  assign run_groups = dcmd.groups;

  assign rep_start = exec_q && !abort_seen && (dcmd.action == ACT_REPAIR);
  assign rep_opcode = opcode_e'(cmd_opcode(word));
  assign rep_groups = dcmd.groups;
  assign run_by_mem = dcmd.by_mem;
  assign run_mem = dcmd.mem;
  assign run_budget = (dcmd.budget != '0) ? dcmd.budget : budget;

  always_comb begin
    run_job = '0;
    run_job.alg = dcmd.alg;
    run_job.start = dcmd.start;
    run_job.bg_mask = dcmd.bg_mask;
    run_job.pause = (dcmd.pause != '0) ? dcmd.pause : pause;
    run_job.signature = dcmd.misr;
  end

  assign diag_valid = (state == ST_DIAG_REQ) && !abort_seen && !diag_lost && !lost_edge[group_q];
  assign diag_group = group_q;
  assign diag_req.collar = collar_q;
  assign diag_req.from = from_q;
  assign diag_mem = {group_q, collar_q};
  assign diag_last = (index_q == LOG_AW'(LOG_DEPTH - 1));

  // Hand a SIGNATURE word, or the memory of a DIAG, to the signature unit
  logic fetching;

  assign fetching = (cmd_opcode(word) == OP_DIAG);
  // Let the unit see ABORT and a safety fault on its own input, which wins over the start, so
  // that abort_seen drives no more loads
  assign sig_start = (state == ST_SIG_START);
  assign sig_fetch = fetching;
  assign sig_group = group_q;
  assign sig_collar = collar_q;
  assign sig_chunk = word[CF_SIG_CHUNK_LSB+:CF_SIG_CHUNK_W];
  assign sig_data = word[CF_SIG_DATA_LSB+:CF_SIG_DATA_W];
  assign sig_unreachable = unreachable[group_q];
  assign sig_lost = diag_lost || lost_edge[group_q];

  // Split the fail map into record chunks
  logic [(1<<CHUNK_W)-1:0][MAP_CHUNK_W-1:0] map_chunks;

  assign map_chunks = $bits(map_chunks)'(entry_map_q);

  // Build the records
  rec_entry_t entry_rec;
  rec_map_t map_rec;
  rec_completion_t finish_rec;
  rec_completion_t abort_rec;

  always_comb begin
    entry_rec = '0;
    entry_rec.kind = REC_DIAG_ENTRY;
    entry_rec.mem = REC_MEM_W'(diag_mem);
    entry_rec.bank = 2'(entry_addr_q.bank);
    entry_rec.row = 12'(entry_addr_q.row);
    entry_rec.col = 4'(entry_addr_q.col);
    entry_rec.element = entry_element_q;
    entry_rec.bg = entry_bg_q;
    entry_rec.count = entry_count_q;
    entry_rec.index = REC_INDEX_W'(index_q);

    map_rec = '0;
    map_rec.kind = REC_DIAG_MAP;
    map_rec.mem = REC_MEM_W'(diag_mem);
    map_rec.chunk = 2'(chunk_q);
    map_rec.map = map_chunks[chunk_q];

    finish_rec = '0;
    finish_rec.kind = REC_COMPLETION;
    finish_rec.opcode = cmd_opcode(word);
    finish_rec.code = rcode_e'(finish_code);
    finish_rec.payload = finish_payload;

    abort_rec = '0;
    abort_rec.kind = REC_COMPLETION;
    abort_rec.opcode = OP_ABORT;
    abort_rec.code = RC_OK;
  end

  always_comb begin
    rec = '0;
    rec_valid = 1'b0;
    unique case (state)
      ST_DIAG_ENTRY: begin
        rec_valid = !abort_seen;
        rec = entry_rec;
      end
      ST_DIAG_MAP: begin
        rec_valid = !abort_seen;
        rec = map_rec;
      end
      ST_REPAIR: begin
        rec_valid = rep_rec_valid;
        rec = rep_rec;
      end
      ST_SIG: begin
        rec_valid = sig_rec_valid;
        rec = sig_rec;
      end
      ST_FINISH: begin
        rec_valid = 1'b1;
        rec = finish_rec;
      end
      ST_ABORT_ACK: begin
        rec_valid = 1'b1;
        rec = abort_rec;
      end
      default: ;
    endcase
  end

  // Work out the RUN code and the payloads
  rcode_e run_code;
  pay_run_t run_payload;
  pay_diag_t diag_payload;
  pay_diag_t sig_payload;

  always_comb begin
    if (tally.aborted) run_code = RC_ABORTED;
    else if (tally.over_budget) run_code = RC_OVER_BUDGET;
    else if (tally.not_tested != '0) run_code = RC_NOT_TESTED;
    else if (tally.failed != '0) run_code = RC_FAIL;
    else run_code = RC_OK;
    run_payload = '0;
    run_payload.tested = tally.tested;
    run_payload.failed = tally.failed;
    run_payload.not_tested = tally.not_tested;
    diag_payload = '0;
    diag_payload.entries = entries_q;
    diag_payload.overflow = overflow_q;
    diag_payload.fails = fails_q;
    diag_payload.outcome = outcome_q;
    sig_payload = '0;
    if (fetching) begin
      sig_payload = diag_payload;
      sig_payload.sig_streamed = sig_streamed;
      sig_payload.sig_matched = sig_matched;
    end
  end

  // Sequence the commands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      word <= '0;
      killed <= 1'b0;
      finish_code <= '0;
      finish_payload <= '0;
      group_q <= '0;
      collar_q <= '0;
      from_q <= '0;
      entries_q <= '0;
      entry_addr_q <= '0;
      entry_map_q <= '0;
      entry_count_q <= '0;
      entry_element_q <= '0;
      entry_bg_q <= '0;
      index_q <= '0;
      chunk_q <= '0;
      outcome_q <= MO_NONE;
      overflow_q <= 1'b0;
      fails_q <= '0;
      diag_lost <= 1'b0;
      run_stopped <= 1'b0;
      abort_pending <= '0;
      fault_in_decode <= 1'b0;
      exec_q <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      abort_pending <= pending_next;
      pending_q <= (pending_next != '0);
      fault_in_decode <= fault_abort && (state == ST_DECODE);
      exec_q <= (state == ST_DECODE);

      // Remember a loss of the group that DIAG reads, whatever step it is in
      if (exec_q) diag_lost <= 1'b0;
      else if (lost_edge[group_q]) diag_lost <= 1'b1;

      // Remember a stop of the RUN after its last job, until its record is offered
      if (exec_q) run_stopped <= 1'b0;
      else if (abort_seen) run_stopped <= 1'b1;

      unique case (state)
        ST_IDLE: begin
          if (abort || pending_q) begin
            state <= ST_ABORT_ACK;
          end else if (cmd_valid && repair_ready && ucode_settled && !fault_abort) begin
            word   <= cmd;
            killed <= cmd_killed;
            state  <= ST_DECODE;
          end
        end

        ST_DECODE: state <= ST_EXEC;

        ST_EXEC: begin
          finish_payload <= '0;
          finish_code <= dcmd.code;
          state <= ST_FINISH;
          if (abort_seen) begin
            finish_code <= RC_ABORTED;
          end else begin
            unique case (dcmd.action)
              ACT_RUN: state <= ST_RUN;
              ACT_DIAG: begin
                group_q <= dcmd.mem[MEM_W-1:COLLAR_W];
                collar_q <= dcmd.mem[COLLAR_W-1:0];
                state <= ST_DIAG_START;
              end
              ACT_CONFIG: finish_code <= RC_OK;
              ACT_REPAIR: state <= ST_REPAIR;
              ACT_INFIELD: state <= ST_INFIELD;
              ACT_SIGNATURE: begin
                group_q <= dcmd.mem[MEM_W-1:COLLAR_W];
                collar_q <= dcmd.mem[COLLAR_W-1:0];
                state <= ST_SIG_START;
              end
              default: ;
            endcase
          end
        end

        ST_RUN: begin
          if (run_done) begin
            finish_code <= (run_stopped || abort_seen) ? RC_ABORTED : run_code;
            finish_payload <= run_payload;
            state <= ST_FINISH;
          end
        end

        ST_REPAIR: begin
          if (rep_done) begin
            finish_code <= rep_code;
            finish_payload <= rep_payload;
            state <= ST_FINISH;
          end
        end

        ST_INFIELD: begin
          if (abort_seen) begin
            finish_code <= RC_ABORTED;
            state <= ST_FINISH;
          end else if (infield_done) begin
            finish_code <= infield_code;
            state <= ST_FINISH;
          end
        end

        ST_DIAG_START: begin
          from_q <= '0;
          entries_q <= '0;
          outcome_q <= diag_outcome;
          overflow_q <= 1'b0;
          fails_q <= '0;
          state <= ST_DIAG_REQ;
        end

        ST_DIAG_REQ: begin
          if (abort_seen) begin
            finish_code <= RC_ABORTED;
            finish_payload <= diag_payload;
            state <= ST_FINISH;
          end else if (diag_lost) begin
            finish_code <= RC_NOT_TESTED;
            finish_payload <= diag_payload;
            state <= ST_FINISH;
          end else if (diag_ready) begin
            state <= ST_DIAG_WAIT;
          end
        end

        ST_DIAG_WAIT: begin
          if (abort_seen) begin
            finish_code <= RC_ABORTED;
            finish_payload <= diag_payload;
            state <= ST_FINISH;
          end else if (diag_lost || lost_edge[group_q]) begin
            finish_code <= RC_NOT_TESTED;
            finish_payload <= diag_payload;
            state <= ST_FINISH;
          end else if (drsp_valid && (drsp_group == group_q)) begin
            overflow_q <= drsp.overflow;
            fails_q <= drsp.fails;
            if (drsp.found) begin
              entry_addr_q <= drsp.entry.addr;
              entry_map_q <= drsp.entry.map;
              entry_count_q <= drsp.entry.count;
              entry_element_q <= drsp.entry.element;
              entry_bg_q <= drsp.entry.bg;
              index_q <= drsp.index;
              state <= ST_DIAG_ENTRY;
            end else begin
              state <= ST_SIG_START;
            end
          end
        end

        ST_DIAG_ENTRY: begin
          if (abort_seen) begin
            finish_code <= RC_ABORTED;
            finish_payload <= diag_payload;
            state <= ST_FINISH;
          end else if (rec_ready) begin
            entries_q <= entries_q + 1'b1;
            chunk_q <= '0;
            state <= ST_DIAG_MAP;
          end
        end

        ST_DIAG_MAP: begin
          if (abort_seen) begin
            finish_code <= RC_ABORTED;
            finish_payload <= diag_payload;
            state <= ST_FINISH;
          end else if (rec_ready) begin
            chunk_q <= chunk_q + 1'b1;
            if (chunk_q == CHUNK_W'(MAP_CHUNKS - 1)) begin
              if (diag_last) begin
                state <= ST_SIG_START;
              end else begin
                from_q <= index_q + 1'b1;
                state  <= ST_DIAG_REQ;
              end
            end
          end
        end

        // Fetch the last signature after the log entries, or write one chunk
        ST_SIG_START: begin
          if (abort_seen) begin
            finish_code <= RC_ABORTED;
            finish_payload <= fetching ? diag_payload : '0;
            state <= ST_FINISH;
          end else begin
            state <= ST_SIG;
          end
        end

        ST_SIG: begin
          if (abort_seen) begin
            finish_code <= RC_ABORTED;
            finish_payload <= sig_payload;
            state <= ST_FINISH;
          end else if (sig_done) begin
            finish_code <= sig_code;
            finish_payload <= sig_payload;
            state <= ST_FINISH;
          end
        end

        ST_FINISH: begin
          if (rec_ready) state <= ST_IDLE;
        end

        ST_ABORT_ACK: begin
          if (rec_ready) state <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

endmodule
