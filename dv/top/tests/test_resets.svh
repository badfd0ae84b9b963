// Each reset alone in mid-traffic

// Release rst_n and start an APB read and a functional access in the first
// cycle after it
task automatic release_rst_with_access();
  logic [31:0] data;
  bit error;
  bit done;
  @(posedge clk);
  rst_n <= 1'b1;
  env.reset_shadows();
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
  env.lose_commands();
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
    env.lose_commands();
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
    env.lose_commands();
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
