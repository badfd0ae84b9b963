// ABORT in every phase of a command

task automatic test_abort();
  cmd_rec cmd;
  env.collector_on = 1;
  traffic(15);

  tb_note("abort: ABORT in mid-RUN with three commands queued behind it");
  env.issue_run(run_groups(8'hFF, 0, 1, 0), cmd);
  wait_any_busy();
  wait_cycles(3000);
  env.issue_run(run_mem(5, 0, 0, 'b1), cmd);
  env.issue(diag_word(3), cmd);
  env.issue(config_word(REG_PAUSE, 32'd77), cmd);
  env.issue(op_word(OP_ABORT), cmd);
  wait_all_idle(256, "ABORT");
  env.drain(20_000, "ABORT");
  env.check_results();
  env.apb.expect_read(REG_PAUSE, 32'(env.pause_reg), 0, 32'hFF_FFFF);

  tb_note("abort: RUN again after ABORT");
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b1));
  env.diag_and_check(0);

  tb_note("abort: ABORT through JTAG, then a RUN pushed right behind it runs");
  env.issue_run(run_groups(8'h02, 0, 0, 'b11), cmd);
  wait_any_busy();
  wait_cycles(1500);
  env.issue(op_word(OP_ABORT), cmd, 1);
  env.issue_run(run_mem(9, 0, 0, 'b1), cmd);
  wait_all_idle(2000, "JTAG ABORT");
  env.drain(100_000, "ABORT and RUN");
  env.check_results();

  tb_note("abort: ABORT after some jobs have passed and some have failed");
  inject(1, stuck_at(pack_addr(1, 0, 2, 0), 0, 1'b1));
  inject(2, stuck_at(pack_addr(2, 0, 0, 0), 1, 1'b0));
  inject(9, stuck_at(pack_addr(9, 0, 3, 0), 0, 1'b1));
  begin
    int unsigned done_before = 0;
    int unsigned done_now = 0;
    foreach (env.agents[m]) done_before += env.agents[m].jobs_done;
    env.issue_run(run_groups(8'hFF, 0, 0, 'b1), cmd);
    while (done_now < done_before + 5) begin
      @(posedge clk);
      done_now = 0;
      foreach (env.agents[m]) done_now += env.agents[m].jobs_done;
    end
  end
  wait_cycles(600);
  env.issue(op_word(OP_ABORT), cmd);
  wait_all_idle(256, "ABORT");
  env.drain(20_000, "ABORT");
  env.check_results();
  clear_faults();
  env.forget_all();
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b1));

  tb_note("abort: ABORT while idle, and while a DIAG streams");
  command_expect(op_word(OP_ABORT));
  env.collector_on = 0;
  inject(12, stuck_at(pack_addr(12, 0, 1, 1), 1, 1'b1));
  for (int i = 2; i < 24; i++) inject(12, stuck_at(pack_addr(12, 1, i % 16, i / 16), 2, 1'b1));
  env.collector_on = 1;
  env.run_and_check(run_mem(12, 0, 0, 'b1));
  env.collector_on = 0;
  env.issue(diag_word(12), cmd);
  wait_cycles(400);
  env.issue(op_word(OP_ABORT), cmd);
  wait_cycles(100);
  env.collector_on = 1;
  env.drain(50_000, "DIAG and ABORT");
  clear_faults();
  env.forget_all();
  traffic(0);
  finish("abort");
endtask

// ABORT pushed at 24 consecutive cycles of an element of (r0,w1), so that
// some land between the read and the write of one word
task automatic test_abort_sweep();
  cmd_rec cmd;
  int unsigned between = 0;
  int unsigned mem = 9;
  env.collector_on = 1;

  tb_note("abort_sweep: every word of mem 9 fails its reads");
  for (int unsigned a = 0; a < mem_words(mem); a++) begin
    int unsigned addr = linear_addr(mem, a, 0);
    inject(mem, stuck_at(addr, a % mem_width(mem), 1'b1));
  end

  for (int offset = 0; offset < 24; offset++) begin
    env.issue_run(run_mem(mem, 0, 0, 'b1), cmd);
    wait_busy(mem);
    while (env.agents[mem].iter != null && env.agents[mem].iter.issued < mem_words(mem) + 20)
      @(posedge clk);
    wait_cycles(offset);
    env.issue(op_word(OP_ABORT), cmd);
    wait_all_idle(256, "ABORT");
    env.drain(20_000, "ABORT");
    env.check_results();
    if (env.agents[mem].ended_on_read) between++;
    tb_note($sformatf("abort_sweep: offset %0d stopped after %0d operations, last a %s", offset,
                      env.agents[mem].ended_ops, env.agents[mem].ended_on_read ? "read" : "write"));

    // The next RUN starts clean: its log is exactly its own
    env.run_and_check(run_mem(mem, 0, 0, 'b1));
    env.diag_and_check(mem);
  end
  if (between == 0) tb_error("no ABORT landed between a read and its write");
  tb_note($sformatf("abort_sweep: %0d of 24 ABORTs landed between a read and its write", between));
  clear_faults();
  env.forget_all();
  finish("abort_sweep");
endtask

// Two ABORTs a few cycles apart during dispatch (DR-5), and ABORT followed
// at once by RUN (DR-4)
task automatic test_abort_dispatch();
  cmd_rec cmd;
  int unsigned delays[$] = '{0, 3, 8, 15, 30, 60, 120, 250};
  env.collector_on = 1;
  traffic(10);

  foreach (delays[i]) begin
    for (int gap = 2; gap <= 6; gap += 2) begin
      tb_note($sformatf("abort_dispatch: ABORT %0d cycles after RUN, second ABORT %0d later", delays[i], gap));
      env.issue_run(run_groups(8'hFF, 0, 0, 'b1), cmd);
      wait_cycles(delays[i]);
      env.issue(op_word(OP_ABORT), cmd);
      wait_cycles(gap);
      env.issue(op_word(OP_ABORT), cmd);
      wait_all_idle(512, "two ABORTs");
      env.drain(20_000, "two ABORTs");
      env.check_results();

      // Nothing may start from a frame left on the ring
      wait_cycles(3000);
      env.run_and_check(run_mem(9, 0, 0, 'b1));
    end
  end

  for (int delay = 0; delay < 64; delay += 3) begin
    tb_note($sformatf("abort_dispatch: ABORT %0d cycles after RUN, then RUN at once", delay));
    env.issue_run(run_groups(8'hFF, 0, 0, 'b1), cmd);
    wait_cycles(delay);
    env.issue(op_word(OP_ABORT), cmd);
    env.issue_run(run_mem((delay / 3) % 2 ? 5 : 14, 0, 0, 'b1), cmd);
    env.drain(60_000, "ABORT then RUN");
  end
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b1));
  traffic(0);
  finish("abort_dispatch");
endtask
