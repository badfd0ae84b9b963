// Safety faults in mid-RUN

localparam int unsigned FAULT_BOUND = 16;
localparam int unsigned SMALL_WATCHDOG = 100;

// Values forced into one copy for one cycle
logic [5:0] forced_count;
logic [NUM_GROUPS-1:0] forced_lines;

// Forced off by a test: the comparator of a collar that must miss its check.
// The collar's own checker would flag the forced result, so its check
// assertion is off for that time.
bit check_off[NUM_MEMS];

initial foreach (check_off[m]) check_off[m] = 0;

for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_check_off
  for (genvar c = 0; c < COLLARS_PER_GROUP; c++) begin : g_collar
    always @(check_off[g*COLLARS_PER_GROUP+c]) begin
      if (check_off[g*COLLARS_PER_GROUP+c]) begin
        $assertoff(0, dut.g_group[g].g_collar[c].u_collar.u_collar_chk.a_check_all_ones);
        force dut.g_group[g].g_collar[c].u_collar.map_q = '0;
      end else begin
        release dut.g_group[g].g_collar[c].u_collar.map_q;
        $asserton(0, dut.g_group[g].g_collar[c].u_collar.u_collar_chk.a_check_all_ones);
      end
    end
  end
end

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

// Check the latched fault, clear it, and run normally again
task automatic fault_aftermath(fault_e code, bit clear_by_config, string why);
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
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b1));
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
  @(negedge clk);
  forced_count = dut.g_group[0].u_group.u_march_shadow.inflight ^ 6'd1;
  force dut.g_group[0].u_group.u_march_shadow.inflight = forced_count;
  @(negedge clk);
  release dut.g_group[0].u_group.u_march_shadow.inflight;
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
  @(negedge clk);
  forced_lines = dut.u_sched_shadow.u_ring.stop ^ NUM_GROUPS'(1);
  force dut.u_sched_shadow.u_ring.stop = forced_lines;
  @(negedge clk);
  release dut.u_sched_shadow.u_ring.stop;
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
// fires. The engine checkers would flag the stall itself, so their
// one-operation-per-cycle assertion is off for that time.
task automatic test_safety_watchdog();
  cmd_rec cmd;
  longint unsigned seen;
  longint unsigned last_progress;
  env.collector_on = 1;
  traffic(15);

  tb_note($sformatf("safety_watchdog: WATCHDOG %0d, RUN on every group", SMALL_WATCHDOG));
  env.apb.write_ok(REG_WATCHDOG, SMALL_WATCHDOG);
  env.issue_run(run_groups(8'hFF, 0, 0, 'b1), cmd);
  wait_busy(0);
  wait_cycles(300);

  tb_note("safety_watchdog: stall both engines of group 0");
  expect_fault_abort();
  $assertoff(0, dut.g_group[0].u_group.u_march.u_march_chk.a_op_each_cycle);
  $assertoff(0, dut.g_group[0].u_group.u_march_shadow.u_march_chk.a_op_each_cycle);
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
  $asserton(0, dut.g_group[0].u_group.u_march.u_march_chk.a_op_each_cycle);
  $asserton(0, dut.g_group[0].u_group.u_march_shadow.u_march_chk.a_op_each_cycle);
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
  @(negedge clk);
  forced_count = dut.g_group[1].u_group.u_march_shadow.inflight ^ 6'd1;
  force dut.g_group[1].u_group.u_march_shadow.inflight = forced_count;
  @(negedge clk);
  release dut.g_group[1].u_group.u_march_shadow.inflight;
  wait_fault(FAULT_LOCKSTEP_ENG, FAULT_BOUND, "safety_second_fault", seen);
  wait_all_idle(STOP_BOUND, "safety_second_fault");
  env.drain(200_000, "safety_second_fault");

  tb_note("safety_second_fault: a RUN pushed while the fault is latched runs");
  env.issue_run(run_groups(8'hFF, 0, 0, 'b1), cmd);
  wait_any_busy();
  wait_cycles(500);

  tb_note("safety_second_fault: scheduler upset aborts it, the first code stays");
  expect_fault_abort();
  @(negedge clk);
  forced_lines = dut.u_sched_shadow.u_ring.stop ^ NUM_GROUPS'(1);
  force dut.u_sched_shadow.u_ring.stop = forced_lines;
  @(negedge clk);
  release dut.u_sched_shadow.u_ring.stop;
  wait_cycles(FAULT_BOUND);
  if (dut.u_safe.fault_abort !== 1'b0 || fault_code !== 4'(FAULT_LOCKSTEP_ENG))
    tb_error($sformatf("safety_second_fault: code %0d after the second fault", fault_code));

  fault_aftermath(FAULT_LOCKSTEP_ENG, 0, "safety_second_fault");
  env.forget_all();
  traffic(0);
  finish("safety_second_fault");
endtask
