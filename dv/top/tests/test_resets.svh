// Each reset alone in mid-traffic

// Release rst_n and start an APB read in the first cycle after the units
// leave reset
task automatic release_rst_with_access();
  logic [31:0] data;
  bit error;
  bit done;
  @(posedge clk);
  rst_n <= 1'b1;
  env.reset_shadows();
  repeat (RESET_DELAY) @(posedge clk);
  env.apb.transfer(0, REG_ID, 32'h0, 4'h0, data, error, done, 1);
  if (!done || error || data !== ID_VALUE)
    tb_error($sformatf("first APB read after rst_n: done %0d error %0d data 0x%08h", done, error, data));
endtask

task automatic test_reset_clk();
  cmd_rec cmd;
  logic [1:0] flags;
  logic [63:0] rec;
  logic [31:0] data;
  bit error;
  bit done;
  env.collector_on = 1;
  traffic(20);
  env.set_budget(9);

  tb_note("reset_clk: rst_n for 3000 cycles in the middle of a RUN");
  env.issue_run(run_groups(8'hFF, 0, 0, 'b11), cmd);
  wait_any_busy();
  wait_cycles(2000 + $urandom_range(4000));
  env.collector_on = 0;
  wait_cycles(20);
  env.agents[0].set_mode(FM_HOLD);
  @(posedge clk);
  rst_n <= 1'b0;
  fork
    begin
      // A JTAG push while clk is in reset is dropped
      env.jtag.push(op_word(OP_STATUS), flags, 4);
      env.jtag.read_result(rec);
      if (rec !== 64'h0) tb_error($sformatf("RESULT capture during rst_n gave 0x%016h", rec));
    end
    begin
      wait_cycles(5);
      env.apb.wait_limit = 40;
      env.apb.transfer(0, REG_ID, 32'h0, 4'h0, data, error, done);
      env.apb.wait_limit = 64;
      if (done) tb_error("APB transfer completed during rst_n");
    end
  join
  wait_cycles(10);
  release_rst_with_access();
  @(posedge clk);
  if (func_busy != '0) tb_error($sformatf("func_busy 0x%0h after rst_n", func_busy));
  env.agents[0].set_mode(FM_RANDOM, 20);

  tb_note("reset_clk: state after rst_n");
  env.apb.expect_read(REG_RES_HI, 32'h0, 1);

  // The repair unit rebuilds its image from the chain before repair_ready rises
  while (repair_ready !== 1'b1) @(posedge clk);
  expect_idle_status("status after rst_n");
  env.apb.expect_read(REG_BUDGET, 32'd24, 0, 32'hFF);
  env.check_results();
  void'(env.expect_command(op_word(OP_STATUS)));
  env.jtag.push(op_word(OP_STATUS), flags, 0);
  if (flags[0] !== 1'b0) tb_error("JTAG push during rst_n reported as accepted");
  env.collector_on = 1;
  env.drain(5000, "STATUS after rst_n");

  tb_note("reset_clk: short rst_n pulses at random points");
  for (int i = 0; i < 4; i++) begin
    env.issue_run(run_groups(8'hFF, 0, 0, 1 << i), cmd);
    wait_any_busy();
    wait_cycles($urandom_range(3000));
    env.collector_on = 0;
    wait_cycles(20);
    @(posedge clk);
    rst_n <= 1'b0;
    begin
      int unsigned low = 2 + $urandom_range(3);
      tb_note($sformatf("reset_clk: rst_n low for %0d cycles", low));
      wait_cycles(low - 1);
    end
    release_rst_with_access();
    env.collector_on = 1;
    while (repair_ready !== 1'b1) @(posedge clk);
    expect_idle_status("status after a short rst_n");
  end

  tb_note("reset_clk: a RUN after the resets");
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b1));
  traffic(0);
  finish("reset_clk");
endtask

task automatic test_reset_tap();
  cmd_rec run_cmd;
  logic [31:0] code;
  logic tdo;
  env.collector_on = 1;
  traffic(20);

  tb_note("reset_tap: a RUN keeps running while the TAP is reset");
  env.issue_run(run_groups(8'hFF, 0, 0, 'b11), run_cmd);
  wait_any_busy();

  for (int i = 0; i < 6; i++) begin
    int unsigned bits = 5 + $urandom_range(50);
    tb_note($sformatf("reset_tap: %s", i % 2 == 0 ? $sformatf("trst_n after %0d bits of a command scan", bits) :
                      "TMS reset in the middle of an instruction scan"));
    env.jtag.lock.get(1);
    env.jtag.select(IR_CMD);
    if (i % 2 == 0) begin
      env.jtag.step(1'b1);
      env.jtag.step(1'b0);
      env.jtag.step(1'b0);
      for (int b = 0; b < bits; b++) env.jtag.tick(1'b0, 1'($urandom_range(1)), tdo);
      jtag.trst_n = 1'b0;
      repeat (2) env.jtag.step(1'b0);
      jtag.trst_n = 1'b1;
    end else begin
      // Five TCKs with TMS high from Shift-IR never pass Update-DR
      env.jtag.step(1'b1);
      env.jtag.step(1'b1);
      env.jtag.step(1'b0);
      env.jtag.step(1'b0);
      env.jtag.tick(1'b0, 1'b1, tdo);
      repeat (5) env.jtag.step(1'b1);
      if (env.jtag.state != TAP_RESET) tb_error("JTAG host did not reach Test-Logic-Reset");
    end
    env.jtag.lock.put(1);

    // The first TCK after the reset starts an IDCODE read
    env.jtag.read_idcode(code);
    if (code !== IDCODE_VALUE) tb_error($sformatf("IDCODE 0x%08h right after a TAP reset", code));
  end

  tb_note("reset_tap: trst_n while a STATUS push crosses to clk");
  for (int delay = 0; delay < 6; delay++) begin
    logic [1:0] flags;
    longint unsigned records_before = env.status_records.size();
    env.status_pending++;
    env.jtag.push(op_word(OP_STATUS), flags, delay);
    env.jtag.trst(2);
    wait_cycles(400);
    if (env.status_pending > 0) begin
      tb_note($sformatf("reset_tap: push %0d lost by the TAP reset", delay));
      env.status_pending--;
    end
    if (env.status_records.size() > records_before + 1) tb_error("one push gave two STATUS records");
  end

  env.drain(2_000_000, "RUN across TAP resets");
  env.check_results();
  traffic(0);
  finish("reset_tap");
endtask

// TCK stopped with the TAP in a random state, then rst_n: nothing may be pushed
task automatic test_tck_stopped();
  logic tdo;
  status_word_t status;
  env.collector_on = 1;
  traffic(10);
  for (int trial = 0; trial < 24; trial++) begin
    int unsigned steps = 3 + $urandom_range(40);
    env.jtag.lock.get(1);
    env.jtag.select(IR_CMD);
    for (int s = 0; s < steps; s++) begin
      bit tms = $urandom_range(1);
      if (tap_next(env.jtag.state, tms) == TAP_UPDATE_DR) tms = !tms;
      if (tap_next(env.jtag.state, tms) == TAP_UPDATE_DR) tms = !tms;
      env.jtag.tick(tms, 1'($urandom_range(1)), tdo);
    end
    env.jtag.ir_known = 0;
    env.jtag.lock.put(1);
    tb_note($sformatf("tck_stopped: trial %0d stopped in TAP state %s", trial, env.jtag.state.name()));

    // TCK stays low from here
    wait_cycles(20 + $urandom_range(200));
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(2 + $urandom_range(30));
    @(posedge clk);
    rst_n <= 1'b1;
    env.reset_shadows();
    wait_cycles(300);
    read_status(status);
    if (status.cmd_level != 0 || status.busy || status.res_level != 0)
      tb_error($sformatf("after rst_n with TCK stopped: status 0x%08h", status));
    env.expect_quiet(50);

    // Walk on without passing Update-DR, then leave through Test-Logic-Reset
    env.jtag.lock.get(1);
    for (int s = 0; s < 10; s++) begin
      bit tms = $urandom_range(1);
      if (tap_next(env.jtag.state, tms) == TAP_UPDATE_DR) tms = !tms;
      if (tap_next(env.jtag.state, tms) == TAP_UPDATE_DR) tms = !tms;
      env.jtag.tick(tms, 1'($urandom_range(1)), tdo);
    end
    env.jtag.lock.put(1);
    // Every way out of the DR column passes Update-DR, so leave by trst_n
    env.jtag.trst(2);
    env.jtag.tms_reset();
    wait_cycles(300);
    env.expect_quiet(50);
  end
  env.run_and_check(run_mem(5, 0, 0, 'b1));
  traffic(0);
  finish("tck_stopped");
endtask

// -----------------------------------------------------------------------------
// JTAG tester rules broken: a TAP that powers up without trst_n, and pushes
// closer than eight TCK cycles
// -----------------------------------------------------------------------------

typedef enum int {
  EDGE_IN_RESET,
  EDGE_IN_LOAD,
  EDGE_AFTER_LOAD
} power_up_edge_e;

// Such a TAP can start in Update-DR with CMD selected, and its first rising
// TCK edge then pushes whatever CMD holds. No port sets the TAP's power-up
// state, so the word is shifted into CMD and TCK stopped in Update-DR before
// por_n falls, and trst_n stays high through the power-up.
task automatic tap_power_up_push(word64_t word, power_up_edge_e at);
  logic tdo;
  logic [1:0] flags;
  bit taken = (at != EDGE_IN_RESET);
  bit in_load = 0;
  rcode_e code = env.classify(word);
  tb_note($sformatf("jtag_rules: 0x%016h, first TCK edge %s, %s", word, at.name(),
                    taken ? $sformatf("queued as %s", code_name(code)) : "refused"));

  // Stop TCK in Update-DR with the word in CMD
  env.drain(100_000, "commands before power-down");
  env.collector_on = 0;
  traffic(0);
  wait_cycles(20);
  env.jtag.lock.get(1);
  env.jtag.select(IR_CMD);
  env.jtag.step(1'b1);
  env.jtag.step(1'b0);
  env.jtag.step(1'b0);
  for (int unsigned b = 0; b < 64; b++) env.jtag.tick(b == 63, word[b], tdo);
  env.jtag.step(1'b1);
  if (env.jtag.state != TAP_UPDATE_DR) tb_error("JTAG host is not in Update-DR");

  // Power up and give the TAP its first edge half a clk cycle after an edge
  env.lose_commands();
  fork
    power_on(1);
    begin
      wait_cycles(1);
      case (at)
        EDGE_IN_RESET: wait_cycles(5);
        EDGE_IN_LOAD: begin
          while (rst_n !== 1'b1) @(posedge clk);
          wait_cycles(20);
        end
        default: begin
          while (!env.armed) @(posedge clk);
          wait_cycles(20);
        end
      endcase
      in_load = (!units_in_reset && repair_ready !== 1'b1);
      if (at == EDGE_IN_RESET && !units_in_reset) tb_error("testbench: TCK edge placed outside the reset");
      if (at == EDGE_IN_LOAD && !in_load) tb_error("testbench: TCK edge placed outside the fuse load");
      #(ClkHalf - 0.1);
      env.jtag.half_period = 0.1;
      if (taken) void'(env.expect_command(word));
      env.jtag.tick(1'b0, 1'b0, tdo);
      env.jtag.half_period = 10.0;
    end
  join
  env.jtag.lock.put(1);
  env.jtag.idle(8);
  env.collector_on = 1;

  // The next capture of CMD tells whether the push was taken
  void'(env.expect_command(op_word(OP_STATUS)));
  env.jtag.push(op_word(OP_STATUS), flags, 4);
  if (flags !== {1'b0, taken})
    tb_error($sformatf("push at power-up (%s): flags %b, expected %b", at.name(), flags, {1'b0, taken}));
  env.drain(2_000_000, "the word pushed at power-up");
  env.check_results();
endtask

// Keep every memory word, to compare after a power-up that runs no test
task automatic contents_take(ref word_t words[NUM_MEMS][$]);
  foreach (words[m]) begin
    words[m].delete();
    for (int unsigned i = 0; i < mem_words(m); i++)
      words[m].push_back(sram_registry[m].peek(linear_addr(m, i, 0)));
  end
endtask

task automatic contents_compare(ref word_t words[NUM_MEMS][$], input string where);
  int unsigned changed = 0;
  foreach (words[m])
    for (int unsigned i = 0; i < mem_words(m); i++)
      if (sram_registry[m].peek(linear_addr(m, i, 0)) !== words[m][i]) begin
        if (changed < 4)
          tb_error($sformatf("%s: mem %0d word %0d changed", where, m, i));
        changed++;
      end
  if (changed > 0) tb_error($sformatf("%s: %0d words changed", where, changed));
endtask

// A whole scan of a CONFIG word into CMD, then at once a scan of the given
// bits, so that the second Update-DR comes bits + 4 TCK cycles after the
// first. The second word is the shifted bits over the captured flags, so it
// is STATUS, with a flag bit set when the scan is shorter than three bits.
// It may be dropped, and must then read as not accepted and give no record.
task automatic close_push(int unsigned bits, real mhz, logic [31:0] pause, inout int unsigned dropped);
  logic tdo;
  logic [1:0] flags;
  word64_t first = config_word(REG_PAUSE, pause);
  word64_t rec;
  int unsigned configs = 0;
  int unsigned statuses = 0;
  int unsigned invalids = 0;
  bit taken;

  env.collector_on = 0;
  #($urandom_range(1876) * 1ps);
  env.jtag.set_mhz(mhz);
  env.jtag.lock.get(1);
  env.jtag.select(IR_CMD);
  repeat (10) env.jtag.step(1'b0);
  env.jtag.step(1'b1);
  env.jtag.step(1'b0);
  env.jtag.step(1'b0);
  for (int unsigned b = 0; b < 64; b++) env.jtag.tick(b == 63, first[b], tdo);
  env.jtag.step(1'b1);

  // Second scan straight from Update-DR, opcode bits last
  env.jtag.step(1'b1);
  env.jtag.step(1'b0);
  env.jtag.step(1'b0);
  for (int unsigned b = 0; b < bits; b++) env.jtag.tick(b == bits - 1, b == bits - 1, tdo);
  env.jtag.step(1'b1);
  env.jtag.step(1'b0);
  repeat (12) env.jtag.step(1'b0);
  env.jtag.lock.put(1);
  env.jtag.set_mhz(50.0);

  // The next capture of CMD tells whether the second push was taken
  env.jtag.push(op_word(OP_STATUS), flags, 4);
  wait_cycles(2000);
  forever begin
    env.fetch(rec);
    if (rec_kind(rec) == REC_EMPTY) break;
    if (rec == completion(OP_CONFIG, RC_OK)) configs++;
    else if (rec_kind(rec) == REC_COMPLETION && rec_opcode(rec) == OP_STATUS && rec_code(rec) == RC_OK) begin
      statuses++;
      env.check_status_word(rec[51:20], "STATUS record");
    end else if (rec == completion(OP_STATUS, RC_INVALID)) invalids++;
    else tb_error($sformatf("close_push: unexpected record %s", rec_text(rec)));
  end
  taken = flags[0];
  tb_note($sformatf("jtag_rules: pushes %0d TCK cycles apart at %0.1f MHz: second push %s, records: %0d CONFIG, %0d STATUS, %0d INVALID",
                    bits + 4, mhz, taken ? "taken" : "dropped", configs, statuses, invalids));
  if (!taken) dropped++;
  if (flags[1] !== 1'b0) tb_error("close_push: jtag_overflow set");
  if (configs != 1) tb_error($sformatf("close_push: %0d CONFIG completions for the first push", configs));
  if (statuses + invalids != 1 + int'(taken))
    tb_error($sformatf("close_push: second push read as %s, but %0d STATUS and %0d INVALID records came",
                       taken ? "taken" : "dropped", statuses, invalids));
  env.apb.expect_read(REG_PAUSE, pause, 0, 32'hFF_FFFF);
  env.pause_reg = pause;
  env.collector_on = 1;
endtask

task automatic test_jtag_rules();
  word_t contents[NUM_MEMS][$];
  word64_t word;
  int unsigned dropped = 0;
  real rates[2] = '{50.0, 66.0};
  env.collector_on = 1;
  foreach (env.agents[m]) begin
    sram_registry[m].fill({$urandom, $urandom});
    env.agents[m].forget();
    env.agents[m].sync_reference();
  end

  tb_note("jtag_rules: pushes closer than eight TCK cycles");
  traffic(10);
  foreach (rates[r])
    for (int unsigned bits = 1; bits <= 3; bits++)
      for (int i = 0; i < 3; i++) close_push(bits, rates[r], 32'(6000 + 100 * r + 10 * bits + i), dropped);
  tb_note($sformatf("jtag_rules: %0d of 18 second pushes dropped", dropped));
  command_expect(config_word(REG_PAUSE, 32'(DEFAULT_PAUSE)));

  // Let the last functional writes land before the contents are taken
  traffic(0);
  wait_cycles(20);

  tb_note("jtag_rules: random words, refused in reset and checked after it");
  for (int i = 0; i < 6; i++) begin
    power_up_edge_e at = power_up_edge_e'(i % 3);
    word = {$urandom, $urandom};
    if (i >= 3) word[63:60] = 4'(OP_RUN);
    if (env.classify(word) != RC_INVALID) word[63:60] = 4'h0;
    contents_take(contents);
    tap_power_up_push(word, at);
    contents_compare(contents, $sformatf("after the power-up push of 0x%016h", word));
  end

  tb_note("jtag_rules: words that form valid commands run like them");
  tap_power_up_push(config_word(REG_PAUSE, 32'd4321), EDGE_IN_LOAD);
  env.apb.expect_read(REG_PAUSE, 32'd4321, 0, 32'hFF_FFFF);
  tap_power_up_push(run_word(run_mem(5, 0, 0, 'b1)), EDGE_IN_LOAD);
  tap_power_up_push(run_word(run_mem(9, 1, 0, 'b10, 0, 100)), EDGE_AFTER_LOAD);

  tb_note("jtag_rules: a RUN through JTAG and one through APB after the last power-up");
  traffic(10);
  env.run_and_check(run_mem(14, 0, 0, 'b1), 200_000, 1);
  env.run_and_check(run_mem(3, 0, 0, 'b100));
  traffic(0);
  wait_cycles(20);
  expect_idle_status("at the end");
  finish("jtag_rules");
endtask
