// ABORT and faults at the border of a dispatch, a pop and a push

// Port monitor of the scheduler's down and up ports, its stop lines, the
// command queue level, the fault output and the APB command pushes. Every
// value is the one just before the edge that the cycle count names.
longint unsigned mon_stop_edges[$];
longint unsigned mon_handed_edge[NUM_GROUPS];
int unsigned mon_handed_mem[NUM_GROUPS];
longint unsigned mon_held_edge[NUM_GROUPS];
longint unsigned mon_ready_rise[NUM_GROUPS];
longint unsigned mon_unreachable_rise[NUM_GROUPS];
longint unsigned mon_fault_edge = 0;
longint unsigned mon_level_rises[$];
longint unsigned mon_apb_pushes[$];
word64_t mon_apb_words[$];
logic [31:0] mon_cmd_lo = '0;
logic [3:0] mon_level = '0;
logic mon_fault = 1'b0;
logic [NUM_GROUPS-1:0] mon_ready = '0;
logic [NUM_GROUPS-1:0] mon_unreachable = '0;
bit mon_res_open = 0;
bit mon_print = 0;

initial begin
  foreach (mon_handed_edge[g]) begin
    mon_handed_edge[g] = 0;
    mon_handed_mem[g] = 0;
    mon_held_edge[g] = 0;
    mon_ready_rise[g] = 0;
    mon_unreachable_rise[g] = 0;
  end
end

