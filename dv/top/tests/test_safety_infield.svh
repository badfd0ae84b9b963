// Safety faults in mid-INFIELD

typedef enum int {
  INFIELD_UPSET_ENGINE,
  INFIELD_UPSET_SCHEDULER,
  INFIELD_CHECK_MISSED,
  INFIELD_WATCHDOG
} infield_upset_e;

localparam int unsigned SAFETY_INFIELD_WINDOW = 64;
localparam int unsigned SAFETY_INFIELD_PERIOD = 1000;

// Wait until a window has run for a few cycles and return its memory
task automatic wait_mid_window(output int unsigned mem, input longint unsigned limit = 200_000);
  longint unsigned start = cycle;
  mem = 0;
  while (func_busy == '0) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      tb_error($sformatf("no in-field window opened within %0d cycles", limit));
      return;
    end
  end
  for (int unsigned m = 0; m < NUM_MEMS; m++) if (func_busy[m] === 1'b1) mem = m;
  wait_cycles(12 + $urandom_range(20));
endtask

// Expect a safety fault of the given code that ends the mode
function automatic void expect_infield_fault(fault_e code);
  env.status_fault      = 1;
  env.status_fault_code = 4'(code);
  expect_fault_abort();
endfunction

// The mode has ended: every collar functional with its functional contents,
// the infield status bit low and the fault latched
task automatic infield_fault_end(fault_e code, string why);
  status_word_t status;
  wait_all_idle(STOP_BOUND, why);
  infield_check_contents($sformatf("%s, after the fault", why));
  wait_cycles(300);
  read_status(status);
  if (status.infield !== 1'b0 || status.fault !== 1'b1 || status.fault_code !== 4'(code))
    tb_error($sformatf("%s: status 0x%08h after the fault, expected infield clear and fault code %0d",
                       why, status, code));
  if (fault !== 1'b1 || fault_code !== 4'(code))
    tb_error($sformatf("%s: fault %b code %0d, expected code %0d", why, fault, fault_code, code));
  env.drain(40_000, why);
endtask

// Clear the fault and check that a transparent RUN of a memory passes
task automatic infield_fault_clear(string why, int unsigned mem);
  env.apb.write_ok(REG_FAULT, 32'h1);
  wait_cycles(2);
  if (fault !== 1'b0 || fault_code !== 4'(FAULT_NONE))
    tb_error($sformatf("%s: fault %b code %0d after the clear", why, fault, fault_code));
  fault_allowed    = 0;
  env.status_fault = 0;
  env.infield.fault_cleared();

  tb_note($sformatf("%s: a transparent RUN of mem %0d passes", why, mem));
  env.run_and_check(run_mem(mem, 2, 1, 0));
  expect_idle_status(why);
endtask

// Stall or release the element sequencers of both engines of a group. The
// engine checkers' one-operation-per-cycle assertion stays on, because it
// leaves out the transparent elements of a window.
task automatic stall_engines(int unsigned group, bit stall);
  if (group == 0) begin
    if (stall) begin
      force dut.g_group[0].u_group.u_march.run = 1'b0;
      force dut.g_group[0].u_group.u_march_shadow.run = 1'b0;
    end else begin
      release dut.g_group[0].u_group.u_march.run;
      release dut.g_group[0].u_group.u_march_shadow.run;
    end
  end else begin
    if (stall) begin
      force dut.g_group[1].u_group.u_march.run = 1'b0;
      force dut.g_group[1].u_group.u_march_shadow.run = 1'b0;
    end else begin
      release dut.g_group[1].u_group.u_march.run;
      release dut.g_group[1].u_group.u_march_shadow.run;
    end
  end
endtask

// Excuse the reads-in-flight checks of the second engine of a group, or end
// the excuse. The flipped count of that copy trips them, and the copy drives
// nothing.
task automatic excuse_shadow_inflight(int unsigned group, bit excused);
  if (group == 0) dut.g_group[0].u_group.u_march_shadow.u_march_chk.excuse_inflight = excused;
  else dut.g_group[1].u_group.u_march_shadow.u_march_chk.excuse_inflight = excused;
endtask

// One fault in mid-window on every group's mode
task automatic safety_infield(infield_upset_e upset, string name);
  int unsigned mem;
  int unsigned victim = 3;
  longint unsigned seen;
  fault_e code;
  case (upset)
    INFIELD_UPSET_ENGINE:    code = FAULT_LOCKSTEP_ENG;
    INFIELD_UPSET_SCHEDULER: code = FAULT_LOCKSTEP_SCHD;
    INFIELD_CHECK_MISSED:    code = FAULT_CHECK_MISSED;
    default:                 code = FAULT_WATCHDOG;
  endcase
  infield_setup();
  traffic(10);

  if (upset == INFIELD_WATCHDOG) begin
    tb_note($sformatf("%s: WATCHDOG %0d", name, SMALL_WATCHDOG));
    env.apb.write_ok(REG_WATCHDOG, SMALL_WATCHDOG);
  end
  if (upset == INFIELD_CHECK_MISSED) begin
    tb_note($sformatf("%s: mem %0d will not flag its comparator check", name, victim));
    expect_infield_fault(code);
    check_off[victim] = 1;
  end

  tb_note($sformatf("%s: INFIELD on every group, window %0d, period %0d", name,
                    SAFETY_INFIELD_WINDOW, SAFETY_INFIELD_PERIOD));
  infield_start(8'hFF, SAFETY_INFIELD_WINDOW, SAFETY_INFIELD_PERIOD);

  case (upset)
    INFIELD_UPSET_ENGINE: begin
      wait_cycles(INFIELD_START_DELAY);
      infield_wait_periods(3);
      wait_mid_window(mem);
      tb_note($sformatf("%s: flip the second engine of group %0d in the window of mem %0d", name,
                        group_of(mem), mem));
      expect_infield_fault(code);
      env.infield.abort();
      excuse_shadow_inflight(group_of(mem), 1);
      upset_engine(group_of(mem));
      wait_fault(code, FAULT_BOUND, name, seen);
    end
    INFIELD_UPSET_SCHEDULER: begin
      wait_cycles(INFIELD_START_DELAY);
      infield_wait_periods(3);
      wait_mid_window(mem);
      tb_note($sformatf("%s: flip the second scheduler in the window of mem %0d", name, mem));
      expect_infield_fault(code);
      env.infield.abort();
      upset_scheduler();
      wait_fault(code, FAULT_BOUND, name, seen);
    end
    INFIELD_CHECK_MISSED: begin
      wait_busy(victim, 40 * SAFETY_INFIELD_PERIOD);
      wait_fault(code, 64, name, seen);
      env.infield.abort();
      check_off[victim] = 0;
    end
    default: begin
      wait_cycles(INFIELD_START_DELAY);
      infield_wait_periods(3);
      wait_mid_window(mem);
      tb_note($sformatf("%s: stall both engines of group %0d in the window of mem %0d", name,
                        group_of(mem), mem));
      expect_infield_fault(code);
      stall_engines(group_of(mem), 1);
      wait_fault(code, SMALL_WATCHDOG + 2 * FAULT_BOUND, name, seen);
      env.infield.abort();
      stall_engines(group_of(mem), 0);
      env.apb.write_ok(REG_WATCHDOG, 32'd65535);
    end
  endcase

  tb_note($sformatf("%s: INFIELD ended, every collar functional", name));
  infield_fault_end(code, name);
  if (upset == INFIELD_UPSET_ENGINE) excuse_shadow_inflight(group_of(mem), 0);
  infield_fault_clear(name, upset == INFIELD_CHECK_MISSED ? victim : mem);
  infield_end(name);
endtask

task automatic test_safety_infield_engine();
  safety_infield(INFIELD_UPSET_ENGINE, "safety_infield_engine");
endtask

task automatic test_safety_infield_sched();
  safety_infield(INFIELD_UPSET_SCHEDULER, "safety_infield_sched");
endtask

task automatic test_safety_infield_check();
  safety_infield(INFIELD_CHECK_MISSED, "safety_infield_check");
endtask

task automatic test_safety_infield_watchdog();
  safety_infield(INFIELD_WATCHDOG, "safety_infield_watchdog");
endtask

// An in-field fail raises MEMORY and aborts nothing, then a lockstep fault
// replaces the code and ends the mode
task automatic test_safety_infield_memory();
  string name = "safety_infield_memory";
  int unsigned mem = 4;
  int unsigned other;
  int unsigned addr;
  word_t stored;
  cmd_rec cmd;
  status_word_t status;
  longint unsigned seen;
  longint unsigned start;
  longint unsigned windows_before[NUM_MEMS];
  infield_setup();
  traffic(10);
  env.agents[mem].set_mode(FM_IDLE);

  tb_note($sformatf("%s: INFIELD on every group, stuck bit in mem %0d word 3", name, mem));
  infield_start(8'hFF, SAFETY_INFIELD_WINDOW, SAFETY_INFIELD_PERIOD);
  addr   = linear_addr(mem, 3, 0);
  stored = sram_registry[mem].peek(addr);
  fault_allowed = 1;
  inject(mem, stuck_at(addr, 2, !stored[2]));
  env.infield.exempt_word(mem, addr);
  wait_fault(FAULT_MEMORY, 40 * SAFETY_INFIELD_PERIOD, name, seen);

  tb_note($sformatf("%s: the mode goes on and a DIAG runs", name));
  foreach (windows_before[m]) windows_before[m] = env.infield.windows[m];
  env.issue(diag_word(3), cmd);
  infield_wait_periods(2 * COLLARS_PER_GROUP + 2);
  env.drain(40_000, "DIAG with a MEMORY fault latched");
  foreach (windows_before[m])
    if (mem_compare(m) && env.infield.windows[m] < windows_before[m] + 1)
      tb_error($sformatf("%s: mem %0d had no window after the MEMORY fault", name, m));
  read_status(status);
  if (status.infield !== 1'b1 || status.fault !== 1'b1 || status.fault_code !== 4'(FAULT_MEMORY))
    tb_error($sformatf("%s: status 0x%08h, expected infield and the MEMORY fault", name, status));
  infield_events_settle();

  tb_note($sformatf("%s: a lockstep fault in mid-window replaces MEMORY", name));
  do wait_mid_window(other); while (other == mem);
  expect_infield_fault(FAULT_LOCKSTEP_ENG);
  env.infield.abort();
  excuse_shadow_inflight(group_of(other), 1);
  upset_engine(group_of(other));
  start = cycle;
  while (fault_code !== 4'(FAULT_LOCKSTEP_ENG) && cycle - start <= FAULT_BOUND) @(posedge clk);
  if (fault !== 1'b1 || fault_code !== 4'(FAULT_LOCKSTEP_ENG))
    tb_error($sformatf("%s: fault %b code %0d %0d cycles after the upset, expected LOCKSTEP_ENG",
                       name, fault, fault_code, cycle - start));
  infield_fault_end(FAULT_LOCKSTEP_ENG, name);
  excuse_shadow_inflight(group_of(other), 0);
  infield_events_settle();

  tb_note($sformatf("%s: remove the stuck bit", name));
  clear_faults();
  env.agents[mem].forget();
  infield_fault_clear(name, mem);
  infield_end(name);
endtask
