// Safety faults in mid-RUN

localparam int unsigned FAULT_BOUND = 16;
localparam int unsigned SMALL_WATCHDOG = 100;

// Values forced into one copy for one cycle
logic [5:0] forced_count;
logic [NUM_GROUPS-1:0] forced_lines;

// Forced off by a test: the comparator of a collar that must miss its check.
// The collar's own checker would flag the forced result, so that collar
// excuses its check assertion for that time.
bit check_off[NUM_MEMS];

initial foreach (check_off[m]) check_off[m] = 0;

for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_check_off
  for (genvar c = 0; c < COLLARS_PER_GROUP; c++) begin : g_collar
    always @(check_off[g*COLLARS_PER_GROUP+c]) begin
      if (check_off[g*COLLARS_PER_GROUP+c]) begin
        dut.g_group[g].g_collar[c].u_collar.u_collar_chk.excuse_check_all_ones = 1'b1;
        force dut.g_group[g].g_collar[c].u_collar.map_q = '0;
      end else begin
        release dut.g_group[g].g_collar[c].u_collar.map_q;
        dut.g_group[g].g_collar[c].u_collar.u_collar_chk.excuse_check_all_ones = 1'b0;
      end
    end
  end
end

// Excuses set in the bound checkers
logic [NUM_MEMS-1:0] check_excused;
logic [NUM_GROUPS-1:0] engine_excused;

for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_excused
  assign engine_excused[g] = dut.g_group[g].u_group.u_march.u_march_chk.excuse_op_each_cycle ||
      dut.g_group[g].u_group.u_march.u_march_chk.excuse_inflight ||
      dut.g_group[g].u_group.u_march_shadow.u_march_chk.excuse_op_each_cycle ||
      dut.g_group[g].u_group.u_march_shadow.u_march_chk.excuse_inflight;
  for (genvar c = 0; c < COLLARS_PER_GROUP; c++) begin : g_collar
    assign check_excused[g*COLLARS_PER_GROUP+c] =
        dut.g_group[g].g_collar[c].u_collar.u_collar_chk.excuse_check_all_ones;
  end
end

// Flag an excuse that a test left set at its end
function automatic void check_excuses_cleared();
  if (check_excused != '0 || engine_excused != '0)
    tb_error($sformatf("checker excuses left set: collars 0x%0h, engines of groups 0x%0h",
                       check_excused, engine_excused));
endfunction

// Every open command and RUN must end as aborted by the coming fault
function automatic void expect_fault_abort();
  env.abort_cycle = cycle;
  foreach (env.runs[i]) if (!env.runs[i].done) env.runs[i].aborted = 1;
  foreach (env.cmd_q[i]) env.cmd_q[i].must_abort = 1;
  fault_allowed = 1;
endfunction

