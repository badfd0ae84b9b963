// Command scheduler

module nmb_sched
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    nmb_cmd_if.sched cmd,
    nmb_reg_if.sched regs,
    nmb_ring_if.sched ring,
    nmb_repair_if.sched repair,

    // Safety and repair state
    input  logic        fault,
    input  logic [ 3:0] fault_code,
    output logic        fault_clear,
    input  logic        fault_abort,
    input  logic        repair_ready,
    input  logic        repair_error,
    input  logic [31:0] fuse_status,

    // Settings of other units
    output logic [WATCHDOG_W-1:0] watchdog,
    output logic [          15:0] fuse_prog,
    output logic [          15:0] fuse_sense,
    output logic [           7:0] fuse_retry
);

  // Decoder
  logic [63:0] word;
  logic killed;
  dcmd_t dcmd;

  // Registers
  logic [BUDGET_W-1:0] budget;
  logic [PAUSE_W-1:0] pause;
  logic cfg_valid;
  logic [PADDR_W-1:0] cfg_addr;
  logic [31:0] cfg_data;
  logic [NUM_MEMS-1:0][WEIGHT_W-1:0] weight;
  logic weight_written;
  instr_t [UCODE_DEPTH-1:0] ucode;
  logic [UCODE_DEPTH-1:0] ucode_ok;
  logic [UCODE_DEPTH-1:0] ucode_transparent;
  logic [UCODE_DEPTH-1:0][WORD_OPS_W-1:0] ucode_word_ops;
  logic ucode_settled;
  logic ucode_write;
  logic [UCODE_AW-1:0] ucode_entry;
  logic [MEM_W-1:0] regs_result_mem;
  result_t regs_result;
  logic [MEM_W-1:0] regs_sig_mem;
  sig_entry_t regs_sig;

  // RUN and re-test passes
  logic link_retry;
  logic [NUM_GROUPS-1:0] stop_request;
  logic run_start;
  logic [NUM_GROUPS-1:0] run_groups;
  logic run_by_mem;
  logic [MEM_W-1:0] run_mem;
  logic [BUDGET_W-1:0] run_budget;
  job_t run_job;
  logic run_done;
  tally_t tally;
  logic pass_start;
  logic [BUDGET_W-1:0] pass_budget;
  job_t pass_job;
  logic rt_start;
  retest_pass_e rt_pass;
  logic [NUM_MEMS-1:0] rt_mask;
  logic [NUM_GROUPS-1:0][WORK_W-1:0] rt_work;

  // Repair image and commands
  logic image_flush;
  logic want_valid;
  logic [MEM_W-1:0] want_mem;
  logic have;
  image_t have_entry;
  logic upd_valid;
  logic upd_ready;
  logic [MEM_W-1:0] upd_mem;
  logic upd_failed;
  logic upd_retest;
  verdict_e upd_verdict;
  repair_t upd_repair;
  job_setting_t upd_setting;
  logic upd_idle;
  logic seq_rd_valid;
  logic [MEM_W-1:0] seq_rd_mem;
  logic seq_rd_ready;
  logic seq_rd_data_valid;
  image_t seq_rd_data;
  logic [SETTING_SLOTS-1:0] seq_rd_stale;
  logic seq_wr_valid;
  logic [MEM_W-1:0] seq_wr_mem;
  image_t seq_wr_data;
  logic seq_wr_ready;
  logic rep_start;
  opcode_e rep_opcode;
  logic [NUM_GROUPS-1:0] rep_groups;
  logic rep_done;
  rcode_e rep_code;
  logic [51:0] rep_payload;
  logic rep_rec_valid;
  logic [63:0] rep_rec;

  // Ring traffic
  logic job_valid;
  logic [GROUP_W-1:0] job_group;
  job_t job;
  logic job_ready;
  logic job_withdrawn;
  logic [GROUP_W-1:0] withdrawn_group;
  logic res_valid;
  logic [GROUP_W-1:0] res_group;
  jres_t res;
  logic res_ready;
  logic diag_valid;
  logic [GROUP_W-1:0] diag_group;
  diag_req_t diag_req;
  logic diag_ready;
  logic drsp_valid;
  logic [GROUP_W-1:0] drsp_group;
  diag_rsp_t drsp;
  logic [NUM_GROUPS-1:0] ucode_pending;
  logic [NUM_GROUPS-1:0] link_ready;
  logic [NUM_GROUPS-1:0] lost_edge;

  // Result table
  logic tw_en;
  logic [MEM_W-1:0] tw_mem;
  outcome_e tw_outcome;
  logic tw_overflow;
  logic [JOB_FAILS_W-1:0] tw_fails;
  logic tc_en;
  logic [GROUP_W-1:0] tc_group;
  logic [COLLARS_PER_GROUP-1:0] tc_mask;
  outcome_e tc_outcome;
  logic [MEM_W-1:0] diag_mem;
  outcome_e diag_outcome;
  logic ts_en;
  logic [MEM_W-1:0] ts_mem;
  logic ts_set;
  logic ts_compare;
  sig_key_t ts_key;
  logic [NUM_MEMS-1:0] sig_fail;

  // SIGNATURE and signature fetches
  logic sig_start;
  logic sig_fetch;
  logic [GROUP_W-1:0] sig_group;
  logic [COLLAR_W-1:0] sig_collar;
  logic [SIG_CHUNK_IDX_W-1:0] sig_chunk;
  logic [SIG_CHUNK_W-1:0] sig_data;
  logic sig_unreachable;
  logic sig_lost;
  logic sig_done;
  rcode_e sig_code;
  logic sig_streamed;
  logic sig_matched;
  logic sig_rec_valid;
  logic [63:0] sig_rec;
  logic sig_msg_valid;
  logic [GROUP_W-1:0] sig_msg_group;
  dn_kind_e sig_msg_kind;
  logic [DN_W-1:0] sig_msg_payload;
  logic sig_msg_ready;
  logic sig_msg_taken;
  logic srsp_valid;
  logic [GROUP_W-1:0] srsp_group;
  sig_rsp_t srsp;

  // In-field mode and events
  logic infield_start;
  logic [WINDOW_W-1:0] infield_window;
  logic [WORD_OPS_W-1:0] infield_word_ops;
  logic [PERIOD_W-1:0] infield_period;
  logic infield_done;
  rcode_e infield_code;
  logic infield;
  logic frame_valid;
  logic [GROUP_W-1:0] frame_group;
  infield_t frame;
  logic frame_ready;
  logic frame_taken;
  logic evt_valid;
  logic [GROUP_W-1:0] evt_group;
  event_t evt;
  logic evt_rec_valid;
  logic [63:0] evt_rec;
  logic evt_rec_ready;

  // Records and status
  logic rec_valid;
  logic [63:0] rec;
  logic rec_ready;
  logic busy;
  logic [3:0] opcode;
  status_word_t status_word;

  // Register the stop inputs at the border. Both copies act on ABORT, a safety fault and a lost
  // group only from these registers, so that no path from another unit enters the scheduler's
  // logic, and the host's kill count takes ABORT in the same cycle as abort_q.
  logic abort_q;
  logic fault_abort_q;
  logic [NUM_GROUPS-1:0] unreachable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
      fault_abort_q <= 1'b0;
      unreachable_q <= '0;
    end else begin
      abort_q <= cmd.abort;
      fault_abort_q <= fault_abort;
      unreachable_q <= ring.unreachable;
    end
  end

  // Register the ready lines and FUSE_STATUS where they enter. The link offers each ready line a
  // cycle ahead, and a read of FUSE_STATUS samples it in the setup cycle.
  logic [NUM_GROUPS-1:0] dn_ready_q;
  logic [31:0] fuse_status_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dn_ready_q <= '0;
      fuse_status_q <= '0;
    end else begin
      dn_ready_q <= ring.dn_ready_next;
      fuse_status_q <= fuse_status;
    end
  end

  // Abort on a safety fault, and kill every command queued at the start of its abort cycle
  logic abort_any;
  logic [3:0] fault_kill;

  assign abort_any = abort_q || fault_abort_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_kill <= '0;
    end else if (fault_abort_q) begin
      fault_kill <= cmd.cmd_level;
    end else if (cmd.cmd_valid && cmd.cmd_ready && fault_kill != '0) begin
      fault_kill <= fault_kill - 1'b1;
    end
  end

  nmb_sched_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd_valid       (cmd.cmd_valid),
      .cmd             (cmd.cmd),
      .cmd_killed      (cmd.cmd_killed || (fault_kill != '0)),
      .cmd_ready       (cmd.cmd_ready),
      .abort           (abort_q),
      .fault_abort     (fault_abort_q),
      .word            (word),
      .killed          (killed),
      .dcmd            (dcmd),
      .budget          (budget),
      .pause           (pause),
      .cfg_valid       (cfg_valid),
      .cfg_addr        (cfg_addr),
      .cfg_data        (cfg_data),
      .ucode_settled   (ucode_settled),
      .link_retry      (link_retry),
      .run_start       (run_start),
      .run_groups      (run_groups),
      .run_by_mem      (run_by_mem),
      .run_mem         (run_mem),
      .run_budget      (run_budget),
      .run_job         (run_job),
      .run_done        (run_done),
      .tally           (tally),
      .diag_valid      (diag_valid),
      .diag_group      (diag_group),
      .diag_req        (diag_req),
      .diag_ready      (diag_ready),
      .drsp_valid      (drsp_valid),
      .drsp_group      (drsp_group),
      .drsp            (drsp),
      .lost_edge       (lost_edge),
      .diag_mem        (diag_mem),
      .diag_outcome    (diag_outcome),
      .unreachable     (unreachable_q),
      .sig_start       (sig_start),
      .sig_fetch       (sig_fetch),
      .sig_group       (sig_group),
      .sig_collar      (sig_collar),
      .sig_chunk       (sig_chunk),
      .sig_data        (sig_data),
      .sig_unreachable (sig_unreachable),
      .sig_lost        (sig_lost),
      .sig_done        (sig_done),
      .sig_code        (sig_code),
      .sig_streamed    (sig_streamed),
      .sig_matched     (sig_matched),
      .sig_rec_valid   (sig_rec_valid),
      .sig_rec         (sig_rec),
      .infield_start   (infield_start),
      .infield_window  (infield_window),
      .infield_word_ops(infield_word_ops),
      .infield_period  (infield_period),
      .infield_done    (infield_done),
      .infield_code    (infield_code),
      .repair_ready    (repair.ready),
      .rep_start       (rep_start),
      .rep_opcode      (rep_opcode),
      .rep_groups      (rep_groups),
      .rep_done        (rep_done),
      .rep_code        (rep_code),
      .rep_payload     (rep_payload),
      .rep_rec_valid   (rep_rec_valid),
      .rep_rec         (rep_rec),
      .rec_valid       (rec_valid),
      .rec             (rec),
      .rec_ready       (rec_ready),
      .busy            (busy),
      .opcode          (opcode)
  );

  nmb_sched_decode u_decode (
      .clk              (clk),
      .rst_n            (rst_n),
      .word             (word),
      .killed           (killed),
      .ucode_ok         (ucode_ok),
      .ucode_transparent(ucode_transparent),
      .ucode_word_ops   (ucode_word_ops),
      .infield          (infield),
      .dcmd             (dcmd)
  );

  nmb_sched_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .setup            (regs.setup),
      .setup_addr       (regs.setup_addr),
      .setup_data       (regs.setup_data),
      .wr_valid         (regs.wr_valid),
      .wr_error         (regs.wr_error),
      .rd_valid         (regs.rd_valid),
      .rd_data          (regs.rd_data),
      .rd_error         (regs.rd_error),
      .cfg_valid        (cfg_valid),
      .cfg_addr         (cfg_addr),
      .cfg_data         (cfg_data),
      .busy             (busy),
      .infield          (infield),
      .budget           (budget),
      .pause            (pause),
      .watchdog         (watchdog),
      .fuse_prog        (fuse_prog),
      .fuse_sense       (fuse_sense),
      .fuse_retry       (fuse_retry),
      .fuse_status      (fuse_status_q),
      .weight           (weight),
      .weight_written   (weight_written),
      .ucode            (ucode),
      .ucode_ok         (ucode_ok),
      .ucode_transparent(ucode_transparent),
      .ucode_word_ops   (ucode_word_ops),
      .ucode_settled    (ucode_settled),
      .ucode_write      (ucode_write),
      .ucode_entry      (ucode_entry),
      .fault            (fault),
      .fault_code       (fault_code),
      .fault_clear      (fault_clear),
      .result_mem       (regs_result_mem),
      .result           (regs_result),
      .sig_mem          (regs_sig_mem),
      .sig_entry        (regs_sig)
  );

  // Start a RUN, or a re-test pass of REPAIR SOFT under the default budget
  assign pass_start = run_start || rt_start;
  assign pass_budget = rt_start ? budget : run_budget;

  // A re-test job takes its setting from the memory's image entry
  assign pass_job = rt_start ? '0 : run_job;

  nmb_sched_dispatch u_dispatch (
      .clk            (clk),
      .rst_n          (rst_n),
      .run_start      (pass_start),
      .run_groups     (run_groups),
      .run_by_mem     (run_by_mem),
      .run_mem        (run_mem),
      .run_budget     (pass_budget),
      .run_job        (pass_job),
      .run_retest     (rt_start),
      .run_pass       (rt_pass),
      .run_mask       (rt_mask),
      .run_work       (rt_work),
      .abort          (abort_any),
      .run_done       (run_done),
      .tally          (tally),
      .weight         (weight),
      .weight_written (weight_written),
      .link_ready     (link_ready),
      .ucode_pending  (ucode_pending),
      .idle           (ring.idle),
      .unreachable    (unreachable_q),
      .lost_edge      (lost_edge),
      .job_valid      (job_valid),
      .job_group      (job_group),
      .job            (job),
      .job_ready      (job_ready),
      .job_withdrawn  (job_withdrawn),
      .withdrawn_group(withdrawn_group),
      .res_valid      (res_valid),
      .res_group      (res_group),
      .res            (res),
      .res_ready      (res_ready),
      .image_flush    (image_flush),
      .want_valid     (want_valid),
      .want_mem       (want_mem),
      .have           (have),
      .have_entry     (have_entry),
      .upd_valid      (upd_valid),
      .upd_ready      (upd_ready),
      .upd_mem        (upd_mem),
      .upd_failed     (upd_failed),
      .upd_retest     (upd_retest),
      .upd_verdict    (upd_verdict),
      .upd_repair     (upd_repair),
      .upd_setting    (upd_setting),
      .upd_idle       (upd_idle),
      .wr_en          (tw_en),
      .wr_mem         (tw_mem),
      .wr_outcome     (tw_outcome),
      .wr_overflow    (tw_overflow),
      .wr_fails       (tw_fails),
      .clr_en         (tc_en),
      .clr_group      (tc_group),
      .clr_mask       (tc_mask),
      .clr_outcome    (tc_outcome),
      .sig_en         (ts_en),
      .sig_mem        (ts_mem),
      .sig_set        (ts_set),
      .sig_compare    (ts_compare),
      .sig_key        (ts_key)
  );

  nmb_sched_result u_result (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (tw_en),
      .wr_mem      (tw_mem),
      .wr_outcome  (tw_outcome),
      .wr_overflow (tw_overflow),
      .wr_fails    (tw_fails),
      .clr_en      (tc_en),
      .clr_group   (tc_group),
      .clr_mask    (tc_mask),
      .clr_outcome (tc_outcome),
      .sig_en      (ts_en),
      .sig_mem     (ts_mem),
      .sig_set     (ts_set),
      .sig_compare (ts_compare),
      .sig_key     (ts_key),
      .rd_a_mem    (regs_result_mem),
      .rd_a        (regs_result),
      .rd_sig_mem  (regs_sig_mem),
      .rd_sig      (regs_sig),
      .rd_b_mem    (diag_mem),
      .rd_b_outcome(diag_outcome),
      .sig_fail    (sig_fail),
      .ucode_write (ucode_write)
  );

  // Keep a memory whose signature failed out of the REPAIR SOFT shift
  assign repair.hold = sig_fail;

  nmb_sched_image u_image (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_valid         (repair.rd_valid),
      .rd_mem           (repair.rd_mem),
      .rd_ready         (repair.rd_ready),
      .rd_data_valid    (repair.rd_data_valid),
      .rd_data          (repair.rd_data),
      .wr_valid         (repair.wr_valid),
      .wr_mem           (repair.wr_mem),
      .wr_data          (repair.wr_data),
      .wr_ready         (repair.wr_ready),
      .flush            (image_flush),
      .want_valid       (want_valid),
      .want_mem         (want_mem),
      .have             (have),
      .have_entry       (have_entry),
      .upd_valid        (upd_valid),
      .upd_ready        (upd_ready),
      .upd_mem          (upd_mem),
      .upd_failed       (upd_failed),
      .upd_retest       (upd_retest),
      .upd_verdict      (upd_verdict),
      .upd_repair       (upd_repair),
      .upd_setting      (upd_setting),
      .upd_idle         (upd_idle),
      .seq_rd_valid     (seq_rd_valid),
      .seq_rd_mem       (seq_rd_mem),
      .seq_rd_ready     (seq_rd_ready),
      .seq_rd_data_valid(seq_rd_data_valid),
      .seq_rd_data      (seq_rd_data),
      .seq_rd_stale     (seq_rd_stale),
      .seq_wr_valid     (seq_wr_valid),
      .seq_wr_mem       (seq_wr_mem),
      .seq_wr_data      (seq_wr_data),
      .seq_wr_ready     (seq_wr_ready),
      .ucode_write      (ucode_write)
  );

  nmb_sched_repair u_repair (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (rep_start),
      .opcode       (rep_opcode),
      .groups       (rep_groups),
      .abort        (abort_any),
      .done         (rep_done),
      .code         (rep_code),
      .payload      (rep_payload),
      .rec_valid    (rep_rec_valid),
      .rec          (rep_rec),
      .rec_ready    (rec_ready),
      .rd_valid     (seq_rd_valid),
      .rd_mem       (seq_rd_mem),
      .rd_ready     (seq_rd_ready),
      .rd_data_valid(seq_rd_data_valid),
      .rd_data      (seq_rd_data),
      .rd_stale     (seq_rd_stale),
      .wr_valid     (seq_wr_valid),
      .wr_mem       (seq_wr_mem),
      .wr_data      (seq_wr_data),
      .wr_ready     (seq_wr_ready),
      .op_valid     (repair.op_valid),
      .op           (repair.op),
      .op_ready     (repair.op_ready),
      .op_abort     (repair.abort),
      .op_done      (repair.done),
      .op_code      (repair.done_code),
      .op_info      (repair.done_info),
      .rt_start     (rt_start),
      .rt_pass      (rt_pass),
      .rt_mask      (rt_mask),
      .rt_work      (rt_work),
      .rt_done      (run_done),
      .tw_en        (tw_en),
      .tw_mem       (tw_mem),
      .tw_outcome   (tw_outcome),
      .tc_en        (tc_en),
      .tc_group     (tc_group),
      .tc_mask      (tc_mask),
      .tc_outcome   (tc_outcome),
      .sig_fail     (sig_fail)
  );

  // Try an unreachable group again at the next command that needs the ring. The link keeps such
  // a group stopped until it sees another stop.
  assign stop_request = link_retry ? unreachable_q : '0;

  nmb_sched_ring u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .dn_valid       (ring.dn_valid),
      .dn_group       (ring.dn_group),
      .dn_kind        (ring.dn_kind),
      .dn_payload     (ring.dn_payload),
      .dn_ready       (dn_ready_q),
      .link_ready     (link_ready),
      .up_valid       (ring.up_valid),
      .up_group       (ring.up_group),
      .up_kind        (ring.up_kind),
      .up_payload     (ring.up_payload),
      .up_ready       (ring.up_ready),
      .stop           (ring.stop),
      .abort          (abort_any),
      .stop_request   (stop_request),
      .lost_edge      (lost_edge),
      .job_valid      (job_valid),
      .job_group      (job_group),
      .job            (job),
      .job_ready      (job_ready),
      .job_withdrawn  (job_withdrawn),
      .withdrawn_group(withdrawn_group),
      .diag_valid     (diag_valid),
      .diag_group     (diag_group),
      .diag_req       (diag_req),
      .diag_ready     (diag_ready),
      .sig_valid      (sig_msg_valid),
      .sig_group      (sig_msg_group),
      .sig_kind       (sig_msg_kind),
      .sig_payload    (sig_msg_payload),
      .sig_ready      (sig_msg_ready),
      .sig_taken      (sig_msg_taken),
      .infield_valid  (frame_valid),
      .infield_group  (frame_group),
      .infield        (frame),
      .infield_ready  (frame_ready),
      .infield_taken  (frame_taken),
      .ucode_write    (ucode_write),
      .ucode_entry    (ucode_entry),
      .ucode          (ucode),
      .ucode_pending  (ucode_pending),
      .res_valid      (res_valid),
      .res_group      (res_group),
      .res            (res),
      .res_ready      (res_ready),
      .drsp_valid     (drsp_valid),
      .drsp_group     (drsp_group),
      .drsp           (drsp),
      .srsp_valid     (srsp_valid),
      .srsp_group     (srsp_group),
      .srsp           (srsp),
      .evt_valid      (evt_valid),
      .evt_group      (evt_group),
      .evt            (evt)
  );

  nmb_sched_sig u_sig (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (sig_start),
      .fetch        (sig_fetch),
      .group        (sig_group),
      .collar       (sig_collar),
      .chunk        (sig_chunk),
      .data         (sig_data),
      .unreachable  (sig_unreachable),
      .lost         (sig_lost),
      .abort        (abort_any),
      .done         (sig_done),
      .done_code    (sig_code),
      .streamed     (sig_streamed),
      .matched      (sig_matched),
      .rec_valid    (sig_rec_valid),
      .rec          (sig_rec),
      .rec_ready    (rec_ready),
      .msg_valid    (sig_msg_valid),
      .msg_group    (sig_msg_group),
      .msg_kind     (sig_msg_kind),
      .msg_payload  (sig_msg_payload),
      .msg_ready    (sig_msg_ready),
      .msg_taken    (sig_msg_taken),
      .link_ready   (link_ready),
      .ucode_pending(ucode_pending),
      .dn_ready     (dn_ready_q),
      .srsp_valid   (srsp_valid),
      .srsp_group   (srsp_group),
      .srsp         (srsp)
  );

  nmb_sched_infield u_infield (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (infield_start),
      .alg        (run_job.alg),
      .entry      (run_job.start),
      .window     (infield_window),
      .word_ops   (infield_word_ops),
      .period     (infield_period),
      .groups     (run_groups),
      .abort      (abort_any),
      .active     (infield),
      .done       (infield_done),
      .done_code  (infield_code),
      .frame_valid(frame_valid),
      .frame_group(frame_group),
      .frame      (frame),
      .frame_ready(frame_ready),
      .frame_taken(frame_taken),
      .taken_group(ring.dn_group),
      .dn_ready   (dn_ready_q),
      .lost_edge  (lost_edge)
  );

  nmb_sched_event u_event (
      .clk      (clk),
      .rst_n    (rst_n),
      .evt_valid(evt_valid),
      .evt_group(evt_group),
      .evt      (evt),
      .rec_valid(evt_rec_valid),
      .rec      (evt_rec),
      .rec_ready(evt_rec_ready)
  );

  // Report the status
  always_comb begin
    status_word = '0;
    status_word.cmd_level = cmd.cmd_level;
    status_word.res_level = cmd.res_level;
    status_word.busy = busy;
    status_word.infield = infield;
    status_word.repair_ready = repair_ready;
    status_word.repair_error = repair_error;
    status_word.fault = fault;
    status_word.fault_code = fault_code;
    status_word.jtag_overflow = cmd.jtag_overflow;
    status_word.opcode = opcode;
    status_word.unreachable = 8'(unreachable_q);
  end

  assign cmd.status.busy = busy;
  assign cmd.status.infield = infield;
  assign cmd.status.opcode = opcode_e'(opcode);
  assign cmd.status.unreachable = unreachable_q;

  nmb_sched_records u_records (
      .clk          (clk),
      .rst_n        (rst_n),
      .status_req   (cmd.status_req),
      .status_word  (status_word),
      .rec_valid    (rec_valid),
      .rec          (rec),
      .rec_ready    (rec_ready),
      .evt_rec_valid(evt_rec_valid),
      .evt_rec      (evt_rec),
      .evt_rec_ready(evt_rec_ready),
      .res_valid    (cmd.res_valid),
      .res          (cmd.res),
      .res_ready    (cmd.res_ready)
  );

endmodule
