// Pause lengths at the memory port and back-to-back JTAG pushes

// Record the test operations of one memory, by cycle, until its func_busy falls
task automatic record_job(int unsigned mem, output longint unsigned ops[$],
                          output longint unsigned fall);
  ops.delete();
  wait_busy(mem);
  while (func_busy[mem] === 1'b1) begin
    @(negedge clk);
    if (func_busy[mem] === 1'b1 && mem_ce[mem] === 1'b1) ops.push_back(cycle);
  end
  fall = cycle;
endtask

// Idle gaps between test operations, and the cycles from the last one to the exit
function automatic void port_gaps(longint unsigned ops[$], longint unsigned fall,
                                  output int unsigned gaps[$], output int unsigned tail);
  gaps.delete();
  for (int i = 1; i < ops.size(); i++)
    if (ops[i] - ops[i-1] > 1) gaps.push_back(int'(ops[i] - ops[i-1] - 1));
  tail = (ops.size() > 0) ? int'(fall - ops[$]) : 0;
endfunction

// Gaps that the model expects for one job
function automatic void model_gaps(int unsigned mem, program_t prog, int unsigned bgs[$],
                                   int unsigned pause, output int unsigned gaps[$],
                                   output int unsigned tail_pause);
  march_iter iter = new(mem, prog, bgs, pause);
  march_op_t op;
  gaps.delete();
  while (iter.next(op)) if (op.idle_before != 0 && iter.issued > 1) gaps.push_back(op.idle_before);
  tail_pause = 0;
  for (int i = prog.size() - 1; i >= 0 && prog[i].pause; i--) tail_pause += pause_cycles(pause);
endfunction

function automatic string list_text(int unsigned values[$]);
  string text = "";
  foreach (values[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", values[i])};
  return text;
endfunction

// Run one user algorithm on one memory and return its gaps and exit time
task automatic pause_job(int unsigned mem, int unsigned start, int unsigned pause,
                         output int unsigned gaps[$], output int unsigned tail);
  longint unsigned ops[$];
  longint unsigned fall;
  fork
    record_job(mem, ops, fall);
    env.run_and_check(run_mem(mem, 3, 0, 'b11, 0, pause, start), 200_000);
  join
  port_gaps(ops, fall, gaps, tail);
endtask

task automatic test_pause_length();
  program_t middle;
  program_t ends;
  program_t base;
  int unsigned mems[2] = '{5, 14};
  int unsigned bgs[$] = '{0, 1};
  env.collector_on = 1;
  traffic(0);

  // A pause in the middle, two in a row, and one that ends the algorithm
  middle.push_back(element(ORD_UP, '{W0}));
  middle.push_back(pause_element());
  middle.push_back(element(ORD_UP, '{R0, W1}));
  middle.push_back(pause_element());
  middle.push_back(pause_element());
  middle.push_back(element(ORD_DOWN, '{R1, W0}));
  middle.push_back(element(ORD_UP, '{W1}));
  middle.push_back(pause_element());

  // A pause that starts the algorithm, and two that end it
  ends.push_back(pause_element());
  ends.push_back(element(ORD_UP, '{W1}));
  ends.push_back(element(ORD_UP, '{R1, W0}));
  ends.push_back(pause_element());
  ends.push_back(element(ORD_DOWN, '{W1}));
  ends.push_back(pause_element());
  ends.push_back(pause_element());

  // The exit of an algorithm without a closing pause is the reference for the others
  base.push_back(element(ORD_UP, '{W0}));
  base.push_back(element(ORD_UP, '{R0, W1}));
  base.push_back(element(ORD_DOWN, '{R1, W0}));
  base.push_back(element(ORD_UP, '{W1}));

  tb_note("pause_length: load three user algorithms");
  env.load_program(0, middle);
  env.load_program(10, ends);
  env.load_program(20, base);

  foreach (mems[k]) begin
    int unsigned mem = mems[k];
    int unsigned gaps[$];
    int unsigned base_tail;
    pause_job(mem, 20, 3, gaps, base_tail);
    if (gaps.size() != 0) tb_error($sformatf("mem %0d: gaps %s without a pause", mem, list_text(gaps)));
    tb_note($sformatf("pause_length: mem %0d, latency %0d, exit %0d cycles after the last operation without a closing pause",
                      mem, mem_latency(mem), base_tail));

    for (int unsigned pause = 0; pause < 4; pause++) begin
      // A zero pause field takes the PAUSE register, so write it for a length of 0
      if (pause == 0) command_expect(config_word(REG_PAUSE, 32'h0));
      for (int p = 0; p < 2; p++) begin
        program_t prog = (p == 0) ? middle : ends;
        int unsigned seen[$];
        int unsigned expected[$];
        int unsigned tail;
        int unsigned tail_pause;
        pause_job(mem, (p == 0) ? 0 : 10, pause, seen, tail);
        model_gaps(mem, prog, bgs, pause, expected, tail_pause);
        tb_note($sformatf("pause_length: mem %0d pause %0d %s: gaps %s, expected %s, exit %0d cycles later than without, expected %0d",
                          mem, pause, (p == 0) ? "middle" : "ends", list_text(seen),
                          list_text(expected), int'(tail) - int'(base_tail), tail_pause));
        if (seen != expected)
          tb_error($sformatf("mem %0d pause %0d: gaps at the memory port %s, expected %s", mem,
                             pause, list_text(seen), list_text(expected)));
        if (int'(tail) - int'(base_tail) != int'(tail_pause))
          tb_error($sformatf("mem %0d pause %0d: closing pauses lasted %0d cycles, expected %0d",
                             mem, pause, int'(tail) - int'(base_tail), tail_pause));
      end
      if (pause == 0) command_expect(config_word(REG_PAUSE, 32'(DEFAULT_PAUSE)));
    end
  end

  tb_note("pause_length: rst_n clears the microcode, so a user algorithm is invalid after it");
  env.collector_on = 0;
  wait_cycles(20);
  pulse_rst(4);
  while (repair_ready !== 1'b1) @(posedge clk);
  env.collector_on = 1;
  for (int e = 0; e < 8; e++) env.apb.expect_read(REG_UCODE_BASE + 12'(4 * e), 32'h0);
  command_expect(run_word(run_mem(5, 3, 0, 'b1)));
  command_expect(infield_word(8'h01, 9, 2_000_000, 3, 10));
  finish("pause_length");
endtask

// TCK cycles that a push keeps the crossing busy at most, as the
// specification's host notes give it
localparam int unsigned CROSSING_BUSY = 6;

// Count the TCK cycles from each JTAG push until the crossing can take the
// next one, sampled at the falling edge after each rising edge
bit          crossing_watch;
int unsigned crossing_busy_most;
int unsigned crossing_pushes;

task automatic watch_crossing();
  logic last_id;
  int unsigned edges;
  bit open;
  crossing_busy_most = 0;
  crossing_pushes = 0;
  open = 0;
  edges = 0;
  @(negedge jtag.tck);
  last_id = dut.u_host.u_cdc.cmd_id;
  while (crossing_watch) begin
    @(negedge jtag.tck);
    edges++;
    if (dut.u_host.u_cdc.cmd_id !== last_id) begin
      open = 1;
      edges = 0;
      crossing_pushes++;
    end else if (open && dut.u_host.u_cdc.cmd_idle) begin
      open = 0;
      if (edges + 1 > crossing_busy_most) crossing_busy_most = edges + 1;
    end
    last_id = dut.u_host.u_cdc.cmd_id;
  end
endtask

// Shift words into CMD by the shortest TAP path, with every Update-DR followed
// at once by the Select-DR of the next scan. The last bits of each word are
// shifted, so a scan shorter than 64 bits fills the opcode.
task automatic push_back_to_back(word64_t words[$], int unsigned bits);
  logic tdo;
  env.jtag.lock.get(1);
  env.jtag.select(IR_CMD);
  env.jtag.step(1'b1);
  foreach (words[i]) begin
    if (i > 0) env.jtag.step(1'b1);

    // Expect each command before its scan, as its record can come back quickly
    void'(env.expect_command(words[i]));
    env.jtag.step(1'b0);
    env.jtag.step(1'b0);
    for (int unsigned b = 0; b < bits; b++)
      env.jtag.tick(b == bits - 1, words[i][64-bits+b], tdo);
    env.jtag.step(1'b1);
  end
  env.jtag.step(1'b0);
  env.jtag.lock.put(1);
endtask

// Push one batch at a given TCK and check that every push was taken
task automatic jtag_batch(string what, real mhz, word64_t words[$], int unsigned bits);
  logic [1:0] flags;
  status_word_t status;
  longint unsigned start = cycle;
  int unsigned updates = env.jtag.updates;

  // Start at a random phase of clk
  #($urandom_range(1876) * 1ps);
  env.jtag.set_mhz(mhz);
  crossing_watch = 1;
  fork
    watch_crossing();
  join_none
  push_back_to_back(words, bits);
  env.jtag.idle(4);
  crossing_watch = 0;
  env.jtag.idle(2);
  tb_note($sformatf("jtag_back_to_back: %s, %0d pushes %0d TCK cycles apart at %0.1f MHz, crossing busy for at most %0d TCK cycles, %0d clk cycles",
                    what, words.size(), bits + 4, mhz, crossing_busy_most, cycle - start));
  if (env.jtag.updates - updates != words.size())
    tb_error($sformatf("%s: %0d Update-DR states for %0d words", what, env.jtag.updates - updates,
                       words.size()));
  if (crossing_pushes != words.size())
    tb_error($sformatf("%s: the crossing took %0d of %0d pushes", what, crossing_pushes,
                       words.size()));
  if (crossing_busy_most > CROSSING_BUSY)
    tb_error($sformatf("%s: crossing busy for %0d TCK cycles after a push, at most %0d expected",
                       what, crossing_busy_most, CROSSING_BUSY));

  // The last push reads as accepted, and no push was refused
  void'(env.expect_command(op_word(OP_STATUS)));
  env.jtag.push(op_word(OP_STATUS), flags, 4);
  if (flags !== 2'b01)
    tb_error($sformatf("%s: flags %b after the batch, expected accepted and no overflow", what,
                       flags));
  read_status(status);
  if (status.jtag_overflow) tb_error($sformatf("%s: jtag_overflow set", what));
  env.jtag.set_mhz(50.0);
endtask

// Leave the TAP in Update-DR with a CONFIG word shifted into CMD, reset clk alone,
// and raise tck half a clk cycle after the given number of clk edges from
// the edge that releases rst_n. The clk domain leaves reset at the first edge
// after the first edge that samples rst_n high, two edges after the release.
// A push whose edge comes before the end of the clk cycle after that is
// refused, and a later one is taken.
task automatic push_around_reset(int offset);
  logic tdo;
  logic [1:0] flags;
  string where;
  bit taken = offset >= int'(RESET_DELAY) + 1;
  word64_t word = config_word(REG_PAUSE, 32'(7000 + 10 + offset));
  env.collector_on = 0;
  wait_cycles(20);
  env.jtag.lock.get(1);
  env.jtag.select(IR_CMD);
  env.jtag.step(1'b1);
  env.jtag.step(1'b0);
  env.jtag.step(1'b0);
  for (int unsigned b = 0; b < 64; b++) env.jtag.tick(b == 63, word[b], tdo);
  env.jtag.step(1'b1);

  // Reset clk alone while the TAP waits in Update-DR
  @(posedge clk);
  rst_n <= 1'b0;
  wait_cycles(4);
  if (offset < 0) begin
    #((ClkHalf * 2) * (-offset) - ClkHalf);
    env.jtag.half_period = 0.1;
    env.jtag.tick(1'b0, 1'b0, tdo);
    env.jtag.half_period = 10.0;
    wait_cycles(-offset);
  end
  @(posedge clk);
  rst_n <= 1'b1;
  env.reset_shadows();
  if (offset >= 0) begin
    #((ClkHalf * 2) * offset + ClkHalf - 0.1);
    env.jtag.half_period = 0.1;
    if (taken) void'(env.expect_command(word));
    env.jtag.tick(1'b0, 1'b0, tdo);
    env.jtag.half_period = 10.0;
  end
  env.jtag.lock.put(1);
  env.jtag.idle(8);
  while (repair_ready !== 1'b1) @(posedge clk);
  env.collector_on = 1;

  // The next capture of CMD tells whether the push was taken
  void'(env.expect_command(op_word(OP_STATUS)));
  env.jtag.push(op_word(OP_STATUS), flags, 4);
  where = (offset < 0) ? "during rst_n" :
      $sformatf("%0d.5 clk cycles after the edge that releases rst_n", offset);
  tb_note($sformatf("jtag_back_to_back: push edge %s, flags %b", where, flags));
  if (flags !== {1'b0, taken})
    tb_error($sformatf("push edge %s: flags %b, expected %b", where, flags, {1'b0, taken}));
  env.drain(20_000, "CONFIG around rst_n");
  env.apb.expect_read(REG_PAUSE, taken ? 32'(7000 + 10 + offset) : 32'(DEFAULT_PAUSE), 0,
                      32'hFF_FFFF);
endtask

task automatic test_jtag_back_to_back();
  word64_t words[$];
  word64_t statuses[$];
  int unsigned mems[3] = '{5, 9, 14};
  int reset_offsets[8] = '{-3, 0, 1, 2, 3, 4, 5, 7};
  env.collector_on = 1;
  traffic(10);

  // Commands that each leave a trace: RUN results, register values, STATUS records
  for (int i = 0; i < 12; i++) begin
    case (i % 4)
      0: words.push_back(run_word(run_mem(mems[i/4], 0, 0, 'b1)));
      1: words.push_back(config_word(REG_PAUSE, 32'(5000 + i)));
      2: words.push_back(op_word(OP_STATUS));
      default: words.push_back(config_word(REG_WATCHDOG, 32'(40000 + i)));
    endcase
  end
  for (int i = 0; i < 12; i++) statuses.push_back(op_word(OP_STATUS));

  tb_note("jtag_back_to_back: full 64-bit scans of CMD at 50 MHz");
  for (int round = 0; round < 3; round++) begin
    jtag_batch("64-bit scans", 50.0, words, 64);
    env.drain(100_000, "back-to-back JTAG commands");
    env.check_results();
    env.apb.expect_read(REG_PAUSE, 32'(5000 + 9), 0, 32'hFF_FFFF);
    env.apb.expect_read(REG_WATCHDOG, 32'(40000 + 11), 0, 32'hFF_FFFF);
  end

  // Push STATUS with 4-bit scans, which fill only the opcode, so that the
  // pushes come at the minimum spacing
  tb_note("jtag_back_to_back: 4-bit scans of STATUS, eight TCK cycles apart");
  for (int round = 0; round < 3; round++) begin
    jtag_batch("4-bit scans at 50 MHz", 50.0, statuses, 4);
    env.drain(20_000, "STATUS pushed every eight TCK cycles");
  end
  for (int round = 0; round < 3; round++) begin
    jtag_batch("4-bit scans at 62.5 MHz", 62.5, statuses, 4);
    env.drain(20_000, "STATUS pushed every eight TCK cycles");
  end

  command_expect(config_word(REG_PAUSE, 32'(DEFAULT_PAUSE)));
  command_expect(config_word(REG_WATCHDOG, 32'd65535));
  traffic(0);

  tb_note("jtag_back_to_back: push edges around the end of rst_n");
  foreach (reset_offsets[i]) push_around_reset(reset_offsets[i]);
  finish("jtag_back_to_back");
endtask