// Wait for the fault output and check its code
task automatic wait_fault(fault_e code, longint unsigned limit, string why,
                          output longint unsigned seen);
  longint unsigned start = cycle;
  seen = 0;
  while (fault !== 1'b1) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      tb_error($sformatf("%s: no fault within %0d cycles", why, limit));
      return;
    end
  end
  seen = cycle;
  tb_note($sformatf("%s: fault with code %0d, %0d cycles after the error", why, fault_code,
                    cycle - start));
  if (fault_code !== code)
    tb_error($sformatf("%s: fault code %0d, expected %0d (%s)", why, fault_code, code, code.name()));
endtask

// Flip the reads in flight of the second engine of a group for one cycle
task automatic upset_engine(int unsigned group);
  @(negedge clk);
  if (group == 0) begin
    forced_count = dut.g_group[0].u_group.u_march_shadow.inflight ^ 6'd1;
    force dut.g_group[0].u_group.u_march_shadow.inflight = forced_count;
    @(negedge clk);
    release dut.g_group[0].u_group.u_march_shadow.inflight;
  end else begin
    forced_count = dut.g_group[1].u_group.u_march_shadow.inflight ^ 6'd1;
    force dut.g_group[1].u_group.u_march_shadow.inflight = forced_count;
    @(negedge clk);
    release dut.g_group[1].u_group.u_march_shadow.inflight;
  end
endtask

// Flip stop line 0 of the second scheduler for one cycle
task automatic upset_scheduler();
  @(negedge clk);
  forced_lines = dut.u_sched_shadow.u_ring.stop ^ NUM_GROUPS'(1);
  force dut.u_sched_shadow.u_ring.stop = forced_lines;
  @(negedge clk);
  release dut.u_sched_shadow.u_ring.stop;
endtask

// Check the latched fault, clear it, and run normally again
task automatic fault_aftermath(fault_e code, bit clear_by_config, string why, input int mem = -1);
  logic [31:0] bits;
  cmd_rec cmd;

  tb_note($sformatf("%s: every collar functional, every command aborted", why));
  wait_all_idle(STOP_BOUND, why);
  env.drain(200_000, why);
  wait_cycles(200);

  tb_note($sformatf("%s: fault still latched in the ports and registers", why));
  if (fault !== 1'b1 || fault_code !== code)
    tb_error($sformatf("%s: fault %b code %0d after the abort, expected code %0d", why, fault,
                       fault_code, code));
  env.apb.expect_read(REG_FAULT, {24'd0, 4'(code), 3'd0, 1'b1}, 0, 32'hFF);
  env.apb.read_ok(REG_IRQ_STATUS, bits);
  if (bits[2] !== 1'b1) tb_error($sformatf("%s: IRQ_STATUS 0x%08h without the fault bit", why, bits));

  tb_note($sformatf("%s: clear the fault by %s", why, clear_by_config ? "CONFIG" : "APB"));
  if (clear_by_config) command_expect(config_word(REG_FAULT, 32'h1));
  else env.apb.write_ok(REG_FAULT, 32'h1);
  wait_cycles(2);
  if (fault !== 1'b0 || fault_code !== 4'(FAULT_NONE))
    tb_error($sformatf("%s: fault %b code %0d after the clear", why, fault, fault_code));
  fault_allowed = 0;
  env.apb.expect_read(REG_FAULT, 32'd0, 0, 32'hFF);
  env.apb.read_ok(REG_IRQ_STATUS, bits);
  if (bits[2] !== 1'b0) tb_error($sformatf("%s: IRQ_STATUS 0x%08h keeps the fault bit", why, bits));

  tb_note($sformatf("%s: a RUN after the clear passes", why));
  if (mem < 0) env.signed_run_and_check(run_groups(8'hFF, 0, 0, 'b1));
  else env.signed_run_and_check(run_mem(mem, 0, 0, 'b1));
  expect_idle_status(why);
endtask

// A state bit of the second engine of group 0 flipped for one cycle
task automatic test_safety_lockstep_engine();
  cmd_rec cmd;
  longint unsigned seen;
  env.collector_on = 1;
  traffic(15);

  tb_note("safety_lockstep_engine: RUN on every group, a DIAG and a CONFIG queued behind it");
  env.issue_run(run_groups(8'hFF, 0, 0, 'b1), cmd);
  wait_busy(0);
  wait_cycles(300);
  env.issue(diag_word(3), cmd);
  env.issue(config_word(REG_PAUSE, 32'd99), cmd);

  tb_note("safety_lockstep_engine: flip the reads in flight of the second engine of group 0");
  expect_fault_abort();
  upset_engine(0);
  wait_fault(FAULT_LOCKSTEP_ENG, FAULT_BOUND, "safety_lockstep_engine", seen);

  fault_aftermath(FAULT_LOCKSTEP_ENG, 0, "safety_lockstep_engine");
  env.forget_all();
  traffic(0);
  finish("safety_lockstep_engine");
endtask

// A stop line bit of the second scheduler flipped for one cycle
task automatic test_safety_lockstep_sched();
  cmd_rec cmd;
  longint unsigned seen;
  env.collector_on = 1;
  traffic(15);

  tb_note("safety_lockstep_sched: RUN on every group");
  env.issue_run(run_groups(8'hFF, 0, 0, 'b1), cmd);
  wait_any_busy();
  wait_cycles(500);

  tb_note("safety_lockstep_sched: flip a stop line of the second scheduler");
  expect_fault_abort();
  upset_scheduler();
  wait_fault(FAULT_LOCKSTEP_SCHD, FAULT_BOUND, "safety_lockstep_sched", seen);

  fault_aftermath(FAULT_LOCKSTEP_SCHD, 1, "safety_lockstep_sched");
  env.forget_all();
  traffic(0);
  finish("safety_lockstep_sched");
endtask

// The collar of a memory tested late in the RUN does not flag the check
task automatic test_safety_check_missed();
  cmd_rec cmd;
  longint unsigned seen;
  int unsigned victim = 0;
  env.collector_on = 1;
  traffic(15);

  // Take the smallest memory of group 0, which its group tests last
  for (int unsigned c = 1; c < COLLARS_PER_GROUP; c++)
    if (mem_words(c) < mem_words(victim)) victim = c;
  tb_note($sformatf("safety_check_missed: mem %0d will not flag its comparator check", victim));
  check_off[victim] = 1;

  env.issue_run(run_groups(8'hFF, 0, 0, 'b1), cmd);
  wait_busy(victim, 2_000_000);
  expect_fault_abort();
  wait_fault(FAULT_CHECK_MISSED, 64, "safety_check_missed", seen);
  check_off[victim] = 0;

  fault_aftermath(FAULT_CHECK_MISSED, 0, "safety_check_missed");
  env.forget_all();
  traffic(0);
  finish("safety_check_missed");
endtask

// The element sequencer of both engines of group 0 stalls, so the watchdog
// fires. The engine checkers would flag the stall itself, so both excuse
// their one-operation-per-cycle assertion for that time. Their other
// assertions must pass in every cycle meanwhile.
task automatic test_safety_watchdog();
  cmd_rec cmd;
  longint unsigned seen;
  longint unsigned last_progress;
  longint unsigned excused_at;
  int unsigned checks_before[2];
  int unsigned checks_seen[2];
  env.collector_on = 1;
  traffic(15);

  tb_note($sformatf("safety_watchdog: WATCHDOG %0d, RUN on every group", SMALL_WATCHDOG));
  env.apb.write_ok(REG_WATCHDOG, SMALL_WATCHDOG);
  env.issue_run(run_groups(8'hFF, 0, 0, 'b1), cmd);
  wait_busy(0);
  wait_cycles(300);

  tb_note("safety_watchdog: stall both engines of group 0");
  expect_fault_abort();
  dut.g_group[0].u_group.u_march.u_march_chk.excuse_op_each_cycle = 1'b1;
  dut.g_group[0].u_group.u_march_shadow.u_march_chk.excuse_op_each_cycle = 1'b1;
  checks_before[0] = dut.g_group[0].u_group.u_march.u_march_chk.plan_checks;
  checks_before[1] = dut.g_group[0].u_group.u_march_shadow.u_march_chk.plan_checks;
  excused_at = cycle;
  force dut.g_group[0].u_group.u_march.run = 1'b0;
  force dut.g_group[0].u_group.u_march_shadow.run = 1'b0;
  last_progress = cycle;
  while (cycle - last_progress < SMALL_WATCHDOG) begin
    @(posedge clk);
    if (dut.g_group[0].u_group.engine_progress === 1'b1) last_progress = cycle;
    if (fault === 1'b1) begin
      tb_error($sformatf("safety_watchdog: fault %0d cycles after the last progress, limit %0d",
                         cycle - last_progress, SMALL_WATCHDOG));
      break;
    end
  end
  wait_fault(FAULT_WATCHDOG, FAULT_BOUND, "safety_watchdog", seen);
  release dut.g_group[0].u_group.u_march.run;
  release dut.g_group[0].u_group.u_march_shadow.run;
  dut.g_group[0].u_group.u_march.u_march_chk.excuse_op_each_cycle = 1'b0;
  dut.g_group[0].u_group.u_march_shadow.u_march_chk.excuse_op_each_cycle = 1'b0;

  // Count the passes of the plan check of both engines over the excuse. The
  // pass of the last edge may come after this read, so one may be missing.
  checks_seen[0] = dut.g_group[0].u_group.u_march.u_march_chk.plan_checks - checks_before[0];
  checks_seen[1] = dut.g_group[0].u_group.u_march_shadow.u_march_chk.plan_checks - checks_before[1];
  foreach (checks_seen[i]) begin
    string line;
    line = $sformatf("safety_watchdog: engine %0d checker passed %0d plan checks in %0d cycles",
                     i, checks_seen[i], cycle - excused_at);
    if (checks_seen[i] + 1 < cycle - excused_at) tb_error(line);
    else tb_note(line);
  end
  if (seen != 0 && (seen - last_progress < SMALL_WATCHDOG ||
                    seen - last_progress > SMALL_WATCHDOG + FAULT_BOUND))
    tb_error($sformatf("safety_watchdog: fault %0d cycles after the last progress, limit %0d",
                       seen - last_progress, SMALL_WATCHDOG));
  else
    tb_note($sformatf("safety_watchdog: fault %0d cycles after the last progress",
                      seen - last_progress));

  env.apb.write_ok(REG_WATCHDOG, 32'd65535);
  fault_aftermath(FAULT_WATCHDOG, 0, "safety_watchdog");
  env.forget_all();
  traffic(0);
  finish("safety_watchdog");
endtask

// A second fault while the first is latched aborts again and keeps the first code
task automatic test_safety_second_fault();
  cmd_rec cmd;
  longint unsigned seen;
  env.collector_on = 1;
  traffic(15);

  tb_note("safety_second_fault: engine upset in group 1 in mid-RUN");
  env.issue_run(run_groups(8'hFF, 0, 0, 'b1), cmd);
  wait_busy(COLLARS_PER_GROUP);
  wait_cycles(300);
  expect_fault_abort();
  upset_engine(1);
  wait_fault(FAULT_LOCKSTEP_ENG, FAULT_BOUND, "safety_second_fault", seen);
  wait_all_idle(STOP_BOUND, "safety_second_fault");
  env.drain(200_000, "safety_second_fault");

  tb_note("safety_second_fault: a RUN pushed while the fault is latched runs");
  env.issue_run(run_groups(8'hFF, 0, 0, 'b1), cmd);
  wait_any_busy();
  wait_cycles(500);

  tb_note("safety_second_fault: scheduler upset aborts it, the first code stays");
  expect_fault_abort();
  upset_scheduler();
  wait_cycles(FAULT_BOUND);
  if (dut.u_safe.fault_abort !== 1'b0 || fault_code !== 4'(FAULT_LOCKSTEP_ENG))
    tb_error($sformatf("safety_second_fault: code %0d after the second fault", fault_code));

  fault_aftermath(FAULT_LOCKSTEP_ENG, 0, "safety_second_fault");
  env.forget_all();
  traffic(0);
  finish("safety_second_fault");
endtask

// Faults in mid-FUSE PROGRAM

typedef enum int {
  FUSE_AT_HEADER,
  FUSE_AT_RECORDS,
  FUSE_AT_CRC,
  FUSE_AT_READBACK
} fuse_point_e;

// Sense time long enough that a fault raised early in the read-back of the
// segment lands well before the first commit pulse
localparam int unsigned SAFETY_FUSE_SENSE = 30;

function automatic int unsigned pulses_on_word(int unsigned address, int unsigned mark);
  int unsigned count = 0;
  for (int i = mark; i < efuse_registry.pulse_address.size(); i++)
    if (efuse_registry.pulse_address[i] == address) count++;
  return count;
endfunction

// Wait until the FUSE PROGRAM in flight reaches a step of its segment. The
// read-back is taken at the second sense after the last CRC pulse, because
// the first one verifies that pulse.
task automatic wait_fuse_point(cmd_rec cmd, fuse_point_e point, string why);
  int unsigned first = cmd.fuse_first;
  int unsigned crc_word = first + cmd.fuse_words.size() - 2;
  int unsigned ones = 0;
  int unsigned senses = 0;
  logic sense_before = 1'b0;
  bit reached = 0;
  longint unsigned start = cycle;

  for (int i = 0; i < cmd.fuse_words.size() - 1; i++) ones += $countones(cmd.fuse_words[i]);
  while (!reached && cycle - start < 400_000) begin
    @(posedge clk);
    case (point)
      FUSE_AT_HEADER:  reached = pulses_on_word(first, cmd.fuse_pulse_mark) >= 1;
      FUSE_AT_RECORDS: reached = pulses_on_word(first + 1, cmd.fuse_pulse_mark) >= 1;
      FUSE_AT_CRC:     reached = pulses_on_word(crc_word, cmd.fuse_pulse_mark) >= 1;
      default: begin
        if (efuse_registry.pulse_address.size() - cmd.fuse_pulse_mark >= ones &&
            fuse_sense === 1'b1 && sense_before !== 1'b1)
          senses++;
        reached = senses >= 2;
      end
    endcase
    sense_before = fuse_sense;
  end
  if (!reached) tb_error($sformatf("%s: FUSE PROGRAM never reached %s", why, point.name()));
  else tb_note($sformatf("%s: FUSE PROGRAM at %s, %0d pulses so far", why, point.name(),
                         efuse_registry.pulse_address.size() - cmd.fuse_pulse_mark));
endtask

// A lockstep fault at each step of a FUSE PROGRAM: the command ends aborted,
// the segment stays uncommitted and FUSE LOAD skips it, and a later program
// appends after the cut segments and commits (DR-7)
task automatic safety_fuse_program(bit scheduler, string name);
  cmd_rec cmd;
  cmd_rec queued;
  longint unsigned seen;
  fault_e code = scheduler ? FAULT_LOCKSTEP_SCHD : FAULT_LOCKSTEP_ENG;
  int unsigned skipped = 0;
  int unsigned late_mark;
  repair_setup(20, SAFETY_FUSE_SENSE, 32'h33);
  traffic(10);
  fail_row(3, 0, 3, 2, 5);

  for (int p = FUSE_AT_HEADER; p <= FUSE_AT_READBACK; p++) begin
    fuse_point_e point = fuse_point_e'(p);

    tb_note($sformatf("%s: repair row 3 of mem 3 in soft form", name));
    repair_cycle(run_mem(3, 0, 0, 'b1));

    tb_note($sformatf("%s: FUSE PROGRAM with a CONFIG queued, fault at %s", name, point.name()));
    env.issue(op_word(OP_FUSE_PROGRAM), cmd);
    env.issue(config_word(REG_PAUSE, 32'd77), queued);
    wait_fuse_point(cmd, point, name);
    expect_fault_abort();
    if (scheduler) upset_scheduler();
    else upset_engine(p % NUM_GROUPS);
    wait_fault(code, FAULT_BOUND, name, seen);

    // Give the abort time to reach the repair unit and the pulse under way
    // time to end. Past that only the header word may still take pulses.
    wait_cycles(64 + 20 + SAFETY_FUSE_SENSE);
    late_mark = efuse_registry.pulse_address.size();

    tb_note($sformatf("%s: FUSE PROGRAM aborted, its segment left uncommitted", name));
    wait_all_idle(STOP_BOUND, name);
    env.drain(100_000, name);
    efuse_registry.allowed = 0;
    env.check_uncommitted(cmd, $sformatf("%s at %s", name, point.name()));
    for (int i = late_mark; i < efuse_registry.pulse_address.size(); i++)
      if (efuse_registry.pulse_address[i] != cmd.fuse_first)
        tb_error($sformatf("%s: word %0d bit %0d pulsed after the fault", name,
                           efuse_registry.pulse_address[i], efuse_registry.pulse_bit[i]));
    env.apb.expect_read(REG_PAUSE, env.pause_reg, 0, 32'hFF_FFFF);
    fault_aftermath(code, p % 2, name, 3);

    tb_note($sformatf("%s: FUSE LOAD skips every cut segment", name));
    fuse_load();
    skipped++;
    expect_load(0, skipped, 1);
    expect_port(3, 0, 0, 0, 0);
  end

  tb_note($sformatf("%s: repair again, program after the cut segments and load", name));
  repair_cycle(run_mem(3, 0, 0, 'b1));
  fuse_program();
  fuse_load();
  expect_load(1, skipped, 1);
  expect_port(3, 1, line_of(0, 3), 0, 0);
  env.run_and_check(run_mem(3, 0, 0, 'b1));
  expect_verdict(3, VD_CLEAN);
  traffic(0);
  finish(name);
endtask

task automatic test_safety_fuse_engine();
  safety_fuse_program(0, "safety_fuse_engine");
endtask

task automatic test_safety_fuse_sched();
  safety_fuse_program(1, "safety_fuse_sched");
endtask

// A held scheduler difference

localparam int unsigned HOLD_CYCLES = 5000;

// Push a command that the fault still being detected must end as aborted
task automatic issue_doomed(word64_t word);
  cmd_rec cmd;
  env.issue(word, cmd);
  expect_fault_abort();
endtask

// Wait for the completion of one command, leaving the others outstanding
task automatic wait_completed(cmd_rec cmd, longint unsigned limit, string what);
  longint unsigned start = cycle;
  bit outstanding = 1;
  while (outstanding) begin
    @(posedge clk);
    outstanding = 0;
    foreach (env.cmd_q[i]) if (env.cmd_q[i] == cmd) outstanding = 1;
    if (outstanding && cycle - start > limit) begin
      tb_error($sformatf("%s not complete after %0d cycles", what, limit));
      return;
    end
  end
  tb_note($sformatf("%s complete after %0d cycles", what, cycle - start));
endtask

// A difference between two copies held for HOLD_CYCLES with commands queued,
// then released: stop line 0 of the second scheduler inverted, or the reads
// in flight of the second engine of group 0 held at 1 while the first engine
// is idle. The queued commands may only end as aborted, and they do not have
// to end before the release.
task automatic safety_hold(bit scheduler, string name);
  fault_e code = scheduler ? FAULT_LOCKSTEP_SCHD : FAULT_LOCKSTEP_ENG;
  cmd_rec cmd;
  cmd_rec run_cmd;
  longint unsigned seen;
  longint unsigned start;
  logic [31:0] bits;
  bit holding;
  env.collector_on = 1;
  traffic(15);

  tb_note($sformatf("%s: RUN on every group, a DIAG and a CONFIG queued behind it", name));
  env.issue_run(run_groups(8'hFF, 0, 0, 'b1), run_cmd);
  wait_any_busy();
  wait_cycles(500);
  env.issue(diag_word(3), cmd);
  env.issue(config_word(REG_PAUSE, 32'd99), cmd);

  tb_note($sformatf("%s: hold a state bit of the second copy", name));
  expect_fault_abort();
  @(negedge clk);
  if (scheduler) begin
    forced_lines = dut.u_sched_shadow.u_ring.stop ^ NUM_GROUPS'(1);
    force dut.u_sched_shadow.u_ring.stop = forced_lines;
  end else begin
    force dut.g_group[0].u_group.u_march_shadow.inflight = 6'd1;
  end
  start = cycle;
  wait_fault(code, FAULT_BOUND, name, seen);
  env.status_fault      = 1;
  env.status_fault_code = 4'(code);
  wait_all_idle(STOP_BOUND, name);
  wait_completed(run_cmd, 20_000, "running RUN");

  // Watch that no job starts while the copies differ
  holding = 1;
  fork
    begin
      while (holding) begin
        @(posedge clk);
        if (holding && func_busy != '0) begin
          tb_error($sformatf("%s: func_busy 0x%0h while the copies differ", name,
                             func_busy));
          break;
        end
      end
    end
  join_none

  tb_note($sformatf("%s: push a RUN, a DIAG and a CONFIG meanwhile", name));
  issue_doomed(run_word(run_mem(2, 0, 0, 'b1)));
  issue_doomed(diag_word(3));
  issue_doomed(config_word(REG_PAUSE, 32'd55));
  wait_cycles(500);
  env.apb.expect_read(REG_PAUSE, env.pause_reg, 0, 32'hFF_FFFF);

  tb_note($sformatf("%s: STATUS completes and shows the fault", name));
  env.issue(op_word(OP_STATUS), cmd);
  start_status_wait: begin
    longint unsigned asked = cycle;
    while (env.status_pending != 0 && cycle - asked < 20_000) @(posedge clk);
    if (env.status_pending != 0) tb_error($sformatf("%s: STATUS not complete", name));
  end

  tb_note($sformatf("%s: ABORT completes behind a queued RUN and DIAG", name));
  issue_doomed(run_word(run_groups(8'hFF, 0, 0, 'b1)));
  issue_doomed(diag_word(9));
  env.issue(op_word(OP_ABORT), cmd);
  wait_completed(cmd, 20_000, "ABORT");

  tb_note($sformatf("%s: FAULT reads the code, and a clear is followed by the same fault", name));
  env.apb.expect_read(REG_FAULT, {24'd0, 4'(code), 3'd0, 1'b1}, 0, 32'hFF);
  env.apb.write_ok(REG_FAULT, 32'h1);
  @(posedge clk);
  wait_fault(code, FAULT_BOUND, name, seen);
  env.apb.read_ok(REG_IRQ_STATUS, bits);
  if (bits[2] !== 1'b1) tb_error($sformatf("%s: IRQ_STATUS 0x%08h without the fault bit", name, bits));

  wait_cycles(HOLD_CYCLES > cycle - start ? HOLD_CYCLES - (cycle - start) : 0);
  tb_note($sformatf("%s: release after %0d cycles, %0d commands outstanding", name,
                    cycle - start, env.cmd_q.size()));
  if (scheduler) release dut.u_sched_shadow.u_ring.stop;
  else release dut.g_group[0].u_group.u_march_shadow.inflight;
  holding = 0;

  tb_note($sformatf("%s: the queued commands end aborted and the queue moves", name));
  env.drain(20_000, "commands queued while the copies differ");
  wait_cycles(4 * FAULT_BOUND);
  if (fault !== 1'b1 || fault_code !== 4'(code))
    tb_error($sformatf("%s: fault %b code %0d after the release", name, fault, fault_code));
  env.issue(config_word(REG_PAUSE, 32'd99), cmd);
  env.issue_run(run_mem(3, 0, 0, 'b1), cmd);
  env.issue(diag_word(3), cmd);
  env.issue(op_word(OP_STATUS), cmd);
  env.drain(400_000, "commands pushed after the release");
  env.check_results();
  env.apb.expect_read(REG_PAUSE, 32'd99, 0, 32'hFF_FFFF);

  env.status_fault = 0;
  fault_aftermath(code, 0, name);
  env.forget_all();
  traffic(0);
  finish(name);
endtask

task automatic test_safety_sched_hold();
  safety_hold(1, "safety_sched_hold");
endtask

task automatic test_safety_engine_hold();
  safety_hold(0, "safety_engine_hold");
endtask