function automatic void link_monitor();
  int unsigned g;

  // Job hand-over at the down port
  g = int'(dut.ring_bus.dn_group);
  if (dut.ring_bus.dn_valid === 1'b1 && dut.ring_bus.dn_kind == DN_JOB && g < NUM_GROUPS) begin
    job_t job;
    job = job_t'(dut.ring_bus.dn_payload[$bits(job_t)-1:0]);
    if (dut.ring_bus.dn_ready[g] === 1'b1) begin
      mon_handed_edge[g] = cycle;
      mon_handed_mem[g] = g * COLLARS_PER_GROUP + int'(job.collar);
      env.job_handed(mon_handed_mem[g], cycle);
      if (mon_print)
        tb_note($sformatf("link view: job of mem %0d handed to the link", mon_handed_mem[g]));
    end else begin
      mon_held_edge[g] = cycle;
    end
  end

  // Job result at the up port
  g = int'(dut.ring_bus.up_group);
  if (dut.ring_bus.up_valid === 1'b1 && dut.ring_bus.up_ready === 1'b1 &&
      dut.ring_bus.up_kind == UP_RESULT && g < NUM_GROUPS) begin
    jres_t res;
    res = jres_t'(dut.ring_bus.up_payload[$bits(jres_t)-1:0]);
    env.result_reached(g * COLLARS_PER_GROUP + int'(res.collar), res.code, cycle);
    if (mon_print)
      tb_note($sformatf("link view: result %s of mem %0d reached the scheduler", res.code.name(),
                        g * COLLARS_PER_GROUP + int'(res.collar)));
  end

  // Completion records ready to be written, once per record, at the
  // scheduler's own record port, where a record can wait behind STATUS
  // records or for room in the FIFO
  if (dut.u_sched.rec_valid === 1'b1 && !mon_res_open &&
      rec_kind(dut.u_sched.rec) == REC_COMPLETION)
    env.record_offered(dut.u_sched.rec, cycle);
  mon_res_open = (dut.u_sched.rec_valid === 1'b1 && dut.u_sched.rec_ready !== 1'b1);

  // Link readiness and unreachable flags
  for (int unsigned i = 0; i < NUM_GROUPS; i++) begin
    if (dut.ring_bus.dn_ready[i] === 1'b1 && !mon_ready[i]) mon_ready_rise[i] = cycle;
    if (dut.ring_bus.unreachable[i] === 1'b1 && !mon_unreachable[i]) mon_unreachable_rise[i] = cycle;
  end
  mon_ready = dut.ring_bus.dn_ready;
  mon_unreachable = dut.ring_bus.unreachable;

  // Stop lines of every group at once
  if (dut.ring_bus.stop === '1) mon_stop_edges.push_back(cycle);
  if (mon_print && dut.ring_bus.stop !== '0)
    tb_note($sformatf("link view: stop lines 0x%0h", dut.ring_bus.stop));

  // Fault output rising
  if (fault === 1'b1 && !mon_fault) mon_fault_edge = cycle;
  mon_fault = (fault === 1'b1);

  // Queue level rising
  if (dut.cmd_bus.cmd_level > mon_level) mon_level_rises.push_back(cycle);
  mon_level = dut.cmd_bus.cmd_level;

  // APB command pushes, in their access cycle
  if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1 && apb.pwrite === 1'b1 &&
      apb.pslverr === 1'b0) begin
    if (apb.paddr == REG_CMD_LO) mon_cmd_lo = apb.pwdata;
    if (apb.paddr == REG_CMD_HI) begin
      mon_apb_pushes.push_back(cycle);
      mon_apb_words.push_back({apb.pwdata, mon_cmd_lo});
    end
  end
endfunction

// Wait until the cycle count reads the given edge, between edges
task automatic wait_edge(longint unsigned mark);
  @(negedge clk);
  while (cycle < mark) @(negedge clk);
endtask

// Push with one APB write to CMD_HI, CMD_LO already holding the lower half.
// Called between edges after edge e, the access cycle ends at edge e + 3.
localparam int unsigned APB_LEAD = 3;

task automatic push_hi(word64_t word, output longint unsigned mark);
  bit error;
  if (mon_cmd_lo !== word[31:0]) tb_error($sformatf("CMD_LO holds 0x%08h for 0x%016h", mon_cmd_lo, word));
  env.apb.write(REG_CMD_HI, word[63:32], error);
  if (error) tb_error($sformatf("push of 0x%016h refused", word));
  #0.1;
  mark = mon_apb_pushes.size() > 0 ? mon_apb_pushes[$] : 0;
endtask

// ABORT pushed at a given edge, registered with the model
task automatic abort_at_edge(longint unsigned mark, output longint unsigned pushed);
  wait_edge(mark - APB_LEAD);
  push_hi(op_word(OP_ABORT), pushed);
  if (pushed != mark) tb_note($sformatf("ABORT pushed at cycle %0d, aimed at %0d", pushed, mark));
  void'(env.expect_command(op_word(OP_ABORT)));
  env.abort_edge_seen(pushed + 1);
endtask

// The stop lines must rise in the cycle after the abort cycle. A miss is
// counted and reported once at the end, so that the other checks of the
// case still run.
int unsigned stop_misses = 0;

task automatic expect_stop(longint unsigned abort_edge, string why);
  bit found = 0;
  wait_edge(abort_edge + 2);
  foreach (mon_stop_edges[i]) if (mon_stop_edges[i] == abort_edge + 1) found = 1;
  if (!found) begin
    stop_misses++;
    tb_note($sformatf("%s: MISS stop lines not raised in cycle %0d, after the abort cycle %0d (last at %0d)",
                      why, abort_edge + 1, abort_edge,
                      mon_stop_edges.size() > 0 ? mon_stop_edges[$] : 0));
  end
endtask

function automatic void report_stops(string name);
  if (stop_misses != 0)
    tb_error($sformatf("%s: in %0d cases the stop lines did not rise in the cycle after the abort cycle",
                       name, stop_misses));
endfunction

// Lockstep mismatch seen by the central comparator for one cycle
task automatic upset_comparator();
  @(negedge clk);
  force dut.u_safe.sched_shadow = dut.u_safe.sched_primary ^ 1'b1;
  @(negedge clk);
  release dut.u_safe.sched_shadow;
endtask

// Offsets of the abort from a hand-over that a sweep must reach
localparam int BORDER_LO = -3;
localparam int BORDER_HI = 3;

typedef enum int {
  LINK_FREE,
  LINK_QUIET
} link_state_e;

// A RUN with a zero lower half, so that ABORT can follow it with one write
function automatic run_args_t border_run(int unsigned mem);
  return run_mem(mem, 0, 0, 'b1);
endfunction

// Start the case's RUN, after an ABORT that leaves the link quiet when asked.
// Returns the reference edge from which the hand-over is predicted.
task automatic border_start(link_state_e state, int unsigned mem, output longint unsigned ref_edge,
                            output cmd_rec run_cmd);
  longint unsigned pushed;
  cmd_rec cmd;

  // Keep the record reader off the APB bus until the case's pushes are done
  env.collector_on = 0;
  wait_cycles(16);
  env.apb.write_ok(REG_CMD_LO, 32'd0);
  if (state == LINK_QUIET) begin
    @(negedge clk);
    push_hi(op_word(OP_ABORT), ref_edge);
    cmd = env.expect_command(op_word(OP_ABORT));
    env.abort_edge_seen(ref_edge + 1);
    push_hi(run_word(border_run(mem)), pushed);
    run_cmd = env.expect_command(run_word(border_run(mem)));
    run_cmd.run.push_cycle = pushed;
  end else begin
    @(negedge clk);
    push_hi(run_word(border_run(mem)), ref_edge);
    run_cmd = env.expect_command(run_word(border_run(mem)));
    run_cmd.run.push_cycle = ref_edge;
  end
endtask

// Hand-over of the case's job, zero when none came by the limit
task automatic wait_handover(int unsigned group, longint unsigned after, longint unsigned limit,
                             output longint unsigned mark);
  longint unsigned start = cycle;
  mark = 0;
  while (cycle - start < limit) begin
    @(negedge clk);
    if (mon_handed_edge[group] > after) begin
      mark = mon_handed_edge[group];
      return;
    end
  end
endtask

// Classify one case: the offset of the abort's push cycle from the
// hand-over, observed when the hand-over came, else predicted
function automatic int border_offset(longint unsigned push, longint unsigned handed,
                                     longint unsigned predicted, string why);
  if (handed != 0) begin
    if (handed > push + 1)
      tb_error($sformatf("%s: job handed to the link at cycle %0d, after the abort cycle %0d", why,
                         handed, push + 1));
    if (handed != predicted && longint'(push) - longint'(predicted) >= 0)
      tb_error($sformatf("%s: job handed over at cycle %0d, predicted %0d", why, handed, predicted));
    return int'(longint'(push) - longint'(handed));
  end
  if (longint'(push) - longint'(predicted) >= 0)
    tb_error($sformatf("%s: no hand-over by cycle %0d although the abort came %0d cycles after its cycle %0d",
                       why, push + 1, push - predicted, predicted));
  return int'(longint'(push) - longint'(predicted));
endfunction

// Every offset of the range reached in both link states
function automatic void border_coverage(int hits[link_state_e][int], string name);
  for (int s = LINK_FREE; s <= LINK_QUIET; s++) begin
    string text = "";
    for (int k = BORDER_LO; k <= BORDER_HI; k++) begin
      int count = hits[link_state_e'(s)].exists(k) ? hits[link_state_e'(s)][k] : 0;
      text = {text, $sformatf(" %0d:%0d", k, count)};
      if (count == 0)
        tb_error($sformatf("%s: offset %0d never reached with the link %s", name, k,
                           s == LINK_FREE ? "ready" : "quiet"));
    end
    tb_note($sformatf("%s: cases per offset with the link %s:%s", name,
                      s == LINK_FREE ? "ready" : "quiet", text));
  end
endfunction

// Calibrate the hand-over of the case's job from its reference edge, with a
// case like the others whose ABORT comes in mid-job
task automatic border_calibrate(link_state_e state, int unsigned mem, int unsigned next_mem,
                                output longint unsigned delay);
  longint unsigned ref_edge;
  longint unsigned handed;
  longint unsigned pushed;
  cmd_rec run_cmd;
  string why = $sformatf("calibration with the link %s", state == LINK_FREE ? "ready" : "quiet");
  border_start(state, mem, ref_edge, run_cmd);
  wait_handover(group_of(mem), ref_edge, 2000, handed);
  if (handed == 0) tb_error($sformatf("%s: no hand-over of mem %0d", why, mem));
  if (state == LINK_QUIET && mon_ready_rise[group_of(mem)] <= ref_edge)
    tb_error($sformatf("%s: the link was ready during the quiet interval", why));
  delay = handed - ref_edge;
  abort_at_edge(handed + 40, pushed);
  expect_stop(pushed + 1, why);
  env.collector_on = 1;
  wait_all_idle(STOP_BOUND, why);
  env.drain(50_000, why);
  env.check_results();
  env.run_and_check(border_run(next_mem));
  tb_note($sformatf("%s: job of mem %0d handed over %0d cycles after the %s", why, mem, delay,
                    state == LINK_FREE ? "RUN push" : "ABORT push"));
endtask

// ABORT from 3 cycles before to 3 after a hand-over, link ready and quiet
task automatic test_abort_border();
  int hits[link_state_e][int];
  int unsigned mem = 5;
  int unsigned next_mem = 14;
  env.collector_on = 1;
  env.sign_run(border_run(next_mem));
  env.link_view = 1;
  mon_print = 1;
  traffic(0);

  for (int s = LINK_FREE; s <= LINK_QUIET; s++) begin
    link_state_e state = link_state_e'(s);
    longint unsigned delay;

    // The first RUN after the power-on reset can take a cycle longer
    border_calibrate(state, mem, next_mem, delay);
    border_calibrate(state, mem, next_mem, delay);
    for (int k = BORDER_LO - 2; k <= BORDER_HI + 1; k++) begin
      longint unsigned ref_edge;
      longint unsigned predicted;
      longint unsigned pushed;
      longint unsigned handed;
      cmd_rec run_cmd;
      int offset;
      string why = $sformatf("abort_border: link %s, aim %0d", state == LINK_FREE ? "ready" : "quiet", k);
      border_start(state, mem, ref_edge, run_cmd);
      predicted = ref_edge + delay;
      abort_at_edge(longint'(predicted) + k, pushed);
      expect_stop(pushed + 1, why);
      handed = (mon_handed_edge[group_of(mem)] > ref_edge) ? mon_handed_edge[group_of(mem)] : 0;
      offset = border_offset(pushed, handed, predicted, why);
      hits[state][offset]++;
      tb_note($sformatf("%s: ABORT at offset %0d, job %s", why, offset,
                        handed != 0 ? "handed over" : "not handed over"));
      env.collector_on = 1;
      wait_all_idle(STOP_BOUND, why);
      env.drain(50_000, why);
      env.check_results();
      env.run_and_check(border_run(next_mem));
    end
  end
  border_coverage(hits, "abort_border");
  env.link_view = 0;
  report_stops("abort_border");
  finish("abort_border");
endtask

// A fault at the same points: the abort cycle is the cycle after fault rises
task automatic test_fault_border();
  int hits[link_state_e][int];
  int unsigned mem = 5;
  int unsigned next_mem = 14;
  longint unsigned latency = 0;
  env.collector_on = 1;
  env.sign_run(border_run(next_mem));
  env.link_view = 1;
  traffic(0);

  for (int s = LINK_FREE; s <= LINK_QUIET; s++) begin
    link_state_e state = link_state_e'(s);
    longint unsigned delay;

    // The first RUN after the power-on reset can take a cycle longer
    border_calibrate(state, mem, next_mem, delay);
    border_calibrate(state, mem, next_mem, delay);
    for (int k = BORDER_LO - 2; k <= BORDER_HI + 1; k++) begin
      longint unsigned ref_edge;
      longint unsigned predicted;
      longint unsigned raised;
      longint unsigned upset;
      longint unsigned handed;
      cmd_rec run_cmd;
      int offset;
      string why = $sformatf("fault_border: link %s, aim %0d", state == LINK_FREE ? "ready" : "quiet", k);
      tb_note($sformatf("%s: RUN, then a lockstep upset", why));
      border_start(state, mem, ref_edge, run_cmd);
      predicted = ref_edge + delay;

      // Aim the upset so that fault rises at the aimed offset
      if (latency == 0) upset = predicted + 8;
      else upset = longint'(predicted) + longint'(k) - longint'(latency);
      tb_note($sformatf("%s: upset in cycle %0d, hand-over predicted in %0d", why, upset, predicted));
      wait_edge(upset - 1);
      expect_fault_abort();
      upset_comparator();
      wait_fault(FAULT_LOCKSTEP_SCHD, FAULT_BOUND, why, raised);
      #0.1;
      raised = mon_fault_edge;
      if (latency == 0) begin
        latency = raised - upset;
        tb_note($sformatf("fault_border: fault rises %0d cycles after the upset", latency));
      end
      env.abort_edge_seen(raised + 1);
      expect_stop(raised + 1, why);
      handed = (mon_handed_edge[group_of(mem)] > ref_edge) ? mon_handed_edge[group_of(mem)] : 0;
      offset = border_offset(raised, handed, predicted, why);
      hits[state][offset]++;
      tb_note($sformatf("%s: fault at offset %0d, job %s", why, offset,
                        handed != 0 ? "handed over" : "not handed over"));
      env.collector_on = 1;
      border_clear(why, next_mem, FAULT_LOCKSTEP_SCHD);
    end
  end
  border_coverage(hits, "fault_border");
  env.link_view = 0;
  report_stops("fault_border");
  finish("fault_border");
endtask

// After a fault: everything aborted, code latched, cleared by APB, a RUN passes
task automatic border_clear(string why, int unsigned next_mem, fault_e code);
  wait_all_idle(STOP_BOUND, why);
  env.drain(50_000, why);
  env.check_results();
  if (fault !== 1'b1 || fault_code !== code)
    tb_error($sformatf("%s: fault %b code %0d, expected code %0d", why, fault, fault_code, code));
  env.apb.expect_read(REG_FAULT, {24'd0, 4'(code), 3'd0, 1'b1}, 0, 32'hFF);
  env.apb.write_ok(REG_FAULT, 32'h1);
  wait_cycles(2);
  if (fault !== 1'b0) tb_error($sformatf("%s: fault still high after the clear", why));
  fault_allowed = 0;
  env.run_and_check(border_run(next_mem));
endtask

// A fault inside the quiet interval of an ABORT while a new RUN's job waits
// at the link: the job never runs, and the RUN completes as aborted
task automatic test_stop_quiet();
  int unsigned mem = 5;
  int unsigned next_mem = 14;
  longint unsigned delay;
  int unsigned points[$];
  env.collector_on = 1;
  env.sign_run(border_run(next_mem));
  env.link_view = 1;
  traffic(0);
  border_calibrate(LINK_QUIET, mem, next_mem, delay);
  for (int unsigned p = 2; p + 2 < delay; p += (delay - 4) / 5) points.push_back(p);
  points.push_back(delay - 2);

  foreach (points[i]) begin
    for (int second = 0; second < 2; second++) begin
      longint unsigned ref_edge;
      longint unsigned raised;
      longint unsigned watch_end;
      cmd_rec run_cmd;
      string why = $sformatf("stop_quiet: %s %0d cycles after the first ABORT",
                             second ? "second ABORT" : "fault", points[i]);
      border_start(LINK_QUIET, mem, ref_edge, run_cmd);
      if (second) begin
        abort_at_edge(ref_edge + points[i], raised);
        expect_stop(raised + 1, why);
      end else begin
        wait_edge(ref_edge + points[i] - 3);
        expect_fault_abort();
        upset_comparator();
        wait_fault(FAULT_LOCKSTEP_SCHD, FAULT_BOUND, why, raised);
        #0.1;
        raised = mon_fault_edge;
        env.abort_edge_seen(raised + 1);
        expect_stop(raised + 1, why);
      end
      env.collector_on = 1;
      if (mon_handed_edge[group_of(mem)] > ref_edge)
        tb_note($sformatf("%s: the link took the job at cycle %0d, before the abort cycle %0d", why,
                          mon_handed_edge[group_of(mem)], raised + 1));

      // No memory may enter test mode for the withdrawn job, also long after
      // the quiet interval of the second stop
      watch_end = cycle + 8 * nmb_link_pkg::QUIET + 2000;
      while (cycle < watch_end) begin
        @(posedge clk);
        if (func_busy != '0) begin
          tb_error($sformatf("%s: func_busy 0x%0h for a job withdrawn by the stop", why, func_busy));
          break;
        end
      end
      if (second) begin
        env.drain(50_000, why);
        env.check_results();
        env.run_and_check(border_run(next_mem));
      end else begin
        border_clear(why, next_mem, FAULT_LOCKSTEP_SCHD);
      end
    end
  end
  env.link_view = 0;
  report_stops("stop_quiet");
  finish("stop_quiet");
endtask

// A RUN pushed by APB or by JTAG in each cycle from 2 before to 3 after an
// ABORT. RUN0 keeps the engine busy, so a RUN pushed before the abort cycle
// is still queued and dropped, and one pushed in it or later runs.
localparam int PUSH_LO = -2;
localparam int PUSH_HI = 3;

typedef enum int {
  PUSH_RUN_JTAG,
  PUSH_RUN_APB
} push_mode_e;

// Edge at which a JTAG push entered the queue, from the first rise of the
// queue level after the given edge
function automatic longint unsigned level_push(longint unsigned after, int unsigned lag);
  foreach (mon_level_rises[i]) if (mon_level_rises[i] > after) return mon_level_rises[i] - lag;
  return 0;
endfunction

// Edge at which an ABORT was pushed, from the stop lines after the given edge
function automatic longint unsigned stop_push(longint unsigned after);
  foreach (mon_stop_edges[i]) if (mon_stop_edges[i] > after) return mon_stop_edges[i] - 2;
  return 0;
endfunction

// Push by JTAG, starting between edges after the given edge
task automatic jtag_push_at(longint unsigned start, word64_t word);
  logic [1:0] flags;
  wait_edge(start);
  env.jtag.push(word, flags, 0);
endtask

// APB push at a given edge with CMD_LO already zero, not yet registered
task automatic apb_push_at(longint unsigned mark, word64_t word, output longint unsigned pushed);
  wait_edge(mark - APB_LEAD);
  push_hi(word, pushed);
endtask

task automatic test_abort_push();
  int hits[push_mode_e][int];
  cmd_rec cmd;
  int unsigned lag = 0;
  longint unsigned latency = 0;
  run_args_t busy_run = run_groups(8'h02, 0, 0, 'b1);
  run_args_t late_run = run_mem(5, 0, 0, 'b1);
  env.collector_on = 1;
  env.link_view = 1;
  traffic(0);

  // Select the JTAG command register once, with a STATUS
  env.issue(op_word(OP_STATUS), cmd, 1);
  env.drain(20_000, "STATUS");

  for (int mode = PUSH_RUN_JTAG; mode <= PUSH_RUN_APB; mode++) begin
    int aims[$];
    if (latency == 0) aims.push_back(-20);
    for (int o = PUSH_LO - 1; o <= PUSH_HI + 1; o++) aims.push_back(o);
    foreach (aims[i]) begin
      cmd_rec          run0;
      cmd_rec          run2;
      cmd_rec          abort_cmd;
      longint unsigned start;
      longint unsigned abort_push;
      longint unsigned run_push;
      longint unsigned apb_edge;
      bit              dropped;
      bit              entered = 0;
      int              offset;
      string why = $sformatf("abort_push: RUN by %s, aim %0d", mode == PUSH_RUN_JTAG ? "JTAG" : "APB",
                             aims[i]);

      // RUN0 in test mode, record reader off the bus. The coming ABORT stops
      // RUN0 before the testbench can tell which push came first.
      env.issue_run(busy_run, run0);
      wait_busy(8);
      run0.run.aborted  = 1;
      run0.run.abort_at = cycle;
      env.abort_cycle   = cycle;
      env.collector_on = 0;
      wait_cycles(16);
      env.apb.write_ok(REG_CMD_LO, 32'd0);
      start = cycle + 4;

      if (mode == PUSH_RUN_JTAG) begin
        // ABORT by APB, aimed from the JTAG push's crossing time
        if (latency == 0) begin
          fork
            jtag_push_at(start, run_word(late_run));
          join
          wait_cycles(4);
          run_push = level_push(start, 1);
          latency = run_push - start;
          tb_note($sformatf("abort_push: a JTAG push enters the queue %0d cycles after the scan starts",
                            latency));
          apb_push_at(run_push + 20, op_word(OP_ABORT), abort_push);
        end else begin
          fork
            jtag_push_at(start, run_word(late_run));
            apb_push_at(longint'(start + latency) - aims[i], op_word(OP_ABORT), abort_push);
          join
          wait_cycles(4);
          run_push = level_push(start, 1);
        end
        if (run_push == abort_push)
          tb_error($sformatf("%s: the JTAG RUN entered the queue in the push cycle of the APB ABORT", why));
      end else begin
        // ABORT by JTAG, RUN by APB aimed from the ABORT's crossing time
        fork
          jtag_push_at(start, op_word(OP_ABORT));
          apb_push_at(longint'(start + latency) + aims[i], run_word(late_run), run_push);
        join
        wait_cycles(6);
        abort_push = stop_push(start);
        if (abort_push == 0) tb_error($sformatf("%s: no stop lines after the JTAG ABORT", why));
      end
      expect_stop(abort_push + 1, why);

      // The JTAG side crosses in a fixed time, and a JTAG push that meets an
      // APB push in its cycle is taken one cycle later
      begin
        longint unsigned jtag_aim = start + latency;
        longint unsigned jtag_seen = (mode == PUSH_RUN_JTAG) ? run_push : abort_push;
        longint unsigned apb_seen = (mode == PUSH_RUN_JTAG) ? abort_push : run_push;
        if (aims[i] != -20 && jtag_seen != jtag_aim && !(jtag_seen == jtag_aim + 1 && apb_seen == jtag_aim))
          tb_error($sformatf("%s: JTAG push entered at %0d, predicted %0d", why, jtag_seen, jtag_aim));
        if (jtag_seen == jtag_aim + 1 && apb_seen == jtag_aim)
          tb_note($sformatf("%s: the JTAG push met the APB push and was taken one cycle later", why));
        offset = (mode == PUSH_RUN_JTAG) ? int'(longint'(jtag_aim) - longint'(apb_seen)) :
            int'(longint'(apb_seen) - longint'(jtag_aim));
      end

      // Register both in the order in which the host took them
      dropped = (run_push <= abort_push);
      if (dropped) begin
        run2 = env.expect_command(run_word(late_run));
        abort_cmd = env.expect_command(op_word(OP_ABORT));
      end else begin
        abort_cmd = env.expect_command(op_word(OP_ABORT));
        run2 = env.expect_command(run_word(late_run));
      end
      run2.run.push_cycle = run_push;
      env.abort_edge_seen(abort_push + 1);
      if (offset >= PUSH_LO && offset <= PUSH_HI) hits[push_mode_e'(mode)][offset]++;
      tb_note($sformatf("%s: RUN taken at %0d, ABORT at %0d, pushed at offset %0d, the RUN must %s",
                        why, run_push, abort_push, offset, dropped ? "be dropped" : "run"));

      // Everything completes, and a dropped RUN never reaches its memory
      env.collector_on = 1;
      while (env.cmd_q.size() > 0) begin
        @(posedge clk);
        if (func_busy[5] === 1'b1) entered = 1;
        if (cycle - abort_push > 200_000) break;
      end
      env.drain(10_000, why);
      if (dropped && entered) tb_error($sformatf("%s: the dropped RUN entered test mode", why));
      if (!dropped && !entered) tb_error($sformatf("%s: the RUN that must run never tested", why));
      env.check_results();
      if (dropped) env.run_and_check(run_mem(14, 0, 0, 'b1));
    end
  end

  for (int mode = PUSH_RUN_JTAG; mode <= PUSH_RUN_APB; mode++) begin
    string text = "";
    for (int o = PUSH_LO; o <= PUSH_HI; o++) begin
      int count = hits[push_mode_e'(mode)].exists(o) ? hits[push_mode_e'(mode)][o] : 0;
      text = {text, $sformatf(" %0d:%0d", o, count)};
      if (count == 0)
        tb_error($sformatf("abort_push: RUN by %s never pushed at offset %0d", mode == PUSH_RUN_JTAG ?
                           "JTAG" : "APB", o));
    end
    tb_note($sformatf("abort_push: cases per offset with the RUN by %s:%s",
                      mode == PUSH_RUN_JTAG ? "JTAG" : "APB", text));
  end
  env.link_view = 0;
  report_stops("abort_push");
  finish("abort_push");
endtask

// The unreachable flag of group 0 rising in the cycle of a job hand-over to
// group 1. Every acknowledgement of group 0 is lost, so its command is sent
// nine times and the group turns unreachable a fixed time after the RUN
// starts. Group 1 tests memory 14 and then memory 9 under the 9N March, whose
// pause length moves the hand-over of memory 9 two cycles per step, and a
// functional request held one cycle longer at memory 14 moves it by one.
task automatic test_unreachable_dispatch();
  int unsigned lost = 0;
  int unsigned pause = 300;
  int unsigned hold = 0;
  longint unsigned busy_delay = 0;
  bit near_after = 0;
  bit near_before = 0;
  int hits[int];
  int unsigned eligible[$] = '{5, 14, 9};
  env.collector_on = 1;
  env.link_view = 1;
  traffic(0);
  for (int unsigned hop = 0; hop < LINK_HOPS; hop++) begin
    fork
      automatic int unsigned h = hop;
      link_injector(h);
    join_none
  end

  tb_note("unreachable_dispatch: budget 3, memories 5, 14 and 9 of weight 1, every other over budget");
  env.sign_run(run_groups(8'h03, 1, 0, 'b1));
  for (int unsigned m = 0; m < NUM_MEMS; m++) env.set_weight(m, 4);
  foreach (eligible[i]) env.set_weight(eligible[i], 1);

  for (int attempt = 0; attempt < 5 && !(near_after && near_before); attempt++) begin
    cmd_rec          cmd;
    run_rec          run;
    word64_t         rec;
    longint unsigned start;
    longint unsigned rose;
    longint unsigned handed;
    int              offset;
    int unsigned     tested = 0;
    int unsigned     tested_hi = 0;
    int unsigned     not_tested = 0;
    string why = $sformatf("unreachable_dispatch: pause %0d, hold %0d", pause, hold);

    // Lose every acknowledgement of group 0 from the start of the RUN
    tb_note(why);
    env.allow_unreachable = 1;
    env.abort_grace = 2_000_000;
    link_target = 0;
    link_fault = LINK_ACK_DROPS;
    env.collector_on = 0;
    env.issue_run(run_groups(8'h03, 1, 0, 'b1, 3, pause), cmd);
    run = cmd.run;
    run.aborted = 1;
    start = cmd.push_cycle;

    // Hold a functional request at memory 14 until one cycle after its
    // enter grant of the last attempt
    if (hold != 0) begin
      env.agents[14].set_mode(FM_HOLD);
      wait_edge(start + busy_delay - 2);
      env.agents[14].set_mode(FM_IDLE);
    end

    // Wait for the completion, then stop losing frames
    rec = '0;
    while (rec_kind(rec) != REC_COMPLETION) begin
      wait_cycles(50);
      env.fetch(rec);
      if (rec_kind(rec) != REC_EMPTY && rec_kind(rec) != REC_COMPLETION)
        tb_error($sformatf("%s: unexpected record %s", why, rec_text(rec)));
      if (cycle - start > 200_000) begin
        tb_error($sformatf("%s: the RUN never completed", why));
        break;
      end
    end
    link_fault = LINK_CLEAN;
    if (env.cmd_q.size() > 0 && env.cmd_q[0] == cmd) void'(env.cmd_q.pop_front());
    env.finish_run(run, 1);

    // Offset of the flag from the hand-over of memory 9
    rose = mon_unreachable_rise[0];
    handed = 0;
    foreach (env.handovers[9][i]) if (env.handovers[9][i] > start) handed = env.handovers[9][i];
    if (hold == 0) busy_delay = run.start_cycle[14] - start;
    if (rose <= start || handed == 0) begin
      tb_error($sformatf("%s: unreachable at %0d, memory 9 handed over at %0d", why, rose, handed));
      break;
    end
    offset = int'(longint'(rose) - longint'(handed));
    tb_note($sformatf("%s: group 0 unreachable at cycle %0d, job of mem 9 handed to group 1 at %0d, offset %0d (held at %0d, ready rose %0d, result of 14 at %0d)",
                      why, rose, handed, offset, mon_held_edge[1], mon_ready_rise[1], env.results[14][$]));
    hits[offset]++;

    // Expected results: group 1 passes, group 0 counts its job only if the
    // result reached the scheduler before the flag rose
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      env.result_known[m] = 1;
      env.result_full[m]  = 0;
      if (run.over[m]) begin
        not_tested++;
        env.result_outcome[m] = MO_OVER_BUDGET;
      end else if (group_of(m) == 1) begin
        tested++;
        tested_hi++;
        env.result_outcome[m] = MO_PASS;
        if (!run.complete[m]) tb_error($sformatf("%s: mem %0d of group 1 was not tested in full", why, m));
      end else begin
        longint unsigned reached = 0;
        foreach (env.results[m][i]) if (env.results[m][i] > start) reached = env.results[m][i];
        if (reached != 0 && reached < rose) begin
          tested++;
          tested_hi++;
          env.result_outcome[m] = MO_PASS;
        end else if (reached != 0 && reached == rose) begin
          tested_hi++;
          env.result_known[m] = 0;
        end else begin
          not_tested++;
          env.result_outcome[m] = MO_NOT_TESTED;
        end
      end
    end
    if (rec_opcode(rec) != OP_RUN || rec_code(rec) != RC_OVER_BUDGET || rec[43:36] != 0 ||
        rec[51:44] < tested || rec[51:44] > tested_hi || rec[51:44] + rec[35:28] != NUM_MEMS)
      tb_error($sformatf("%s: RUN completed as %s, expected OVER_BUDGET with %0d to %0d tested and the rest not tested",
                         why, rec_text(rec), tested, tested_hi));
    else tb_note($sformatf("%s: RUN completed as %s", why, rec_text(rec)));
    env.collector_on = 1;
    wait_all_idle(STOP_BOUND, why);
    env.check_results();
    if (env.drawn_peak > 3) tb_error($sformatf("%s: drawn power reached %0d of 3", why, env.drawn_peak));

    // The next RUN tries group 0 again and passes, with the key of the
    // signature written for the 9N March
    env.run_and_check(run_mem(5, 1, 0, 'b1, 0, 50));
    env.allow_unreachable = 0;
    env.abort_grace = 64;

    // Aim the next attempt. A pause step delays the hand-over by two cycles
    // and the held request by one, but the link takes a command only at one
    // beat of its slot, so the hand-over moves in whole slots.
    if (offset == 0 || offset == 1) near_after = 1;
    if (offset < 0 && offset >= -int'(nmb_link_pkg::SLOT_BEATS)) near_before = 1;
    begin
      int aim = !near_after ? 0 : offset - int'(nmb_link_pkg::SLOT_BEATS);
      int units = 2 * int'(pause) + int'(hold) + (offset - aim);
      pause = units / 2;
      hold  = units % 2;
    end
  end
  foreach (hits[k]) tb_note($sformatf("unreachable_dispatch: offset %0d reached %0d times", k, hits[k]));
  if (!near_after)
    tb_error("unreachable_dispatch: the flag never rose in the cycle of a hand-over or the cycle after");
  else if (!hits.exists(0))
    tb_note("unreachable_dispatch: the link's slot beats never let the flag rise in the cycle of a hand-over");
  if (!near_before)
    tb_error("unreachable_dispatch: no hand-over came in the slot after the flag rose");
  env.link_view = 0;
  report_stops("unreachable_dispatch");
  finish("unreachable_dispatch");
endtask
