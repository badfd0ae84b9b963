// Random in-field mode under functional traffic

localparam int unsigned RANDOM_INFIELD_TARGETS = 3;
localparam int unsigned RANDOM_INFIELD_FAULTS = 6;
localparam longint unsigned RANDOM_INFIELD_REPORT = 25_000;

// Background threads end when these are set
bit random_infield_stop = 0;
bit random_infield_background_stop = 0;

// Memories that can take a fault, and the faulty words
bit          random_infield_target[NUM_MEMS];
int unsigned random_infield_fault_mems[$];
int unsigned random_infield_fault_addrs[$];

// Counts for the progress lines
longint unsigned random_infield_pushed = 0;
longint unsigned random_infield_busy = 0;
longint unsigned random_infield_pauses = 0;
longint unsigned random_infield_aborts = 0;
longint unsigned random_infield_first_accesses = 0;
longint unsigned random_infield_next_report = 0;
int unsigned     random_infield_threads = 0;

// With +verbose every traffic change is printed, and with +watch_mem=M the
// functional port of memory M is printed in every cycle from +watch_from
bit              random_infield_verbose = 0;
int              random_infield_watch_mem = -1;
longint unsigned random_infield_watch_from = 0;

always @(posedge clk) begin
  if (random_infield_watch_mem >= 0 && cycle >= random_infield_watch_from)
    $display("[%0d] mem %0d: func_req %b we %b addr 0x%0h func_busy %b mem_ce %b", cycle,
             random_infield_watch_mem, func_req[random_infield_watch_mem],
             func_we[random_infield_watch_mem], func_addr[random_infield_watch_mem],
             func_busy[random_infield_watch_mem], mem_ce[random_infield_watch_mem]);
end

// Wait, but return early once the round is over
task automatic random_infield_wait(longint unsigned cycles);
  longint unsigned start = cycle;
  while (!random_infield_stop && cycle - start < cycles) @(posedge clk);
endtask

