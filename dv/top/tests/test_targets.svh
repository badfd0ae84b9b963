// Measured targets

// Element cost on many geometries, every address mode and 1 to 4 operations
task automatic test_element_cost();
  program_t prog;
  string text;
  int worst;
  int unsigned mems[$];
  env.collector_on = 1;
  traffic(5);
  for (int unsigned m = 0; m < NUM_MEMS; m++) if (mem_words(m) <= 1024) mems.push_back(m);

  prog.push_back(element(ORD_UP, '{W0}, 0, 0, PAT_CHECKER));
  prog.push_back(element(ORD_DOWN, '{R0, W1}, 1, 0, PAT_CHECKER));
  prog.push_back(element(ORD_UP, '{R1, W0, R0}, 0, 1, PAT_CHECKER));
  prog.push_back(element(ORD_DOWN, '{R0, W1, R1, W0}, 1, 1, PAT_CHECKER));
  prog.push_back(element(ORD_EITHER, '{R0, R0}, 0, 1, PAT_CHECKER));
  prog.push_back(element(ORD_DOWN, '{R0}, 0, 0, PAT_CHECKER));
  env.load_program(0, prog);
  foreach (mems[i]) begin
    tb_note($sformatf("element_cost: mem %0d, %0d words, latency %0d", mems[i], mem_words(mems[i]),
                      mem_latency(mems[i])));
    env.run_and_check(run_mem(mems[i], 0, 0, 'b110));
    env.run_and_check(run_mem(mems[i], 3, 0, 'b1001));
  end
  env.run_and_check(run_groups(8'hFF, 3, 0, 'b10));
  worst = env.worst_element_overhead(text);
  tb_note($sformatf("element_cost: worst element %s", text));
  report_target("element_cost", $sformatf("worst element cost N x k + %0d cycles", worst),
                "N x k + 8", worst <= 8);
  traffic(0);
  finish("element_cost");
endtask

// Fault location: one fault per memory per RUN, runs from +first_run for +runs
task automatic test_campaign();
  fault_generator generator;
  fault_scorer    scorer = new();
  int unsigned first_run = 0;
  int unsigned runs = 4;
  int unsigned seed = 1;
  fault_t faults[NUM_MEMS];
  longint unsigned start_cycle = cycle;
  void'($value$plusargs("first_run=%d", first_run));
  void'($value$plusargs("runs=%d", runs));
  void'($value$plusargs("campaign_seed=%d", seed));
  generator = new(seed);
  env.collector_on = 1;
  env.check_order = 1;
  traffic(5);
  tb_note($sformatf("campaign: runs %0d to %0d, %0d faults", first_run, first_run + runs - 1,
                    runs * NUM_MEMS));
  for (int unsigned r = first_run; r < first_run + runs; r++) begin
    clear_faults();
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      faults[m] = generator.draw(cfg_geom(m), m, r);
      inject(m, faults[m]);
    end
    env.run_and_check(run_groups(8'hFF, 0, 1, 0), 2_000_000);
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      env.diag_points[m].delete();
      env.diag_and_check(m);
      void'(scorer.score($sformatf("run %0d mem %0d", r, m), cfg_geom(m), faults[m],
                         env.diag_points[m]));
    end
    tb_note($sformatf("campaign: run %0d done, %0d of %0d located so far", r,
                      scorer.total_found(), scorer.total_drawn()));
  end
  clear_faults();
  scorer.report();
  tb_note($sformatf("campaign: %0d cycles simulated", cycle - start_cycle));
  report_target($sformatf("fault_location runs %0d-%0d", first_run, first_run + runs - 1),
                $sformatf("%0d.%02d%% of %0d faults located", scorer.percent_hundredths() / 100,
                          scorer.percent_hundredths() % 100, scorer.total_drawn()),
                "98%", scorer.percent_hundredths() >= 9800);
  traffic(0);
  finish("campaign");
endtask

// Key-on schedule on the large build
task automatic test_keyon();
  cmd_rec cmd;
  longint unsigned start;
  longint unsigned stop;
  int unsigned permille;
  env.collector_on = 0;
  if ($test$plusargs("light")) begin
    tb_note("keyon: light mode, memory operations are not checked");
    env.light = 1;
  end
  tb_note("keyon: expected signatures of the memories without compare data");
  env.collector_on = 1;
  env.sign_run(run_groups(8'hFF, 0, 1, 0, 24));
  env.collector_on = 0;
  env.apb.write_ok(REG_IRQ_STATUS, 32'h2);
  env.apb.write_ok(REG_IRQ_ENABLE, 32'h2);
  tb_note("keyon: RUN groups=0xFF alg=0 bg=ALL budget=24");
  env.measure_sum    = 0;
  env.measure_cycles = 0;
  env.drawn_peak     = 0;
  env.issue_run(run_groups(8'hFF, 0, 1, 0, 24), cmd);
  start = cycle;
  env.measuring = 1;
  while (irq !== 1'b1 && cycle - start < 4_000_000) begin
    @(posedge clk);
    if ((cycle - start) % 100_000 == 0)
      tb_note($sformatf("keyon: %0d cycles, %0d memories in test, drawing %0d, average %0d.%03d",
                        cycle - start, $countones(func_busy), env.drawn,
                        env.measure_sum / env.measure_cycles,
                        ((env.measure_sum * 1000) / env.measure_cycles) % 1000));
  end
  env.measuring = 0;
  stop = cycle;
  if (irq !== 1'b1) tb_error("key-on RUN did not complete");
  env.collector_on = 1;
  env.drain(10_000, "key-on RUN");
  permille = (env.measure_cycles == 0) ? 0 : int'((env.measure_sum * 1000) / (env.measure_cycles * 24));
  tb_note($sformatf("keyon: %0d cycles from command to result, average draw %0d.%03d units",
                    stop - start, env.measure_sum / env.measure_cycles,
                    ((env.measure_sum * 1000) / env.measure_cycles) % 1000));
  $display("TARGET keyon_budget_use: %0d.%01d%% of budget 24 in use on average, peak %0d, at least 85%% required",
           permille / 10, permille % 10, env.drawn_peak);
  if (permille < 850) tb_error("key-on schedule uses less than 85% of the budget");
  if (env.drawn_peak > 24) tb_error($sformatf("key-on schedule drew %0d units against a budget of 24",
                                             env.drawn_peak));
  finish("keyon");
endtask
