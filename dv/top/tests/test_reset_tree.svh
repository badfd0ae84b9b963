// Resets through the reset tree

// Wait until the units have left reset and the repair unit has rebuilt or
// loaded its image
task automatic reset_settle(string where);
  longint unsigned start = cycle;
  while (units_in_reset || env.repair_settling || env.fuse_reloading) begin
    @(posedge clk);
    if (cycle - start > 600_000) begin
      tb_error($sformatf("%s: repair_ready still low %0d cycles after the reset", where,
                         cycle - start));
      return;
    end
  end
endtask

// No safety fault may follow a reset
task automatic expect_no_fault(string where);
  if (fault !== 1'b0) tb_error($sformatf("%s: fault output %b with code %0d", where, fault, fault_code));
  env.apb.expect_read(REG_FAULT, 32'h0);
endtask

// One pulse of rst_n or por_n alone, returning at the last edge of the
// reset that the units see
task automatic reset_pulse(bit por, int unsigned low);
  if (por) pulse_por(low);
  else pulse_rst(low);
endtask

function automatic string reset_name(bit por);
  return por ? "por_n" : "rst_n";
endfunction

// A memory of at most 512 words with compare data
function automatic int unsigned small_memory();
  int unsigned mem;
  do mem = $urandom_range(NUM_MEMS - 1); while (mem_words(mem) > 512 || !mem_compare(mem));
  return mem;
endfunction

// -----------------------------------------------------------------------------
// rst_n and por_n pulses under traffic
// -----------------------------------------------------------------------------

// A RUN of every group, cut by a pulse at a random point
task automatic reset_traffic_run(int unsigned trials);
  cmd_rec cmd;
  for (int unsigned i = 0; i < trials; i++) begin
    bit          por = i % 2;
    int unsigned low = $urandom_range(2, 6);
    int unsigned offset = $urandom_range(3000);
    int unsigned mem = small_memory();
    env.issue_run(run_groups(8'hFF, 0, 0, 'b1), cmd);
    wait_any_busy();
    wait_cycles(offset);
    env.collector_on = 0;
    wait_cycles(20);
    tb_note($sformatf("reset_traffic: %s for %0d cycles, %0d cycles into a RUN, func_busy 0x%0h",
                      reset_name(por), low, offset + 20, func_busy));
    reset_pulse(por, low);
    env.collector_on = 1;
    reset_settle("RUN");
    expect_no_fault($sformatf("after %s in a RUN", reset_name(por)));
    expect_idle_status($sformatf("after %s in a RUN", reset_name(por)));
    env.run_and_check(run_mem(mem, 0, 0, 'b1));
  end
endtask

// An in-field window of either group, cut by a pulse at a random point.
// The functional contents of every memory are compared after each.
task automatic reset_traffic_infield(int unsigned trials);
  infield_setup();
  traffic(10);
  for (int unsigned i = 0; i < trials; i++) begin
    bit          por = i % 2;
    int unsigned low = $urandom_range(2, 6);
    int unsigned offset = $urandom_range(60);
    int unsigned mem = small_memory();
    infield_start(8'hFF, 27, 600);
    env.collector_on = 0;
    wait_any_busy(20_000);
    wait_cycles(offset);
    tb_note($sformatf("reset_traffic: %s for %0d cycles, %0d cycles into a window, func_busy 0x%0h",
                      reset_name(por), low, offset, func_busy));
    reset_pulse(por, low);
    @(posedge clk);
    if (func_busy != '0)
      tb_error($sformatf("func_busy 0x%0h in the first cycle after %s", func_busy, reset_name(por)));
    env.collector_on = 1;
    reset_settle("in-field window");
    expect_no_fault($sformatf("after %s in a window", reset_name(por)));
    infield_check_contents($sformatf("after %s %0d cycles into a window", reset_name(por), offset));
    env.run_and_check(run_mem(mem, 2, 1, 0));
    infield_check_contents($sformatf("after the RUN that follows %s", reset_name(por)));
  end
  tb_note($sformatf("reset_traffic: %0d windows stopped, %0d with the word inverted",
                    env.infield.stopped_windows, env.infield.stops_inverted));
endtask

// The cycles from the push of REPAIR SOFT to the change at the repair port
// of the memory it repairs
task automatic soft_span(int unsigned mem, output longint unsigned span);
  cmd_rec       cmd;
  longint unsigned start;
  repair_port_t old_port = env.port_seen[mem];
  fail_row(mem, 0, 3, 2, 5);
  env.run_and_check(run_mem(mem, 0, 0, 'b1));
  analyze();
  env.issue(op_word(OP_REPAIR_SOFT), cmd);
  start = cycle;
  while (env.port_seen[mem] == old_port && cycle - start < 100_000) @(posedge clk);
  span = cycle - start;
  env.drain(200_000, "REPAIR SOFT");
  expect_port(mem, 1, line_of(0, 3), 0, 0);
  env.agents[mem].clear_faults();
  tb_note($sformatf("reset_traffic: REPAIR SOFT changes the repair port of mem %0d %0d cycles after its push",
                    mem, span));
endtask

// REPAIR SOFT of a row in a fresh memory, cut by a pulse in its shift. After
// rst_n alone the collar holds the allocation of before the shift or the one
// it shifted in, after por_n neither, and the memory is repaired again if it
// has to be before the RUN that passes.
task automatic reset_traffic_repair(int unsigned trials);
  int unsigned     mems[8] = '{4, 3, 11, 15, 1, 13, 6, 10};
  longint unsigned span;
  cmd_rec          cmd;
  set_fuse_timing(20, 4, 32'h33);
  traffic(10);
  soft_span(mems[0], span);
  for (int unsigned i = 0; i < trials; i++) begin
    bit          por = i % 2;
    int unsigned low = $urandom_range(2, 6);
    int unsigned mem = mems[1+i%7];
    int unsigned offset = $urandom_range(int'(span) + 4);
    fail_row(mem, 0, 3, 2, 5);
    env.run_and_check(run_mem(mem, 0, 0, 'b1));
    analyze();
    env.issue(op_word(OP_REPAIR_SOFT), cmd);
    env.collector_on = 0;
    wait_cycles(offset);
    tb_note($sformatf("reset_traffic: %s for %0d cycles, %0d cycles after the push of REPAIR SOFT of mem %0d",
                      reset_name(por), low, offset, mem));
    reset_pulse(por, low);
    env.collector_on = 1;
    reset_settle("REPAIR SOFT");
    expect_no_fault($sformatf("after %s in REPAIR SOFT", reset_name(por)));
    if (env.rep.collar[mem].used == '0) begin
      tb_note($sformatf("reset_traffic: mem %0d left unrepaired, repaired again", mem));
      repair_cycle(run_mem(mem, 0, 0, 'b1));
    end
    expect_port(mem, 1, line_of(0, 3), 0, 0);
    env.run_and_check(run_mem(mem, 0, 0, 'b1));
    expect_verdict(mem, VD_CLEAN);
    env.agents[mem].clear_faults();
  end
endtask

// A JTAG push whose Update-DR edge comes from 12 clk cycles before the fall
// of the reset input to the last cycle of the reset that the units see. The
// command is lost with the queue or dropped, so no record follows.
task automatic reset_traffic_jtag(int unsigned trials);
  realtime period = 2 * ClkHalf;
  for (int unsigned i = 0; i < trials; i++) begin
    bit          por = i % 2;
    int unsigned low = $urandom_range(2, 6);
    real         lead = -12.0 + $urandom_range(1000 * (14 + low)) / 1000.0;
    word64_t     word = run_word(run_groups(8'hFF, 0, 0, 'b1));
    logic [1:0]  flags;
    realtime     push_time;
    realtime     fall_time;
    env.collector_on = 0;
    wait_cycles(20);
    env.jtag.lock.get(1);
    env.jtag.select(IR_CMD);
    env.jtag.lock.put(1);
    #($urandom_range(1876) * 1ps);

    // The push edge leaves Update-DR at the 69th rising edge of the scan
    push_time = $realtime + 68.5 * 2 * env.jtag.half_period;
    void'(env.expect_command(word));
    fork
      env.jtag.push(word, flags, 0);
      begin
        #(push_time - lead * period - $realtime);
        @(posedge clk);
        fall_time = $realtime;
        if (por) por_n <= 1'b0;
        else rst_n <= 1'b0;
        repeat (low) @(posedge clk);
        env.reset_shadows();
        if (por) por_n <= 1'b1;
        else rst_n <= 1'b1;
        repeat (RESET_DELAY) @(posedge clk);
      end
    join
    tb_note($sformatf("reset_traffic: %s for %0d cycles, JTAG push edge %0.2f clk cycles after its fall",
                      reset_name(por), low, (push_time - fall_time) / period));
    env.jtag.idle(4);
    env.collector_on = 1;
    reset_settle("JTAG push");
    expect_no_fault($sformatf("after %s at a JTAG push", reset_name(por)));
    void'(env.expect_command(op_word(OP_STATUS)));
    env.jtag.push(op_word(OP_STATUS), flags, 4);
    if (flags[1] !== 1'b0) tb_error($sformatf("jtag_overflow set after the push cut by %s", reset_name(por)));
    env.drain(20_000, "STATUS after the push cut by a reset");
    env.run_and_check(run_mem(small_memory(), 0, 0, 'b1), 200_000, 1);
  end
endtask

task automatic test_reset_traffic();
  repair_setup();
  traffic(20);

  tb_note("reset_traffic: pulses in a RUN");
  reset_traffic_run(10);

  tb_note("reset_traffic: pulses at a JTAG push");
  reset_traffic_jtag(10);

  tb_note("reset_traffic: pulses in the shift of REPAIR SOFT");
  reset_traffic_repair(6);

  tb_note("reset_traffic: pulses in in-field windows");
  reset_traffic_infield(10);

  tb_note("reset_traffic: a RUN of every group after the pulses");
  env.run_and_check(run_groups(8'hFF, 2, 1, 0));
  infield_check_contents("at the end");
  expect_no_fault("at the end");
  traffic(0);
  finish("reset_traffic");
endtask

// -----------------------------------------------------------------------------
// Accesses at the edges of a reset
// -----------------------------------------------------------------------------

// Memories whose functional masters place one request in a chosen cycle
int unsigned edge_probes[3] = '{1, 8, 13};

// One reset of 6 cycles with an APB access whose setup phase is sampled at
// the edge given, counted from the first edge that samples the reset input
// low (from_fall set) or high, and one functional request of each probe in
// the cycle before that edge. A RUN of every group is running. The transfer
// completes at the edge after its setup edge, but not before the third edge
// after the first edge that samples the input high, because the host takes a
// transfer only at an edge where it is out of reset.
task automatic reset_edge_case(bit por, bit from_fall, int offset, bit push);
  int unsigned low = 6;
  realtime     period = 2 * ClkHalf;
  int          start = from_fall ? offset : int'(low) + offset;
  int          setup = from_fall ? offset - int'(low) : offset;
  int          expected = (setup + 1 > int'(RESET_DELAY) + 1) ? setup + 1 : int'(RESET_DELAY) + 1;
  word64_t     word = op_word(OP_STATUS);
  cmd_rec      cmd;
  realtime     rise_edge;
  realtime     done_time;
  logic [31:0] data;
  bit          error;
  bit          done;
  logic [2:0]  probe_req;
  logic [2:0]  probe_busy;
  logic [2:0]  probe_ce;
  int          seen;

  env.issue_run(run_groups(8'hFF, 0, 0, 'b1), cmd);
  wait_any_busy();
  wait_cycles($urandom_range(300));
  env.collector_on = 0;
  wait_cycles(20);

  @(posedge clk);
  if (por) por_n <= 1'b0;
  else rst_n <= 1'b0;
  fork
    begin
      repeat (low) @(posedge clk);
      env.reset_shadows();
      if (por) por_n <= 1'b1;
      else rst_n <= 1'b1;
      rise_edge = $realtime + period;
    end
    begin
      // Requests placed at this negedge are driven in the setup cycle
      repeat (start - 1) @(posedge clk);
      @(negedge clk);
      foreach (edge_probes[p]) env.agents[edge_probes[p]].scripted = 1;
      @(posedge clk);
      fork
        begin
          @(posedge clk);
          foreach (edge_probes[p]) begin
            probe_req[p]  = func_req[edge_probes[p]];
            probe_busy[p] = func_busy[edge_probes[p]];
            probe_ce[p]   = mem_ce[edge_probes[p]];
          end
        end
      join_none
      if (push) env.apb.transfer(1, REG_CMD_HI, word[63:32], 4'hF, data, error, done, 1);
      else env.apb.transfer(0, REG_ID, 32'h0, 4'h0, data, error, done, 1);
      done_time = $realtime;
    end
  join
  seen = int'((done_time - rise_edge) / period);

  tb_note($sformatf("reset_edges: %s, %s with its setup edge %0d from the first edge sampling it %s: done %0d, edge %0d, probes req %b busy %b ce %b",
                    reset_name(por), push ? "STATUS push" : "ID read", offset, from_fall ? "low" : "high", done,
                    seen, probe_req, probe_busy, probe_ce));
  if (!done || error || (!push && data !== ID_VALUE))
    tb_error($sformatf("%s %s at setup edge %0d: done %0d pslverr %0d data 0x%08h", reset_name(por),
                       push ? "STATUS push" : "ID read", setup, done, error, data));
  else if (seen != expected)
    tb_error($sformatf("%s %s with its setup at edge %0d of the release: completed at edge %0d, expected %0d",
                       reset_name(por), push ? "STATUS push" : "ID read", setup, seen, expected));

  // The first cycle after the reset serves every functional request
  if (setup == int'(RESET_DELAY) && (probe_req !== 3'b111 || probe_busy !== 3'b000 || probe_ce !== 3'b111))
    tb_error($sformatf("%s: functional requests %b with func_busy %b gave mem_ce %b in the first cycle after the reset",
                       reset_name(por), probe_req, probe_busy, probe_ce));

  if (push && done) void'(env.expect_command(word));
  env.collector_on = 1;
  reset_settle("reset edges");
  expect_no_fault("after the reset");
  env.drain(20_000, "STATUS pushed around the reset");
  expect_idle_status("after the reset");
endtask

task automatic test_reset_edges();
  int offsets[6] = '{-2, -1, 0, 1, 2, 3};
  env.collector_on = 1;
  traffic(20);
  foreach (edge_probes[p]) env.agents[edge_probes[p]].set_mode(FM_IDLE);
  wait_cycles(20);

  for (int kind = 0; kind < 2; kind++) begin
    bit por = kind;
    tb_note($sformatf("reset_edges: %s, accesses in the two cycles after the first edge that samples it low",
                      reset_name(por)));
    for (int offset = 1; offset <= 2; offset++)
      for (int push = 0; push < 2; push++) reset_edge_case(por, 1, offset, push);
    tb_note($sformatf("reset_edges: %s, accesses from two cycles before to three after the first edge that samples it high",
                      reset_name(por)));
    foreach (offsets[i])
      for (int push = 0; push < 2; push++) reset_edge_case(por, 0, offsets[i], push);
  end

  tb_note("reset_edges: a RUN after the resets");
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b1));
  traffic(0);
  finish("reset_edges");
endtask

// -----------------------------------------------------------------------------
// A JTAG push held pending by rst_n
// -----------------------------------------------------------------------------

// Push a CONFIG word by JTAG while rst_n is low. With read_pending, capture
// CMD while rst_n is still low, which must read pending, and whose own push
// is dropped. Then release rst_n at a clk edge while TCK runs in
// Run-Test/Idle, and capture CMD on the fifth rising TCK edge after rst_n
// rises: the last push must read as not accepted and no longer pending.
task automatic pending_push_trial(real mhz, bit read_pending, logic [31:0] pause);
  realtime     t_rise = 0.0;
  bit          released = 0;
  int unsigned after = 0;
  int unsigned hold = $urandom_range(2, 40);
  word64_t     word = config_word(REG_PAUSE, pause);
  word64_t     second = config_word(REG_PAUSE, pause + 1);
  logic [63:0] captured;
  logic [1:0]  flags;

  env.collector_on = 0;
  wait_cycles(20);
  @(posedge clk);
  rst_n <= 1'b0;
  #($urandom_range(1876) * 1ps);
  env.jtag.set_mhz(mhz);
  env.jtag.lock.get(1);
  env.jtag.select(IR_CMD);
  env.jtag.shift(0, 64, word, captured);
  if (rst_n !== 1'b0) tb_error("testbench: Update-DR of the first push after rst_n rose");

  if (read_pending) begin
    env.jtag.step(1'b0);
    env.jtag.step(1'b0);
    env.jtag.shift(0, 64, second, captured);
    if (rst_n !== 1'b0) tb_error("testbench: second capture after rst_n rose");
    if (captured[2:0] !== 3'b100)
      tb_error($sformatf("%0.1f MHz: capture of CMD while rst_n is low read flags %b, expected pending (100)",
                         mhz, captured[2:0]));
  end

  // Release rst_n while TCK runs, and count rising TCK edges after it
  fork
    begin
      repeat (hold) @(posedge clk);
      env.reset_shadows();
      rst_n <= 1'b1;
      t_rise   = $realtime;
      released = 1;
    end
    while (after < 2) begin
      env.jtag.step(1'b0);
      if (released && $realtime - env.jtag.half_period > t_rise) after++;
    end
  join

  // Select-DR, Capture-DR and the capture on the fifth edge
  void'(env.expect_command(op_word(OP_STATUS)));
  env.jtag.shift(0, 64, op_word(OP_STATUS), captured);
  tb_note($sformatf("reset_jtag_pending: %0.1f MHz, %0d clk cycles of rst_n after the push%s, flags %b at the fifth TCK edge after rst_n rose",
                    mhz, hold, read_pending ? " and a capture that read pending" : "", captured[2:0]));
  if (captured[2:0] !== 3'b000)
    tb_error($sformatf("%0.1f MHz, %s: capture of CMD on the fifth TCK edge after rst_n rose read flags %b, expected not accepted and not pending (000)",
                       mhz, read_pending ? "after a pending capture" : "first capture", captured[2:0]));
  env.jtag.lock.put(1);
  env.jtag.idle(8);

  // The STATUS pushed by that scan was taken
  void'(env.expect_command(op_word(OP_STATUS)));
  env.jtag.push(op_word(OP_STATUS), flags, 4);
  if (flags !== 2'b01) tb_error($sformatf("%0.1f MHz: STATUS push after the reset read flags %b, expected 01", mhz, flags));
  env.jtag.set_mhz(50.0);
  env.collector_on = 1;
  reset_settle("JTAG push during rst_n");
  env.drain(20_000, "STATUS pushed after rst_n");
  env.apb.expect_read(REG_PAUSE, 32'(DEFAULT_PAUSE), 0, 32'hFF_FFFF);
endtask

task automatic test_reset_jtag_pending();
  real rates[4] = '{66.6, 50.0, 40.0, 25.0};
  env.collector_on = 1;
  traffic(10);
  foreach (rates[r])
    for (int i = 0; i < 6; i++) pending_push_trial(rates[r], i % 2, 32'(8000 + 10 * (6 * r + i)));
  env.expect_quiet(200);

  tb_note("reset_jtag_pending: a RUN through JTAG after the resets");
  env.run_and_check(run_mem(5, 0, 0, 'b1), 200_000, 1);
  traffic(0);
  finish("reset_jtag_pending");
endtask
