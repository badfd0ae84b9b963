// In-field mode: windows, events and the end of the mode

// Feed the in-field monitor with the values of the coming edge
always @(negedge clk) begin
  if (env != null)
    env.infield.tick(cycle + 1, !units_in_reset, func_busy, func_req, func_we, mem_ce, func_addr, func_wdata,
                     fault, fault_code);
end

localparam longint unsigned INFIELD_EVENT_WAIT = 20_000;

// Turn on the in-field checks over random contents
task automatic infield_setup();
  env.infield_built = 1;
  env.collector_on  = 1;
  traffic(0);
  foreach (env.agents[m]) begin
    if (!sram_registry.exists(m)) continue;
    sram_registry[m].fill({$urandom, $urandom});
    env.agents[m].forget();
    env.agents[m].sync_reference();
  end
  env.infield.track_contents();
endtask

// Give each memory one of several traffic rates
task automatic traffic_mix();
  int unsigned rates[5] = '{0, 5, 20, 50, 80};
  foreach (env.agents[m]) env.agents[m].set_mode(FM_RANDOM, rates[m % 5]);
endtask

// Issue INFIELD and wait for its completion
task automatic infield_start(int unsigned groups, int unsigned window, int unsigned period,
                             int unsigned alg = 2, int unsigned start = 0);
  cmd_rec cmd;
  env.issue(infield_word(groups, window, period, alg, start), cmd);
  if (cmd.code != RC_OK)
    tb_error($sformatf("the model refuses INFIELD window %0d period %0d as %s", window, period,
                       code_name(cmd.code)));
  env.drain(40_000, "INFIELD");
endtask

// End the mode with ABORT and compare every memory with its functional contents
task automatic infield_stop(string where);
  cmd_rec cmd;
  env.issue(op_word(OP_ABORT), cmd);
  wait_all_idle(STOP_BOUND, "ABORT of INFIELD");
  env.drain(40_000, "ABORT of INFIELD");
  wait_cycles(8);
  infield_check_contents(where);
endtask

task automatic infield_wait_periods(int unsigned periods);
  wait_cycles(periods * env.infield.period);
endtask

// Wait for the next window of a memory to end
task automatic infield_wait_window(int unsigned mem, longint unsigned limit = 200_000);
  longint unsigned start = cycle;
  longint unsigned count = env.infield.windows[mem];
  while (env.infield.windows[mem] == count) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      tb_error($sformatf("no window of mem %0d ended within %0d cycles", mem, limit));
      return;
    end
  end
endtask

// Every fail must be reported by EVENT records
task automatic infield_events_settle(longint unsigned limit = INFIELD_EVENT_WAIT);
  longint unsigned start = cycle;
  env.collector_on = 1;
  while (env.infield.unreported() > 0 && cycle - start < limit) @(posedge clk);
  if (env.infield.unreported() > 0)
    tb_error($sformatf("%0d in-field fails never reported by an EVENT record",
                       env.infield.unreported()));
endtask

// Compare the memories just after an edge, once its writes have landed and
// before the monitor takes the next edge's writes
task automatic infield_check_contents(string where);
  @(posedge clk);
  #0.1;
  env.infield.check_all_contents(where);
endtask

// Place one functional request of a memory on the edge given
task automatic request_at(int unsigned mem, longint unsigned edge_cycle);
  if (cycle + 2 > edge_cycle) begin
    tb_error($sformatf("testbench: request of mem %0d at %0d placed too late", mem, edge_cycle));
    return;
  end
  while (cycle < edge_cycle - 2) @(negedge clk);
  env.agents[mem].scripted = 1;
endtask