// Wait for a window to open, with no error when none does
task automatic random_infield_wait_window(longint unsigned limit);
  longint unsigned start = cycle;
  while (func_busy == '0 && cycle - start < limit) @(posedge clk);
endtask

function automatic void random_infield_progress(string where);
  if (cycle < random_infield_next_report) return;
  random_infield_next_report = cycle + RANDOM_INFIELD_REPORT;
  tb_note($sformatf("random_infield: %s, %0d commands pushed (%0d BUSY), %0d records checked, %0d EVENT, %0d windows, %0d cycles",
                    where, random_infield_pushed, random_infield_busy, env.records,
                    env.infield.event_records, env.infield.total_windows(), cycle));
endfunction

// Transparent user algorithm: a save read first, every later read of the
// polarity that the word holds, no pause, and a last write of polarity 0
function automatic program_t random_transparent_program();
  program_t prog;
  int unsigned ops[$];
  int unsigned elements = $urandom_range(1, 4);
  bit          holds = 0;
  for (int unsigned e = 0; e < elements; e++) begin
    int unsigned count = $urandom_range(1, 4);
    ops.delete();
    for (int unsigned j = 0; j < count; j++) begin
      if (e == 0 && j == 0) begin
        ops.push_back(($urandom_range(3) == 0) ? R1 : R0);
      end else if ($urandom_range(1) == 0) begin
        holds = 1'($urandom_range(1));
        ops.push_back(holds ? W1 : W0);
      end else begin
        ops.push_back(holds ? R1 : R0);
      end
    end
    if (e == elements - 1 && holds) begin
      if (ops.size() < 4) ops.push_back(W0);
      else ops[3] = W0;
    end
    prog.push_back(element(order_e'($urandom_range(2)), ops, 1'($urandom_range(1)),
                           1'($urandom_range(1)), pattern_e'($urandom_range(3))));
  end
  return prog;
endfunction

// Functional masters: a mode and rate per memory, and hot words next to the
// ones that the next window tests
function automatic void random_infield_hot_words(int unsigned mem);
  int unsigned first = env.infield.progress[mem];
  int unsigned others = $urandom_range(1, 6);
  env.agents[mem].hot_addrs.delete();
  for (int i = 0; i < 3; i++)
    env.agents[mem].hot_addrs.push_back(linear_addr(mem, (first + $urandom_range(8)) % mem_words(mem), 0));
  for (int i = 0; i < others; i++) env.agents[mem].hot_addrs.push_back(random_addr(mem));
endfunction

function automatic void random_infield_traffic_one(int unsigned mem);
  int unsigned pick = $urandom_range(99);
  if (pick < 10) env.agents[mem].set_mode(FM_IDLE);
  else if (pick < 18) env.agents[mem].set_mode(FM_HOLD);
  else if (pick < 33) env.agents[mem].set_mode(FM_BUSY_ONLY, $urandom_range(10, 100));
  else if (pick < 45) env.agents[mem].set_mode(FM_RANDOM, 100);
  else env.agents[mem].set_mode(FM_RANDOM, $urandom_range(1, 95));
  if (random_infield_verbose)
    tb_note($sformatf("random_infield: mem %0d traffic %s at %0d percent", mem,
                      env.agents[mem].mode.name(), env.agents[mem].rate_percent));
endfunction

// Traffic for a RUN, which must never be refused
function automatic void random_infield_run_traffic();
  foreach (env.agents[m]) begin
    if ($urandom_range(3) == 0) env.agents[m].set_mode(FM_BUSY_ONLY, $urandom_range(10, 100));
    else env.agents[m].set_mode(FM_RANDOM, $urandom_range(0, 40));
  end
endfunction

task automatic random_infield_shaker();
  random_infield_threads++;
  while (!random_infield_background_stop) begin
    int unsigned mem = $urandom_range(NUM_MEMS - 1);
    random_infield_traffic_one(mem);
    if ($urandom_range(3) == 0) random_infield_hot_words(mem);
    wait_cycles($urandom_range(20, 400));
    random_infield_progress("mode running");
  end
  random_infield_threads--;
endtask

// Result reader off and on at random
task automatic random_infield_reader();
  random_infield_threads++;
  while (!random_infield_background_stop) begin
    env.collector_on = 1;
    wait_cycles($urandom_range(100, 3000));
    if (random_infield_background_stop) break;
    env.collector_on = 0;
    random_infield_pauses++;
    wait_cycles($urandom_range(50, 4000));
  end
  env.collector_on = 1;
  random_infield_threads--;
endtask

task automatic random_infield_background_end();
  random_infield_background_stop = 1;
  while (random_infield_threads != 0) @(posedge clk);
endtask

// One fault in a word that a coming window of the memory tests
task automatic random_infield_inject();
  int unsigned candidates[$];
  int unsigned mem;
  int unsigned addr;
  int unsigned bit_index;
  word_t       stored;
  for (int unsigned m = 0; m < NUM_MEMS; m++)
    if (random_infield_target[m] && env.infield.group_selected(group_of(m))) candidates.push_back(m);
  if (candidates.size() == 0) return;
  mem       = candidates[$urandom_range(candidates.size() - 1)];
  addr      = linear_addr(mem, (env.infield.progress[mem] +
                                $urandom_range(env.infield.words_per_window - 1)) % mem_words(mem), 0);
  bit_index = $urandom_range(mem_width(mem) - 1);
  @(negedge clk);
  stored = sram_registry[mem].peek(addr);
  if ($urandom_range(1) == 0) begin
    tb_note($sformatf("random_infield: stuck-at %0d in mem %0d word 0x%0h bit %0d", !stored[bit_index],
                      mem, addr, bit_index));
    inject(mem, stuck_at(addr, bit_index, !stored[bit_index]));
  end else begin
    tb_note($sformatf("random_infield: transition fault in mem %0d word 0x%0h bit %0d, %s", mem, addr,
                      bit_index, stored[bit_index] ? "cannot fall" : "cannot rise"));
    inject(mem, transition_fault(addr, bit_index, !stored[bit_index]));
  end
  env.infield.exempt_word(mem, addr);
  random_infield_fault_mems.push_back(mem);
  random_infield_fault_addrs.push_back(addr);
endtask

task automatic random_infield_faults();
  while (!random_infield_stop && random_infield_fault_mems.size() < RANDOM_INFIELD_FAULTS) begin
    random_infield_wait($urandom_range(1000, 12_000));
    if (random_infield_stop || $urandom_range(2) == 0) continue;
    random_infield_inject();
  end
endtask

// A DIAG is predicted only where no stop dropped a fail from the group's log
function automatic bit random_infield_log_known(int unsigned group);
  for (int unsigned c = 0; c < COLLARS_PER_GROUP; c++) begin
    int unsigned m = group * COLLARS_PER_GROUP + c;
    foreach (env.infield.fails[m][i]) if (env.infield.fails[m][i].optional) return 0;
  end
  return 1;
endfunction

function automatic word64_t random_infield_busy_word();
  int unsigned pick = $urandom_range(7);
  int unsigned window = $urandom_range(9, 200);
  case (pick)
    0: return run_word(run_groups($urandom_range(1) ? 8'hFF : $urandom_range(1, 3), $urandom_range(1) ? 0 : 2, 1));
    1: return run_word(run_mem($urandom_range(NUM_MEMS - 1), 2, 1, 0));
    2: return analyze_word(8'hFF);
    3: return op_word(OP_REPAIR_SOFT);
    4: return op_word(OP_FUSE_PROGRAM);
    5: return op_word(OP_FUSE_LOAD);
    6: return infield_word(8'hFF, window, window_bound(window) << $clog2(NUM_GROUPS));
    default: return config_word(REG_UCODE_BASE + 12'(4 * $urandom_range(UCODE_DEPTH - 1)), 32'h1);
  endcase
endfunction

// One random command while the mode runs
task automatic random_infield_command();
  cmd_rec       cmd;
  word64_t      word;
  bit           via_jtag = ($urandom_range(4) == 0);
  int unsigned  pick = $urandom_range(99);
  logic [31:0]  bits;
  bit           error;
  rcode_e       code;

  // Keep room in the command queue while the reader is paused
  if (env.cmd_q.size() >= 4) return;
  if (pick < 25) begin
    word = op_word(OP_STATUS);
  end else if (pick < 55) begin
    word = random_infield_busy_word();
  end else if (pick < 63) begin
    int unsigned mem = $urandom_range(NUM_MEMS - 1);
    if (random_infield_target[mem]) return;
    word = diag_word(mem);
  end else if (pick < 75) begin
    case ($urandom_range(3))
      0: word = config_word(REG_BUDGET, 32'($urandom_range(1, 30)));
      1: word = config_word(REG_PAUSE, 32'($urandom_range(1, 5000)));
      2: word = config_word(REG_WATCHDOG, 32'($urandom_range(64, 4096)));
      default: word = config_word(REG_WEIGHT_BASE + 12'(4 * $urandom_range(NUM_MEMS / 8 - 1)),
                                  {$urandom} | 32'h1111_1111);
    endcase
  end else if (pick < 83) begin
    word = {4'($urandom_range(1) ? 0 : $urandom_range(11, 15)), 60'({$urandom, $urandom})};
  end else if (pick < 91) begin
    int unsigned entry = $urandom_range(UCODE_DEPTH - 1);
    env.apb.write(REG_UCODE_BASE + 12'(4 * entry), {14'h0, 18'($urandom)}, error);
    if (!error) tb_error($sformatf("APB write to UCODE entry %0d during INFIELD answered without pslverr", entry));
    env.apb.expect_read(REG_UCODE_BASE + 12'(4 * entry),
                        env.ucode_written[entry] ? {1'b1, 13'h0, env.ucode[entry]} : 32'h0);
    return;
  end else begin
    env.apb.read_ok(REG_STATUS, bits);
    env.check_status_word(env.infield.status_view(bits), "STATUS register during INFIELD");
    return;
  end
  code = env.infield.busy_filter(word, env.classify(word));
  if (code == RC_BUSY) random_infield_busy++;
  if (code == RC_OK && word[63:60] == OP_RUN)
    tb_error($sformatf("the model lets RUN 0x%016h run during INFIELD", word));
  env.issue(word, cmd, via_jtag);
  random_infield_pushed++;
endtask

task automatic random_infield_commands();
  while (!random_infield_stop) begin
    random_infield_wait($urandom_range(30, 1500));
    if (random_infield_stop) break;
    random_infield_command();
  end
endtask

// Settle the records of a stopped mode, then compare every word
task automatic random_infield_settle(string where);
  env.collector_on = 1;
  env.drain(200_000, where);
  infield_events_settle();
  wait_cycles(3000);
  env.drain(40_000, where);
  env.infield.close_events();
  infield_check_contents(where);
endtask

// ABORT at a random point: inside a window, or at any cycle
task automatic random_infield_abort();
  cmd_rec cmd;
  bit     via_jtag = ($urandom_range(3) == 0);
  if ($urandom_range(1) == 0) begin
    random_infield_wait_window(20 * env.infield.period);
    wait_cycles($urandom_range(60));
  end else begin
    wait_cycles($urandom_range(env.infield.period));
  end
  if (via_jtag) tb_note($sformatf("random_infield: ABORT through JTAG with func_busy 0x%0h", func_busy));
  else tb_note($sformatf("random_infield: ABORT with func_busy 0x%0h", func_busy));
  env.issue(op_word(OP_ABORT), cmd, via_jtag);
  random_infield_aborts++;
  wait_all_idle(STOP_BOUND, "ABORT of INFIELD");
endtask

// rst_n inside a window, with functional requests in the first cycle after it
task automatic random_infield_reset();
  int unsigned low = $urandom_range(2, 6);
  int unsigned chosen[$];
  env.collector_on = 0;
  wait_cycles(20);
  env.apb.lock.get(1);
  env.apb.lock.put(1);
  for (int tries = 0; tries < 20; tries++) begin
    random_infield_wait_window(20 * env.infield.period);
    wait_cycles($urandom_range(40));
    if (func_busy != '0) break;
  end
  tb_note($sformatf("random_infield: rst_n for %0d cycles with func_busy 0x%0h", low, func_busy));
  @(posedge clk);
  rst_n <= 1'b0;
  wait_cycles(low - 1);
  for (int i = 0; i < 3; i++) chosen.push_back($urandom_range(NUM_MEMS - 1));

  @(negedge clk);
  fork
    release_rst_with_access();
    begin
      logic [NUM_MEMS-1:0] served;

      // A request placed at this negedge is driven in the first cycle after
      // the units leave reset
      repeat (RESET_DELAY) @(negedge clk);
      foreach (chosen[i]) env.agents[chosen[i]].scripted = 1;
      repeat (2) @(posedge clk);
      served = func_req & ~func_busy;
      random_infield_first_accesses += $countones(served);
      tb_note($sformatf("random_infield: functional requests 0x%0h in the first cycle after rst_n",
                        served));
    end
  join
  @(posedge clk);
  if (func_busy != '0) tb_error($sformatf("func_busy 0x%0h after rst_n", func_busy));
  while (repair_ready !== 1'b1) @(posedge clk);
  env.collector_on = 1;
endtask

// A RUN after the mode, or nothing. The memories of 4K words are left out,
// because one transparent pass over them takes about 70,000 cycles.
task automatic random_infield_run();
  int unsigned pick = $urandom_range(9);
  int unsigned mem = $urandom_range(NUM_MEMS - 1);
  while (mem_words(mem) > 1024) mem = $urandom_range(NUM_MEMS - 1);
  random_infield_run_traffic();
  if (pick < 5) begin
    tb_note($sformatf("random_infield: RUN mem=%0d alg=2", mem));
    env.run_and_check(run_mem(mem, 2, 1, 0));
  end else if (pick < 7) begin
    tb_note($sformatf("random_infield: RUN mem=%0d alg=0, which rewrites every word", mem));

    // March C leaves its own data, so the functional contents are taken again after it
    env.infield.tracking = 0;
    env.run_and_check(run_mem(mem, 0, 0, 1 << $urandom_range(NUM_BG - 1)));
    @(posedge clk);
    #0.1;
    env.infield.track_contents();
    foreach (random_infield_fault_mems[i])
      env.infield.exempt_word(random_infield_fault_mems[i], random_infield_fault_addrs[i]);
  end else begin
    tb_note("random_infield: no RUN, the next INFIELD follows");
    return;
  end
  infield_check_contents("after the RUN");
endtask

// One INFIELD from its start to its end
task automatic random_infield_round(int unsigned round, bit by_reset);
  program_t    prog;
  int unsigned alg = ALG_TRANSPARENT;
  int unsigned start = 0;
  int unsigned word_ops;
  int unsigned window;
  int unsigned period;
  int unsigned groups;
  longint unsigned mode_cycles;
  int unsigned choice = $urandom_range(3);

  // Algorithm, window and period
  if ($urandom_range(2) == 0) begin
    alg  = ALG_USER;
    prog = random_transparent_program();
    start = $urandom_range(UCODE_DEPTH - prog.size());
    env.load_program(start, prog);
    foreach (prog[i])
      tb_note($sformatf("random_infield: user entry %0d: order %0d col_fast %0d complement %0d pattern %0d, %0d ops 0x%02h",
                        start + i, prog[i].order, prog[i].col_fast, prog[i].complement,
                        prog[i].pattern, prog[i].op_count + 1, prog[i].ops));
  end else begin
    prog = rom_program(ALG_TRANSPARENT);
  end
  word_ops = program_ops(prog);
  case ($urandom_range(9))
    0, 1: window = word_ops;
    2: window = 1023 - $urandom_range(word_ops - 1);
    default: window = $urandom_range(word_ops, 8 * word_ops);
  endcase
  if (window > 1023) window = 1023;
  period = window_bound(window) << $clog2(NUM_GROUPS);
  if ($urandom_range(3) != 0) period += $urandom_range(1, 2 * window_bound(window));
  groups = (choice == 0) ? 8'hFF : $urandom_range(1, (1 << NUM_GROUPS) - 1);
  mode_cycles = $urandom_range(20_000, 60_000);
  if (mode_cycles < 3 * period) mode_cycles = 3 * period;
  tb_note($sformatf("random_infield: round %0d, alg %0d start %0d (%0d ops a word), window %0d, period %0d, groups 0x%02h, %0d cycles, end by %s",
                    round, alg, start, word_ops, window, period, groups, mode_cycles,
                    by_reset ? "rst_n" : "ABORT"));

  // A stop right after the push, before any window
  if (!by_reset && $urandom_range(7) == 0) begin
    cmd_rec cmd;
    env.issue(infield_word(groups, window, period, alg, start), cmd);
    wait_cycles($urandom_range(300));
    tb_note("random_infield: ABORT before the first window");
    env.issue(op_word(OP_ABORT), cmd);
    random_infield_aborts++;
    random_infield_settle("after an early ABORT");
    return;
  end

  foreach (env.agents[m]) begin
    random_infield_traffic_one(m);
    random_infield_hot_words(m);
  end
  if (!by_reset && $urandom_range(2) == 0) begin
    tb_note("random_infield: results read through JTAG");
    env.use_reader(READ_JTAG);
  end
  infield_start(groups, window, period, alg, start);

  // Traffic, reader pauses, commands and faults while the mode runs
  random_infield_stop = 0;
  random_infield_background_stop = 0;
  fork
    random_infield_shaker();
    random_infield_reader();
  join_none
  fork
    random_infield_commands();
    random_infield_faults();
    begin
      wait_cycles(mode_cycles);
      random_infield_stop = 1;
    end
  join
  env.drain(200_000, "commands during INFIELD");

  // End of the mode
  if (by_reset) begin
    random_infield_background_end();
    random_infield_reset();
  end else begin
    random_infield_abort();
    random_infield_background_end();
  end
  random_infield_settle(by_reset ? "after rst_n" : "after ABORT");
  env.use_reader(READ_APB);

  // DIAG of a memory that failed, once the mode has ended
  if (random_infield_fault_mems.size() > 0) begin
    int unsigned mem = random_infield_fault_mems[$urandom_range(random_infield_fault_mems.size() - 1)];
    if (random_infield_log_known(group_of(mem))) env.diag_and_check(mem);
  end
endtask

task automatic test_random_infield();
  int unsigned rounds = $urandom_range(4, 5);
  int unsigned reset_round = $urandom_range(1, rounds - 1);
  status_word_t status;
  random_infield_verbose = $test$plusargs("verbose");
  void'($value$plusargs("watch_mem=%d", random_infield_watch_mem));
  void'($value$plusargs("watch_from=%d", random_infield_watch_from));
  infield_setup();
  env.repair_built = 1;
  fault_allowed = 1;
  foreach (random_infield_target[m]) random_infield_target[m] = 0;
  for (int i = 0; i < RANDOM_INFIELD_TARGETS; i++) begin
    int unsigned m = $urandom_range(NUM_MEMS - 1);
    while (!mem_compare(m)) m = $urandom_range(NUM_MEMS - 1);
    random_infield_target[m] = 1;
  end
  tb_note($sformatf("random_infield: %0d rounds, rst_n ends round %0d", rounds, reset_round));

  for (int unsigned round = 0; round < rounds; round++) begin
    random_infield_round(round, round == reset_round);
    read_status(status);
    env.check_status_word(env.infield.status_view(32'(status)), "STATUS register after the mode");
    if (status.infield !== 1'b0 || status.busy !== 1'b0)
      tb_error($sformatf("status 0x%08h after the mode ended", status));
    random_infield_run();
    random_infield_next_report = 0;
    random_infield_progress($sformatf("round %0d done", round));
  end

  tb_note($sformatf("random_infield: %0d faults, %0d ABORT, %0d reader pauses, %0d first-cycle accesses after rst_n",
                    random_infield_fault_mems.size(), random_infield_aborts, random_infield_pauses,
                    random_infield_first_accesses));
  if (random_infield_first_accesses == 0) tb_error("no functional access in the first cycle after rst_n");
  if (env.infield.total_windows() == 0) tb_error("no window opened");
  if (env.infield.counted_windows == 0) tb_error("no window ran to its end with its words counted");
  infield_end("random_infield");
endtask
