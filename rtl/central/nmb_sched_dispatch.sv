// RUN job dispatch under the power budget

module nmb_sched_dispatch
  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // RUN control
    input  logic                                      run_start,
    input  logic         [NUM_GROUPS-1:0]             run_groups,
    input  logic                                      run_by_mem,
    input  logic         [     MEM_W-1:0]             run_mem,
    input  logic         [  BUDGET_W-1:0]             run_budget,
    input  job_t                                      run_job,
    input  logic                                      run_retest,
    input  retest_pass_e                              run_pass,
    input  logic         [  NUM_MEMS-1:0]             run_mask,
    input  logic         [NUM_GROUPS-1:0][WORK_W-1:0] run_work,
    input  logic                                      abort,
    output logic                                      run_done,
    output tally_t                                    tally,

    // Weights
    input logic [NUM_MEMS-1:0][WEIGHT_W-1:0] weight,
    input logic                              weight_written,

    // Group lines
    input  logic [NUM_GROUPS-1:0] link_ready,
    input  logic [NUM_GROUPS-1:0] ucode_pending,
    input  logic [NUM_GROUPS-1:0] idle,
    input  logic [NUM_GROUPS-1:0] unreachable,
    output logic [NUM_GROUPS-1:0] lost_edge,

    // Jobs out
    output logic               job_valid,
    output logic [GROUP_W-1:0] job_group,
    output job_t               job,
    input  logic               job_ready,
    input  logic               job_withdrawn,
    input  logic [GROUP_W-1:0] withdrawn_group,

    // Job results in
    input  logic                res_valid,
    input  logic  [GROUP_W-1:0] res_group,
    input  jres_t               res,
    output logic                res_ready,

    // Repair image
    output logic                     image_flush,
    output logic                     want_valid,
    output logic         [MEM_W-1:0] want_mem,
    input  logic                     have,
    // verilator lint_off UNUSEDSIGNAL
    // A job takes the allocation and a failing setting of its entry, not the verdict flags
    input  image_t                   have_entry,
    // verilator lint_on UNUSEDSIGNAL
    output logic                     upd_valid,
    input  logic                     upd_ready,
    output logic         [MEM_W-1:0] upd_mem,
    output logic                     upd_failed,
    output logic                     upd_retest,
    output verdict_e                 upd_verdict,
    output repair_t                  upd_repair,
    output job_setting_t             upd_setting,
    input  logic                     upd_idle,

    // Result table
    output logic                             wr_en,
    output logic     [            MEM_W-1:0] wr_mem,
    output outcome_e                         wr_outcome,
    output logic                             wr_overflow,
    output logic     [      JOB_FAILS_W-1:0] wr_fails,
    output logic                             clr_en,
    output logic     [          GROUP_W-1:0] clr_group,
    output logic     [COLLARS_PER_GROUP-1:0] clr_mask,
    output outcome_e                         clr_outcome,

    // Signature-fail flags in the result table
    output logic                 sig_en,
    output logic     [MEM_W-1:0] sig_mem,
    output logic                 sig_set,
    output logic                 sig_compare,
    output sig_key_t             sig_key
);

  localparam int unsigned CPG = COLLARS_PER_GROUP;
  localparam int unsigned FIFO_PTR_W = COLLAR_W;
  localparam int unsigned HOLD_W = $clog2(STOP_BOUND);

  // Ignore the idle line for this long after a stop. The link lowers it only a few cycles
  // after the stop reaches it, and a job that had not started yet shows an idle group till then.
  localparam int unsigned IDLE_SETTLE = 16;


  // Keep the RUN state
  logic active;
  logic [BUDGET_W-1:0] budget;
  logic [BUDGET_W-1:0] reserved;
  logic sweeping;
  logic [GROUP_W-1:0] sweep_group;
  logic stop_wait;
  logic held_old;
  job_t job_q;
  logic retest;
  retest_pass_e retest_pass;
  logic ending;

  logic [NUM_GROUPS-1:0][CPG-1:0] pending;
  logic [NUM_GROUPS-1:0][CPG-1:0] queued;
  logic [NUM_GROUPS-1:0][CPG-1:0][1:0] refusals;
  logic [NUM_GROUPS-1:0][WORK_W-1:0] work;

  logic [NUM_GROUPS-1:0][CPG-1:0][COLLAR_W-1:0] fifo;
  logic [NUM_GROUPS-1:0][FIFO_PTR_W-1:0] fifo_head;
  logic [NUM_GROUPS-1:0][FIFO_PTR_W-1:0] fifo_tail;
  logic [NUM_GROUPS-1:0][FIFO_PTR_W:0] fifo_count;

  logic [NUM_GROUPS-1:0] busy;
  logic [NUM_GROUPS-1:0][COLLAR_W-1:0] busy_collar;
  logic [NUM_GROUPS-1:0][WEIGHT_W-1:0] busy_weight;
  logic [NUM_GROUPS-1:0] started;

  logic [NUM_GROUPS-1:0] hold;
  logic [NUM_GROUPS-1:0][WEIGHT_W-1:0] hold_weight;
  logic [NUM_GROUPS-1:0][HOLD_W-1:0] hold_timer;

  logic [NUM_GROUPS-1:0] lost;
  logic [NUM_GROUPS-1:0] lost_req;

  logic [NUM_GROUPS-1:0][CPG-1:0][WEIGHT_W-1:0] weight_grid;
  assign weight_grid = weight;

  // Keep the memories without compare data out of a transparent RUN. They are retired as not
  // tested, and every other job of such a memory runs in signature mode.
  logic skip_run;
  logic [NUM_GROUPS-1:0][CPG-1:0] skip;

  assign skip_run = !retest && (job_q.alg == ALG_TRANSPARENT);
  assign skip = skip_run ? NO_COMPARE : '0;

  // Invalidate the pick pipeline on any change
  logic [NUM_GROUPS-1:0] ucode_pending_q;
  logic [NUM_GROUPS-1:0] unreachable_q;
  logic [NUM_GROUPS-1:0] release_now;
  logic res_take;
  logic res_hit;
  logic land;
  logic lost_fire;
  logic [GROUP_W-1:0] lost_group;
  logic act_retire;
  logic act_dispatch;
  logic change;
  logic change_q;
  logic stale;

  assign lost_edge = unreachable & ~unreachable_q;

  assign change = run_start || abort || sweeping || stop_wait || res_take || land || lost_fire ||
      weight_written || (|release_now) || (|lost_edge) || (ucode_pending != ucode_pending_q);
  assign stale = change || change_q || act_retire || act_dispatch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ucode_pending_q <= '0;
      unreachable_q <= '0;
      change_q <= 1'b1;
    end else begin
      ucode_pending_q <= ucode_pending;
      unreachable_q <= unreachable;
      change_q <= change || act_retire || act_dispatch;
    end
  end

  // Sum the reserved weight
  logic [BUDGET_W-1:0] reserved_sum;

  always_comb begin
    reserved_sum = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (busy[g]) reserved_sum += BUDGET_W'(busy_weight[g]);
      else if (hold[g]) reserved_sum += BUDGET_W'(hold_weight[g]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) reserved <= '0;
    else reserved <= reserved_sum;
  end

  // Pick the next job
  logic pass_ok;
  retire_t retire_sel;
  pick_t dispatch_sel;
  logic act_ok;
  logic [NUM_GROUPS-1:0][COLLAR_W-1:0] fifo_head_collar;
  logic [NUM_GROUPS-1:0] fifo_nonempty;
  logic [NUM_GROUPS-1:0] group_free;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_free
    assign fifo_head_collar[g] = fifo[g][fifo_head[g]];
    assign fifo_nonempty[g] = (fifo_count[g] != '0);
    assign group_free[g] = !busy[g] && !hold[g] && !lost[g] && !ucode_pending_q[g];
  end

  nmb_sched_pick u_pick (
      .clk             (clk),
      .rst_n           (rst_n),
      .active          (active),
      .sweeping        (sweeping),
      .stale           (stale),
      .budget          (budget),
      .reserved        (reserved),
      .weight_grid     (weight_grid),
      .pending         (pending),
      .queued          (queued),
      .skip            (skip),
      .work            (work),
      .fifo_head_collar(fifo_head_collar),
      .fifo_nonempty   (fifo_nonempty),
      .group_free      (group_free),
      .pass_ok         (pass_ok),
      .retire_sel      (retire_sel),
      .dispatch_sel    (dispatch_sel)
  );

  assign act_ok = pass_ok && !change;
  assign act_retire = act_ok && retire_sel.valid;
  // The link readiness is not part of the pass, so that a busy link cannot starve it
  assign job_valid = act_ok && !retire_sel.valid && dispatch_sel.valid &&
      link_ready[dispatch_sel.group] && have;
  assign act_dispatch = job_valid && job_ready;

  // Apply a retirement or a dispatch to the memory flags, work counters and refusal queues in
  // the next cycle, from registers. The decision comes late in its cycle, and the pick pipeline
  // reads that state again only three cycles after it, so the delay costs no pass.
  logic retire_q;
  logic [GROUP_W-1:0] retire_group_q;
  logic [COLLAR_W-1:0] retire_collar_q;
  logic retire_from_fifo_q;
  logic [WORDS_W-1:0] retire_words_q;
  logic retire_untested;
  logic retire_untested_q;
  logic dispatch_q;
  logic [GROUP_W-1:0] dispatch_group_q;
  logic [COLLAR_W-1:0] dispatch_collar_q;
  logic dispatch_from_fifo_q;
  logic [WORK_W-1:0] dispatch_work_q;
  logic [NUM_GROUPS-1:0][CPG-1:0] taken_q;
  logic [NUM_GROUPS-1:0][CPG-1:0] pending_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_q   <= 1'b0;
      dispatch_q <= 1'b0;
    end else begin
      retire_q   <= act_retire;
      dispatch_q <= act_dispatch;
    end
    retire_group_q       <= retire_sel.group;
    retire_collar_q      <= retire_sel.collar;
    retire_from_fifo_q   <= retire_sel.from_fifo;
    retire_words_q       <= retire_sel.words;
    retire_untested_q    <= retire_untested;
    dispatch_group_q     <= dispatch_sel.group;
    dispatch_collar_q    <= dispatch_sel.collar;
    dispatch_from_fifo_q <= dispatch_sel.from_fifo;
    // A pass is acted on only if no work counter changed on its way, so the group's work that
    // it carries is still the counter's value and spares the lookup
    dispatch_work_q      <= dispatch_sel.work - WORK_W'(dispatch_sel.words);
  end

  // Mark the memory whose flags change at the end of this cycle, for the end of a RUN. A drop
  // never meets a late update, because ABORT and a lost group block the pass in the cycle
  // before, so the drop reads the flags directly.
  always_comb begin
    taken_q = '0;
    if (retire_q) taken_q[retire_group_q][retire_collar_q] = 1'b1;
    if (dispatch_q) taken_q[dispatch_group_q][dispatch_collar_q] = 1'b1;
  end

  assign pending_now = pending & ~taken_q;

  assign retire_untested = skip_run && NO_COMPARE[{retire_sel.group, retire_sel.collar}];

  // Fetch the image entry of the proposed memory while the proposal waits
  assign image_flush = run_start;
  assign want_valid = active && !sweeping && dispatch_sel.valid;
  assign want_mem = {dispatch_sel.group, dispatch_sel.collar};

  // Take the memory's failing setting of the re-test pass
  slot_key_t retest_key;
  logic [NUM_BG-1:0] retest_bg;

  assign retest_key = (retest_pass == RT_SLOT_1) ? have_entry.failing.slots[1].key :
      have_entry.failing.slots[0].key;
  assign retest_bg = (retest_pass == RT_SLOT_1) ? have_entry.failing.slots[1].bg_mask :
      have_entry.failing.slots[0].bg_mask;

  // Start from the kept allocation, and re-test with the memory's failing setting
  always_comb begin
    job = job_q;
    job.collar = dispatch_sel.collar;
    job.clear_log = !started[dispatch_sel.group];
    job.signature = !retest && (job_q.signature || NO_COMPARE[{dispatch_sel.group, dispatch_sel.collar}]);
    for (int unsigned i = 0; i < SPARE_ROWS; i++) begin
      job.kept.rows[i].used = have_entry.rows[i].state.used;
      job.kept.rows[i].defective = have_entry.rows[i].state.defective;
      job.kept.rows[i].row = have_entry.rows[i].row;
    end
    for (int unsigned i = 0; i < SPARE_COLS; i++) begin
      job.kept.cols[i].used = have_entry.cols[i].state.used;
      job.kept.cols[i].defective = have_entry.cols[i].state.defective;
      job.kept.cols[i].bit_index = have_entry.cols[i].bit_index;
    end
    if (retest && (retest_pass == RT_MARCH_C)) begin
      job.alg     = ALG_MARCH_C;
      job.bg_mask = have_entry.failing.march_c_bg;
      job.start   = '0;
      job.pause   = '0;
    end else if (retest) begin
      job.alg     = retest_key.user ? ALG_USER : ALG_MARCH_9N;
      job.bg_mask = retest_bg;
      job.start   = retest_key.start;
      job.pause   = retest_key.pause;
    end
  end
  assign job_group = dispatch_sel.group;

  // Take job results. No result is taken while a retirement lands, which may touch the same
  // group's counters. Under a stop only the result that the ring side held in the abort cycle
  // is taken, because the up port took it before that cycle, and the sweep waits until it has
  // landed, so that a result never lands beside a drop.
  logic [MEM_W-1:0] res_mem;
  logic [WORDS_W-1:0] res_words;
  logic res_requeue;
  logic stop_start;
  logic held_waiting;

  assign held_waiting = held_old && res_valid;
  assign res_ready = !sweeping && (lost_req == '0) && upd_ready && !retire_q &&
      (stop_wait ? held_waiting : (!abort || active));
  assign res_take = res_valid && res_ready;
  assign res_hit = res_take && busy[res_group] && (busy_collar[res_group] == res.collar);
  assign res_mem = {res_group, res.collar};

  // Write a tested memory's result into the image. A re-test that passes leaves it alone until
  // the whole REPAIR SOFT round is known, and a signature job leaves it alone for good.
  assign upd_valid = res_hit && !res.signature &&
      ((res.code == JR_FAIL) || ((res.code == JR_PASS) && !retest));
  assign upd_mem = res_mem;
  assign upd_failed = (res.code == JR_FAIL);
  assign upd_retest = retest;
  assign upd_verdict = res.verdict;
  assign upd_repair = res.repair;
  // A failing setting of alg 1 always has start zero
  always_comb begin
    upd_setting.alg = job_q.alg;
    upd_setting.start = (job_q.alg == ALG_MARCH_9N) ? '0 : job_q.start;
    upd_setting.pause = job_q.pause;
    upd_setting.bg_mask = job_q.bg_mask;
  end
  assign res_requeue = (res.code == JR_REFUSED) &&
      (refusals[res_group][res.collar] < 2'(BUSY_RETRIES));

  always_comb begin
    word_list_t list;
    res_words = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      list = group_word_list(g);
      if (res_group == GROUP_W'(g)) res_words = list[res.collar];
    end
  end

  // Land a taken result on the counters, flags and result table in the next cycle, from
  // registers, so that the held message's group reaches no counter in the cycle it is taken.
  // The group is kept one-hot, so that each group's counters update from their own line. Only
  // the image update leaves in the cycle of the take.
  logic [GROUP_W-1:0] land_group;
  logic [NUM_GROUPS-1:0] landing;
  logic [COLLAR_W-1:0] land_collar;
  jres_code_e land_code;
  logic land_signature;
  logic land_overflow;
  logic [JOB_FAILS_W-1:0] land_fails;
  logic land_requeue;
  logic [WORDS_W-1:0] land_words;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land <= 1'b0;
      landing <= '0;
    end else begin
      land <= res_hit;
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        landing[g] <= res_hit && (res_group == GROUP_W'(g));
      end
    end
    land_group     <= res_group;
    land_collar    <= res.collar;
    land_code      <= res.code;
    land_signature <= res.signature;
    land_overflow  <= res.overflow && !res.signature;
    land_fails     <= res.signature ? '0 : res.fails;
    land_requeue   <= res_requeue;
    land_words     <= res_words;
  end

  // Drop unreachable groups, and every group on ABORT, one per cycle
  logic [NUM_GROUPS-1:0] lost_first;
  logic [GROUP_W-1:0] drop_group;
  logic [NUM_GROUPS-1:0] drop_line;
  logic drop_fire;
  logic [CPG-1:0] drop_pending;
  logic finish;
  logic [$clog2(CPG+1)-1:0] sweep_count;
  logic [$clog2(CPG+1)-1:0] lost_count;

  always_comb begin
    logic seen;
    lost_first = '0;
    lost_group = '0;
    seen = 1'b0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (lost_req[g] && !seen) begin
        lost_first[g] = 1'b1;
        lost_group = GROUP_W'(g);
      end
      seen = seen || lost_req[g];
    end
  end

  assign lost_fire = !sweeping && (lost_req != '0) && !land;
  assign finish = active && !sweeping && !stop_wait && (pending_now == '0) &&
      ((busy & ~landing) == '0) && (lost_req == '0) && !(land && land_requeue);
  assign stop_start = abort && active && !sweeping && !stop_wait && !finish;
  assign drop_fire = lost_fire || sweeping;
  assign drop_group = sweeping ? sweep_group : lost_group;
  assign drop_pending = pending[drop_group];

  // Select the dropped group's state one-hot, with no encoded group on the way
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_drop
    assign drop_line[g] = sweeping ? (sweep_group == GROUP_W'(g)) : lost_first[g];
  end

  // Count what a drop leaves untested in every group, the pending memories and for a lost
  // group also its running job, so that the dropped group only selects a count
  logic [NUM_GROUPS-1:0][$bits(sweep_count)-1:0] group_pending_count;

  always_comb begin
    lost_count = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_pending_count[g] = '0;
      for (int unsigned c = 0; c < CPG; c++) begin
        group_pending_count[g] += $bits(sweep_count)'(pending[g][c]);
      end
      if (lost_first[g]) lost_count |= group_pending_count[g] + $bits(lost_count)'(busy[g]);
    end
  end

  assign sweep_count = group_pending_count[sweep_group];

  // Write the result table

  always_comb begin
    wr_en = 1'b0;
    wr_mem = '0;
    wr_outcome = MO_NONE;
    wr_overflow = 1'b0;
    wr_fails = '0;
    if (drop_fire) begin
      wr_en = busy[drop_group];
      wr_mem = {drop_group, busy_collar[drop_group]};
      wr_outcome = sweeping ? MO_ABORTED : MO_NOT_TESTED;
    end else if (land) begin
      wr_mem = {land_group, land_collar};
      unique case (land_code)
        JR_PASS: begin
          wr_en = 1'b1;
          wr_outcome = MO_PASS;
          wr_overflow = land_overflow;
          wr_fails = land_fails;
        end
        JR_FAIL: begin
          wr_en = 1'b1;
          wr_outcome = MO_FAIL;
          wr_overflow = land_overflow;
          wr_fails = land_fails;
        end
        JR_REFUSED: begin
          wr_en = !land_requeue;
          wr_outcome = MO_NOT_TESTED;
        end
        JR_ABORTED: begin
          wr_en = 1'b1;
          wr_outcome = MO_ABORTED;
        end
        default: begin
          wr_en = 1'b1;
          wr_outcome = MO_NOT_TESTED;
        end
      endcase
    end else if (act_retire) begin
      wr_en = 1'b1;
      wr_mem = {retire_sel.group, retire_sel.collar};
      wr_outcome = retire_untested ? MO_NOT_TESTED : MO_OVER_BUDGET;
    end
  end

  // Set the signature-fail flag on a failing signature job, clear it on a passing one, and
  // let a compare job of a RUN clear it where its setting covers the failing one. A re-test
  // runs only on a memory whose flag is clear.
  assign sig_en = land && ((land_code == JR_PASS) || (land_code == JR_FAIL)) &&
      (land_signature || !retest);
  assign sig_mem = {land_group, land_collar};
  assign sig_set = land_signature && (land_code == JR_FAIL);
  assign sig_compare = !land_signature;
  assign sig_key = '{alg: job_q.alg, start: job_q.start, bg_mask: job_q.bg_mask};

  assign clr_en = drop_fire;
  assign clr_group = drop_group;
  assign clr_mask = drop_pending;
  assign clr_outcome = sweeping ? MO_ABORTED : MO_NOT_TESTED;

  // Hold the weight of a stopped job. A group with a job that is not landing already keeps
  // finish low, so the hold leaves finish out to keep the retirement's flag update off its path.
  logic [NUM_GROUPS-1:0] hold_start;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_hold
    assign hold_start[g] = busy[g] && !landing[g] && (lost_edge[g] ||
        (abort && active && !(res_hit && (res_group == GROUP_W'(g))) &&
         !(job_withdrawn && (withdrawn_group == GROUP_W'(g)))));
    assign release_now[g] = hold[g] && !busy[g] &&
        ((idle[g] && (hold_timer[g] >= HOLD_W'(IDLE_SETTLE))) ||
         (hold_timer[g] == HOLD_W'(STOP_BOUND - 2)));
  end

  // Update the state
  function automatic logic [WORK_W-1:0] start_work(int unsigned g, logic [NUM_GROUPS-1:0] groups,
                                                   logic by_mem, logic [MEM_W-1:0] mem);
    word_list_t list;
    list = group_word_list(g);
    if (!by_mem) return groups[g] ? WORK_W'(group_words(g)) : '0;
    if (mem[MEM_W-1:COLLAR_W] != GROUP_W'(g)) return '0;
    return WORK_W'(list[mem[COLLAR_W-1:0]]);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      sweeping <= 1'b0;
      sweep_group <= '0;
      stop_wait <= 1'b0;
      held_old <= 1'b0;
      job_q <= '0;
      retest <= 1'b0;
      retest_pass <= RT_MARCH_C;
      ending <= 1'b0;
      budget <= '0;
      pending <= '0;
      queued <= '0;
      refusals <= '0;
      work <= '0;
      fifo <= '0;
      fifo_head <= '0;
      fifo_tail <= '0;
      fifo_count <= '0;
      busy <= '0;
      busy_collar <= '0;
      busy_weight <= '0;
      started <= '0;
      hold <= '0;
      hold_weight <= '0;
      hold_timer <= '0;
      lost <= '0;
      lost_req <= '0;
      tally <= '0;
      run_done <= 1'b0;
    end else begin
      run_done <= 1'b0;

      // Complete once the last result is in the image
      if (ending && upd_idle) begin
        ending   <= 1'b0;
        run_done <= 1'b1;
      end

      // Start a RUN
      if (run_start) begin
        active <= 1'b1;
        job_q <= run_job;
        retest <= run_retest;
        retest_pass <= run_pass;
        budget <= run_budget;
        queued <= '0;
        refusals <= '0;
        fifo_head <= '0;
        fifo_tail <= '0;
        fifo_count <= '0;
        started <= '0;
        lost <= '0;
        lost_req <= '0;
        tally <= '0;
        for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
          work[g] <= run_retest ? run_work[g] : start_work(g, run_groups, run_by_mem, run_mem);
          for (int unsigned c = 0; c < CPG; c++) begin
            if (run_retest) pending[g][c] <= run_mask[g*CPG+c];
            else pending[g][c] <= run_by_mem ? (run_mem == MEM_W'(g * CPG + c)) : run_groups[g];
          end
        end
      end

      // Stop the RUN on ABORT, after the result held in the abort cycle has landed
      if (stop_start && !res_valid) begin
        sweeping <= 1'b1;
        sweep_group <= '0;
      end else if (stop_start) begin
        stop_wait <= 1'b1;
        held_old  <= !res_take;
      end else if (stop_wait && held_waiting) begin
        held_old <= !res_take;
      end else if (stop_wait) begin
        stop_wait <= 1'b0;
        held_old <= 1'b0;
        sweeping <= 1'b1;
        sweep_group <= '0;
      end

      // Note the groups that became unreachable
      if (active && !sweeping) begin
        lost_req <= (lost_req & ~(lost_fire ? lost_first : '0)) | (lost_edge & ~lost);
      end

      // Retire an over-budget memory
      if (retire_q) begin
        pending[retire_group_q][retire_collar_q] <= 1'b0;
        queued[retire_group_q][retire_collar_q] <= 1'b0;
        work[retire_group_q] <= work[retire_group_q] - WORK_W'(retire_words_q);
        if (retire_from_fifo_q) begin
          fifo_head[retire_group_q]  <= fifo_head[retire_group_q] + 1'b1;
          fifo_count[retire_group_q] <= fifo_count[retire_group_q] - 1'b1;
        end
        tally.not_tested  <= tally.not_tested + 1'b1;
        tally.over_budget <= tally.over_budget || !retire_untested_q;
      end

      // Take the dispatched memory off its group's work
      if (dispatch_q) begin
        pending[dispatch_group_q][dispatch_collar_q] <= 1'b0;
        queued[dispatch_group_q][dispatch_collar_q] <= 1'b0;
        work[dispatch_group_q] <= dispatch_work_q;
        if (dispatch_from_fifo_q) begin
          fifo_head[dispatch_group_q]  <= fifo_head[dispatch_group_q] + 1'b1;
          fifo_count[dispatch_group_q] <= fifo_count[dispatch_group_q] - 1'b1;
        end
      end

      // Take back a job that ABORT kept from leaving, so that it counts as never started
      if (job_withdrawn) begin
        busy[withdrawn_group] <= 1'b0;
        pending[withdrawn_group][busy_collar[withdrawn_group]] <= 1'b1;
      end

      // Dispatch a job
      if (act_dispatch) begin
        busy[dispatch_sel.group] <= 1'b1;
        busy_collar[dispatch_sel.group] <= dispatch_sel.collar;
        busy_weight[dispatch_sel.group] <= dispatch_sel.weight;
        started[dispatch_sel.group] <= 1'b1;
      end

      // Take a job result
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        if (landing[g]) begin
          busy[g] <= 1'b0;
          if (land_requeue) begin
            refusals[g][land_collar] <= refusals[g][land_collar] + 1'b1;
            pending[g][land_collar] <= 1'b1;
            queued[g][land_collar] <= 1'b1;
            work[g] <= work[g] + WORK_W'(land_words);
            fifo[g][fifo_tail[g]] <= land_collar;
            fifo_tail[g] <= fifo_tail[g] + 1'b1;
            fifo_count[g] <= fifo_count[g] + 1'b1;
          end
        end
      end
      if (land) begin
        unique case (land_code)
          JR_PASS: tally.tested <= tally.tested + 1'b1;
          JR_FAIL: begin
            tally.tested <= tally.tested + 1'b1;
            tally.failed <= tally.failed + 1'b1;
          end
          JR_REFUSED: begin
            if (!land_requeue) begin
              tally.not_tested <= tally.not_tested + 1'b1;
            end
          end
          JR_ABORTED: tally.aborted <= 1'b1;
          default: tally.not_tested <= tally.not_tested + 1'b1;
        endcase
      end

      // Drop a group: unreachable, or swept by ABORT
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        if (drop_line[g]) begin
          pending[g] <= '0;
          queued[g] <= '0;
          work[g] <= '0;
          fifo_head[g] <= '0;
          fifo_tail[g] <= '0;
          fifo_count[g] <= '0;
          busy[g] <= 1'b0;
        end
      end
      if (drop_fire) begin
        if (sweeping) begin
          tally.not_tested <= tally.not_tested + COUNT_W'(sweep_count);
          tally.aborted <= 1'b1;
          if (sweep_group == GROUP_W'(NUM_GROUPS - 1)) begin
            sweeping <= 1'b0;
            active   <= 1'b0;
            lost_req <= '0;
            ending   <= 1'b1;
          end else begin
            sweep_group <= sweep_group + 1'b1;
          end
        end else begin
          lost[drop_group] <= 1'b1;
          tally.not_tested <= tally.not_tested + COUNT_W'(lost_count);
        end
      end

      // Start and end the holds
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        if (hold_start[g]) begin
          hold[g] <= 1'b1;
          hold_weight[g] <= busy_weight[g];
          hold_timer[g] <= '0;
        end else if (release_now[g]) begin
          hold[g] <= 1'b0;
        end else if (hold[g]) begin
          hold_timer[g] <= hold_timer[g] + 1'b1;
        end
      end

      // Finish when nothing is pending or running
      if (finish) begin
        active <= 1'b0;
        ending <= 1'b1;
      end
    end
  end

endmodule