// Stop the mode, check every word and print the verdict
task automatic infield_end(string name);
  if (env.infield.engaged) infield_stop("at the end");
  infield_events_settle();
  env.drain(40_000, "commands at the end");
  traffic(0);
  wait_cycles(50);
  infield_check_contents("at the end");
  env.infield.summary(name);
  if (fault === 1'b1) begin
    env.apb.write_ok(REG_FAULT, 32'h1);
    wait_cycles(2);
  end
  fault_allowed = 0;
  clear_faults();
  finish(name);
endtask

// -----------------------------------------------------------------------------
// Traffic at several rates on every memory
// -----------------------------------------------------------------------------

task automatic test_infield_traffic();
  program_t    prog;
  status_word_t status;
  int unsigned wrapped = 0;
  infield_setup();
  traffic_mix();

  tb_note("infield_traffic: alg 2, window 64, period 1000, every group, traffic at 0 to 80 percent");
  infield_start(8'hFF, 64, 1000);
  for (int i = 1; i <= 10; i++) begin
    infield_wait_periods(10);
    tb_note($sformatf("infield_traffic: %0d periods, %0d windows", 10 * i,
                      env.infield.total_windows()));
  end

  tb_note("infield_traffic: STATUS and DIAG while the mode runs");
  read_status(status);
  if (status.infield !== 1'b1 || status.busy !== 1'b0)
    tb_error($sformatf("status 0x%08h during INFIELD, expected infield set and busy clear", status));
  command_expect(op_word(OP_STATUS));
  env.diag_and_check(3);
  infield_stop("after the alg 2 mode");
  foreach (env.infield.wraps[m]) if (env.infield.wraps[m] > 0) wrapped++;
  tb_note($sformatf("infield_traffic: %0d memories wrapped to word 0", wrapped));
  if (wrapped == 0) tb_error("no memory was tested to its last word");
  foreach (env.infield.windows[m])
    if (mem_compare(m) && env.infield.windows[m] == 0)
      tb_error($sformatf("mem %0d never had a window", m));

  tb_note("infield_traffic: user algorithm of eight operations, window 30, period 500");
  prog.push_back(element(ORD_UP, '{R0, W1, R1, W0}));
  prog.push_back(element(ORD_DOWN, '{R0, W1, R1, W0}));
  env.load_program(8, prog);
  infield_start(8'hFF, 30, 500, ALG_USER, 8);
  infield_wait_periods(60);
  infield_stop("after the user algorithm mode");

  tb_note("infield_traffic: RUN alg=2 after the mode");
  traffic(10);
  env.run_and_check(run_mem(4, 2, 1, 0));
  infield_end("infield_traffic");
endtask

// -----------------------------------------------------------------------------
// Requests around a window's start and in its last cycle, and a refusal (DR-3)
// -----------------------------------------------------------------------------

task automatic test_infield_edges();
  longint unsigned anchor;
  longint unsigned period = 600;
  int unsigned     index;
  int unsigned     mem;
  int unsigned     covered = 0;
  longint unsigned refused;
  infield_setup();

  tb_note("infield_edges: group 0 alone, window 27, period 600, no traffic");
  infield_start(8'h01, 27, period);
  wait_busy(0);
  @(negedge clk);
  anchor = env.infield.window_rise[0];
  infield_wait_periods(COLLARS_PER_GROUP + 1);

  tb_note("infield_edges: one request on each edge from 10 before to 4 after a window's start");
  for (int offset = -10; offset <= 4; offset++) begin
    index = int'((cycle - anchor) / period) + 2;
    mem   = env.infield.round_robin(0, index);
    if (mem == 5) begin
      index++;
      mem = env.infield.round_robin(0, index);
    end
    request_at(mem, anchor + index * period + longint'(offset));
    infield_wait_window(mem);
    tb_note($sformatf("infield_edges: mem %0d, request %0d cycles from the expected start, entered %0d cycles late",
                      mem, offset, longint'(env.infield.window_rise[mem]) - longint'(anchor + index * period)));
  end

  tb_note("infield_edges: one request on each edge from 4 before to 1 after a window's end");
  for (int offset = -4; offset <= 1; offset++) begin
    longint unsigned expected_end;
    index = int'((cycle - anchor) / period) + 2;
    mem   = env.infield.round_robin(0, index);
    if (mem == 5) begin
      index++;
      mem = env.infield.round_robin(0, index);
    end
    expected_end = anchor + index * period + env.infield.last_length[mem];
    request_at(mem, expected_end + longint'(offset));
    infield_wait_window(mem);
    tb_note($sformatf("infield_edges: mem %0d, request %0d cycles from the expected end, window ended %0d cycles off",
                      mem, offset, longint'(env.infield.last_fall[mem]) - longint'(expected_end)));
  end
  foreach (env.infield.start_offsets[offset]) begin
    tb_note($sformatf("infield_edges: %0d requests rose %0d cycles from a window's entry",
                      env.infield.start_offsets[offset], offset));
    if (offset inside {[-4 : 2]}) covered++;
  end
  if (covered < 5) tb_error($sformatf("requests covered only %0d of the offsets -4 to 2 around a window's entry", covered));
  if (env.infield.last_cycle_requests == 0) tb_error("no request met the last cycle of a window");

  tb_note("infield_edges: mem 3 held busy, its windows are refused and the next memory goes on");
  refused = env.infield.refusals[3];
  env.agents[3].set_mode(FM_HOLD);
  infield_wait_periods(2 * COLLARS_PER_GROUP + 1);
  env.agents[3].set_mode(FM_IDLE);
  infield_wait_window(4, 2 * COLLARS_PER_GROUP * period);
  if (env.infield.refusals[3] < refused + 2)
    tb_error($sformatf("mem 3 was refused %0d times, expected 2", env.infield.refusals[3] - refused));
  infield_wait_window(3, 2 * COLLARS_PER_GROUP * period);
  infield_stop("after the edge sweeps");

  tb_note("infield_edges: both groups with random traffic");
  traffic(30);
  infield_start(8'hFF, 27, period);
  infield_wait_periods(40);
  infield_end("infield_edges");
endtask

// -----------------------------------------------------------------------------
// ABORT at every point of a word, then RUN
// -----------------------------------------------------------------------------

task automatic test_infield_abort();
  cmd_rec cmd;
  int unsigned positions = 0;
  int unsigned visible = 0;
  infield_setup();
  traffic(10);
  env.agents[0].set_mode(FM_IDLE);

  tb_note("infield_abort: ABORT at 32 points of the second word of mem 0's first window");
  for (int offset = 0; offset < 32; offset++) begin
    infield_start(8'h01, 27, 600);

    // Keep the APB bus free, so that the ABORT push lands on its cycle
    env.collector_on = 0;
    wait_busy(0);
    while (env.agents[0].iter == null || env.agents[0].iter.issued < env.infield.word_ops + 1)
      @(posedge clk);
    wait_cycles(offset);
    env.issue(op_word(OP_ABORT), cmd);
    wait_all_idle(STOP_BOUND, "ABORT of INFIELD");
    env.collector_on = 1;
    env.drain(40_000, "ABORT of INFIELD");
    tb_note($sformatf("infield_abort: offset %0d stopped after operation %0d of the word%s", offset,
                      env.infield.stop_position, env.infield.stop_inverted ? ", word written back" : ""));
    infield_check_contents($sformatf("after ABORT at offset %0d", offset));
  end
  for (int unsigned p = 0; p < env.infield.word_ops; p++) begin
    if (!env.infield.stop_visible(p)) continue;
    visible++;
    if (env.infield.stop_positions.exists(p)) positions++;
    else tb_error($sformatf("no ABORT stopped a word after its operation %0d", p));
  end
  tb_note($sformatf("infield_abort: %0d of the %0d points of a word that the port tells apart met, %0d stops with the word inverted",
                    positions, visible, env.infield.stops_inverted));
  if (!env.infield.stop_positions.exists(1)) tb_error("no ABORT came between a save read and its write");
  if (env.infield.stops_inverted == 0) tb_error("no ABORT found a word inverted");

  tb_note("infield_abort: RUN alg=2 on mem 0");
  env.run_and_check(run_mem(0, 2, 1, 0));
  infield_check_contents("after the RUN");

  tb_note("infield_abort: the mode again");
  infield_start(8'h01, 27, 600);
  infield_wait_periods(12);
  infield_end("infield_abort");
endtask

// -----------------------------------------------------------------------------
// rst_n at each cycle of a window (DR-9)
// -----------------------------------------------------------------------------

task automatic infield_reset_in_window(int unsigned mem, longint unsigned offset);
  infield_start(8'h01, 18, 600);
  wait_busy(mem, 100_000);
  env.collector_on = 0;
  wait_cycles(offset);
  rst_n <= 1'b0;
  wait_cycles(1);
  release_rst_with_access();
  @(posedge clk);
  if (func_busy != '0) tb_error($sformatf("func_busy 0x%0h after rst_n", func_busy));
  env.collector_on = 1;
  while (repair_ready !== 1'b1) @(posedge clk);
  infield_check_contents($sformatf("after rst_n %0d cycles into a window of mem %0d",
                                           offset, mem));
endtask

task automatic test_infield_reset();
  longint unsigned length;
  infield_setup();
  traffic(10);
  env.agents[0].set_mode(FM_RANDOM, 5);

  tb_note("infield_reset: length of mem 0's first window of two words");
  infield_start(8'h01, 18, 600);
  infield_wait_window(0);
  length = env.infield.last_length[0];
  infield_stop("after the first window");

  tb_note($sformatf("infield_reset: rst_n at each of the %0d cycles of mem 0's window", length + 2));
  for (longint unsigned offset = 0; offset < length + 2; offset++)
    infield_reset_in_window(0, offset);
  tb_note($sformatf("infield_reset: %0d stops with the word inverted", env.infield.stops_inverted));
  if (env.infield.stops_inverted == 0) tb_error("no rst_n found a word inverted");

  tb_note("infield_reset: rst_n at random points of mem 2's window, read latency 3");
  for (int i = 0; i < 4; i++) infield_reset_in_window(2, $urandom_range(40));

  // A collar leaves test mode at the top only through rst_n, which ends the
  // mode too, so no window may follow without a new INFIELD
  tb_note("infield_reset: no memory enters test mode in the three periods after rst_n");
  for (int unsigned c = 0; c < 3 * 600; c++) begin
    @(posedge clk);
    if (func_busy != '0) begin
      tb_error($sformatf("func_busy 0x%0h %0d cycles after rst_n ended the in-field mode", func_busy, c));
      break;
    end
  end
  infield_check_contents("three periods after rst_n");

  tb_note("infield_reset: the mode again with traffic");
  traffic(20);
  infield_start(8'hFF, 27, 600);
  infield_wait_periods(12);
  infield_end("infield_reset");
endtask

// -----------------------------------------------------------------------------
// Refusals and periods at the window bound (DR-10)
// -----------------------------------------------------------------------------

task automatic infield_expect(word64_t word, rcode_e code, string why);
  rcode_e model = env.infield.busy_filter(word, env.classify(word));
  if (model != code) tb_error($sformatf("model classifies %s as %s", why, code_name(model)));
  tb_note($sformatf("infield_bound: %s, expect %s", why, code_name(code)));
  command_expect(word, 40_000);
endtask

task automatic test_infield_bound();
  int unsigned shift = $clog2(NUM_GROUPS);
  int unsigned bound = window_bound(64);
  program_t    prog;
  infield_setup();
  traffic(10);

  tb_note($sformatf("infield_bound: window 64 has a bound of %0d cycles, %0d groups", bound, NUM_GROUPS));
  infield_expect(infield_word(8'hFF, 64, (bound << shift) - 1), RC_INVALID, "period one below the bound");
  infield_expect(infield_word(8'hFF, 64, 512), RC_INVALID, "period 512 window 64");
  infield_expect(infield_word(8'hFF, 8, 50_000), RC_INVALID, "window shorter than one word");
  infield_expect(infield_word(8'hFF, 0, 50_000), RC_INVALID, "window 0");
  infield_expect(infield_word(8'hFF, 64, 50_000, ALG_MARCH_C), RC_INVALID, "March C");
  infield_expect(infield_word(8'hFF, 64, 50_000, ALG_MARCH_9N), RC_INVALID, "9N March");
  infield_expect(infield_word(8'h00, 64, 50_000), RC_INVALID, "no group");
  if (NUM_GROUPS < 8)
    infield_expect(infield_word(8'(1 << NUM_GROUPS), 64, 50_000), RC_INVALID, "group above the count");

  // User algorithms that cannot run transparently
  prog.delete();
  prog.push_back(element(ORD_UP, '{W0, R0}));
  env.load_program(0, prog);
  infield_expect(infield_word(8'hFF, 64, 50_000, ALG_USER, 0), RC_INVALID, "user algorithm starting with a write");
  prog.delete();
  prog.push_back(element(ORD_UP, '{R0, W1}));
  prog.push_back(pause_element());
  prog.push_back(element(ORD_UP, '{R1, W0}));
  env.load_program(2, prog);
  infield_expect(infield_word(8'hFF, 64, 50_000, ALG_USER, 2), RC_INVALID, "user algorithm with a pause");
  prog.delete();
  prog.push_back(element(ORD_UP, '{R0, W0, R0, W1}));
  env.load_program(6, prog);
  infield_expect(infield_word(8'hFF, 64, 50_000, ALG_USER, 6), RC_INVALID, "user algorithm ending inverted");
  prog.delete();
  prog.push_back(element(ORD_UP, '{R0, W1, R1, W0}));
  env.load_program(10, prog);
  infield_expect(infield_word(8'hFF, 3, 50_000, ALG_USER, 10), RC_INVALID, "window 3 for four operations");

  tb_note("infield_bound: period exactly at the bound");
  infield_start(8'hFF, 64, bound << shift);
  infield_wait_periods(24);
  infield_stop("after the period at the bound");

  tb_note("infield_bound: one word per window, user word of four operations, largest window");
  infield_start(8'hFF, 9, window_bound(9) << shift);
  infield_wait_periods(32);
  infield_stop("after windows of one word");
  infield_start(8'hFF, 4, window_bound(4) << shift, ALG_USER, 10);
  infield_wait_periods(32);
  infield_stop("after windows of one user word");
  infield_start(8'hFF, 1023, window_bound(1023) << shift);
  infield_wait_periods(5);
  infield_stop("after the largest window");

  tb_note("infield_bound: period one group share above the bound, traffic at 0 to 80 percent");
  traffic_mix();
  infield_start(8'hFF, 64, (bound + 1) << shift);
  infield_wait_periods(80);
  infield_end("infield_bound");
endtask

// -----------------------------------------------------------------------------
// Stuck bit with the result FIFO left full (R2-6)
// -----------------------------------------------------------------------------

task automatic test_infield_events();
  cmd_rec          cmd;
  status_word_t    status;
  int unsigned     mem = 9;
  int unsigned     addr;
  word_t           stored;
  longint unsigned windows_before[NUM_MEMS];
  infield_setup();
  traffic(10);
  env.agents[mem].set_mode(FM_IDLE);

  tb_note("infield_events: mode on every group, then 36 STATUS records that nobody reads");
  infield_start(8'hFF, 64, 800);
  env.collector_on = 0;
  wait_cycles(20);
  for (int i = 0; i < RES_DEPTH + 4; i++) env.issue(op_word(OP_STATUS), cmd);
  wait_cycles(500);
  read_status(status);
  if (status.res_level != RES_DEPTH)
    tb_error($sformatf("res_level %0d with the result FIFO left unread, expected %0d", status.res_level,
                       RES_DEPTH));

  tb_note($sformatf("infield_events: stuck bit in mem %0d, word 3", mem));
  addr   = linear_addr(mem, 3, 0);
  stored = sram_registry[mem].peek(addr);
  fault_allowed = 1;
  inject(mem, stuck_at(addr, 0, !stored[0]));
  env.infield.exempt_word(mem, addr);
  foreach (windows_before[m]) windows_before[m] = env.infield.windows[m];
  infield_wait_periods(140);

  tb_note("infield_events: every memory still tested, the failing one reported, nothing aborted");
  foreach (windows_before[m])
    if (mem_compare(m) && env.infield.windows[m] < windows_before[m] + 10)
      tb_error($sformatf("mem %0d had %0d windows while the FIFO was full", m,
                         env.infield.windows[m] - windows_before[m]));
  if (env.infield.fails[mem].size() == 0) tb_error($sformatf("mem %0d never failed", mem));
  read_status(status);
  if (status.infield !== 1'b1 || status.unreachable != 0 || status.fault !== 1'b1 ||
      status.fault_code != 4'(FAULT_MEMORY))
    tb_error($sformatf("status 0x%08h with the FIFO full, expected infield, MEMORY fault and no unreachable group",
                       status));
  if (fault !== 1'b1 || fault_code !== 4'(FAULT_MEMORY))
    tb_error($sformatf("fault %b code %0d, expected MEMORY", fault, fault_code));
  tb_note($sformatf("infield_events: %0d fails of mem %0d while the FIFO was full",
                    env.infield.fails[mem].size(), mem));

  tb_note("infield_events: read the FIFO");
  env.collector_on = 1;
  env.drain(200_000, "STATUS records");
  infield_events_settle();

  tb_note("infield_events: clear the fault, the next fail raises it again");
  env.apb.write_ok(REG_FAULT, 32'h1);
  wait_cycles(2);
  if (fault !== 1'b0) tb_error("fault still set after the clear");
  env.infield.fault_cleared();
  infield_wait_periods(100);
  if (fault !== 1'b1) tb_error("fault not raised again by a later in-field fail");
  infield_stop("after the stuck bit");
  infield_events_settle();

  tb_note("infield_events: DIAG of the failing memory");
  env.diag_and_check(mem);
  infield_end("infield_events");
endtask

// -----------------------------------------------------------------------------
// Commands while the mode runs
// -----------------------------------------------------------------------------

task automatic test_infield_busy();
  cmd_rec       cmd;
  status_word_t status;
  program_t     prog;
  bit           error;
  infield_setup();
  traffic(10);
  prog.push_back(element(ORD_UP, '{R0}));
  env.load_program(20, prog);

  tb_note("infield_busy: mode on both groups");
  infield_start(8'hFF, 64, 1000);
  infield_wait_periods(6);

  tb_note("infield_busy: test and repair commands complete with BUSY");
  infield_expect(run_word(run_groups(8'hFF, 0, 1)), RC_BUSY, "RUN by groups");
  infield_expect(run_word(run_mem(3, 2, 1, 0)), RC_BUSY, "RUN alg=2 by memory");
  infield_expect(analyze_word(8'hFF), RC_BUSY, "ANALYZE");
  infield_expect(op_word(OP_REPAIR_SOFT), RC_BUSY, "REPAIR SOFT");
  infield_expect(op_word(OP_FUSE_PROGRAM), RC_BUSY, "FUSE PROGRAM");
  infield_expect(op_word(OP_FUSE_LOAD), RC_BUSY, "FUSE LOAD");
  infield_expect(infield_word(8'h01, 64, 1000), RC_BUSY, "INFIELD");
  infield_expect(config_word(REG_UCODE_BASE + 12'(4 * 20), 32'h1), RC_BUSY, "CONFIG of the microcode");
  infield_expect(run_word(run_groups(8'h00, 0, 1)), RC_INVALID, "RUN with no group");
  infield_expect(infield_word(8'hFF, 64, 512), RC_INVALID, "INFIELD below the bound");

  tb_note("infield_busy: the same commands queued back to back, RUN through JTAG");
  env.issue(run_word(run_groups(8'hFF, 0, 1)), cmd, 1);
  env.issue(analyze_word(8'hFF), cmd);
  env.issue(op_word(OP_FUSE_LOAD), cmd);
  env.issue(config_word(REG_UCODE_BASE + 12'(4 * 21), 32'h1), cmd);
  env.drain(40_000, "queued commands");

  tb_note("infield_busy: an APB write to the microcode is refused");
  env.apb.write(REG_UCODE_BASE + 12'(4 * 22), 32'h1, error);
  if (!error) tb_error("APB write to UCODE during INFIELD answered without pslverr");
  env.apb.expect_read(REG_UCODE_BASE + 12'(4 * 22), 32'h0);

  tb_note("infield_busy: STATUS, DIAG and other CONFIG writes work");
  read_status(status);
  if (status.infield !== 1'b1 || status.busy !== 1'b0 || status.opcode != 0)
    tb_error($sformatf("status 0x%08h during INFIELD, expected infield set and no command", status));
  wait_cycles(300);
  command_expect(op_word(OP_STATUS));
  env.diag_and_check(2);
  infield_expect(config_word(REG_BUDGET, 32'd20), RC_OK, "CONFIG of BUDGET");
  env.apb.expect_read(REG_BUDGET, 32'd20, 0, 32'hFF);
  env.apb.expect_read(REG_UCODE_BASE + 12'(4 * 20), {14'h0, 18'(prog[0]) | 18'h20000} | 32'h8000_0000);
  env.apb.expect_read(REG_UCODE_BASE + 12'(4 * 21), 32'h0);
  env.issue(op_word(OP_STATUS), cmd, 1);
  env.drain(40_000, "STATUS through JTAG");

  tb_note("infield_busy: ABORT ends the mode, commands run again");
  infield_stop("after ABORT");
  wait_cycles(300);
  read_status(status);
  if (status.infield !== 1'b0) tb_error($sformatf("status 0x%08h after ABORT keeps infield", status));
  env.run_and_check(run_groups(8'hFF, 2, 1, 0));
  infield_expect(config_word(REG_UCODE_BASE + 12'(4 * 21), {14'h0, 18'(prog[0]) | 18'h20000}), RC_OK,
                 "CONFIG of the microcode after the mode");

  tb_note("infield_busy: commands queued behind INFIELD run once the mode has started");
  env.issue(infield_word(8'hFF, 64, 1000), cmd);
  env.issue(run_word(run_mem(4, 0, 1)), cmd);
  if (cmd.code != RC_BUSY) tb_error("the model does not refuse a RUN queued behind INFIELD");
  env.issue(op_word(OP_REPAIR_SOFT), cmd);
  env.issue(config_word(REG_PAUSE, 32'd900), cmd);
  env.issue(diag_word(9), cmd);
  env.drain(40_000, "commands behind INFIELD");
  env.apb.expect_read(REG_PAUSE, 32'd900, 0, 32'hFF_FFFF);
  infield_wait_periods(4);
  infield_stop("after commands queued behind INFIELD");
  infield_end("infield_busy");
endtask

// -----------------------------------------------------------------------------
// Large build, every group
// -----------------------------------------------------------------------------

task automatic test_infield_large();
  int unsigned shift = $clog2(NUM_GROUPS);
  infield_setup();
  traffic(20);

  tb_note($sformatf("infield_large: %0d groups, window 64, period %0d", NUM_GROUPS,
                    (window_bound(64) + 16) << shift));
  infield_start(8'hFF, 64, (window_bound(64) + 16) << shift);
  infield_wait_periods(8);
  infield_stop("after the large build's windows");
  for (int g = 0; g < NUM_GROUPS; g++)
    for (int c = 0; c < 4; c++)
      if (env.infield.windows[g * COLLARS_PER_GROUP + c] == 0)
        tb_error($sformatf("mem %0d never had a window", g * COLLARS_PER_GROUP + c));
  infield_end("infield_large");
endtask

// -----------------------------------------------------------------------------
// rst_n in a window on a row held by a soft repair (R2-1)
// -----------------------------------------------------------------------------

task automatic test_infield_repair_reset();
  int unsigned mem = 4;
  repair_setup();
  traffic(10);

  tb_note("infield_repair_reset: soft repair of row 3 in mem 4");
  fail_row(mem, 0, 3, 2, 5);
  repair_cycle(run_mem(mem, 0, 0, 'b1));
  expect_port(mem, 1, line_of(0, 3), 0, 0);
  infield_setup();
  traffic(10);
  env.agents[mem].set_mode(FM_IDLE);

  tb_note("infield_repair_reset: rst_n at 16 points of word 3, which the spare row holds");
  for (int offset = 6; offset < 22; offset++) begin
    infield_start(8'h01, 64, 800);
    wait_busy(mem, 100_000);
    while (env.agents[mem].iter == null || env.agents[mem].iter.issued < 3 * env.infield.word_ops + 1)
      @(posedge clk);
    env.collector_on = 0;
    wait_cycles(offset);
    rst_n <= 1'b0;
    wait_cycles(1);
    release_rst_with_access();
    @(posedge clk);
    if (func_busy != '0) tb_error($sformatf("func_busy 0x%0h after rst_n", func_busy));
    env.collector_on = 1;
    while (repair_ready !== 1'b1) @(posedge clk);
    expect_port(mem, 1, line_of(0, 3), 0, 0);
    tb_note($sformatf("infield_repair_reset: rst_n stopped word 3 after operation %0d%s",
                      env.infield.stop_position, env.infield.stop_inverted ? ", word written back" : ""));
    infield_check_contents($sformatf("after rst_n %0d cycles into word 3", offset));
  end
  if (env.infield.stops_inverted == 0) tb_error("no rst_n found word 3 inverted");

  tb_note("infield_repair_reset: functional traffic on the repaired row, then the mode again");
  env.agents[mem].hot_addrs.delete();
  for (int unsigned c = 0; c < 4; c++) env.agents[mem].hot_addrs.push_back(pack_addr(mem, 0, 3, c));
  env.agents[mem].set_mode(FM_RANDOM, 30);
  infield_start(8'hFF, 64, 800);
  infield_wait_periods(20);
  infield_end("infield_repair_reset");
endtask
