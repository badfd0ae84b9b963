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
  setting_t march_all = setting_of(0, 0, every_background());
  int unsigned none[$];
  signature_t expected[$];
  env.collector_on = 0;
  if ($test$plusargs("light")) begin
    tb_note("keyon: light mode, memory operations are not checked");
    env.light = 1;
  end

  // Write the expected signatures of the memories without compare data
  env.collector_on = 1;
  start = cycle;
  for (int unsigned m = 0; m < NUM_MEMS; m++) begin
    if (mem_compare(m)) continue;
    none.push_back(m);
    expected.push_back(env.predict_signature(m, march_all, 1));
    tb_note($sformatf("keyon: mem %0d, %0d words of %0d bits, no compare data, signature 0x%0h", m,
                      mem_words(m), mem_width(m), expected[$]));
    env.write_signature(m, march_all, expected[$]);
  end
  tb_note($sformatf("keyon: expected signatures of %0d memories written in %0d cycles", none.size(),
                    cycle - start));
  env.collector_on = 0;

  // Clear the completion bit that SIGNATURE left, so that irq marks the RUN's
  env.apb.write_ok(REG_IRQ_STATUS, 32'h2);
  env.apb.write_ok(REG_IRQ_ENABLE, 32'h2);
  wait_cycles(2);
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

  // Read back the signatures of the memories without compare data
  foreach (none[i]) env.diag_and_check(none[i]);
  env.check_results();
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

// Signature detection: the campaign's faults in RUNs with the misr bit

// Walk a job of the setting on a copy of the memory's reference, folding
// every read as the model's signature and comparing it with its expected word
// as a compare job would. points gets the failing addresses with their maps
// merged, like the fail log.
function automatic signature_t sig_campaign_walk(int unsigned mem, setting_t setting,
                                                 output diag_point_t points[$]);
  nmb_ref_pkg::ref_memory twin = env.agents[mem].refmem.copy();
  int unsigned bgs[$];
  int          slot[int unsigned];
  march_iter   iter;
  march_op_t   op;
  signature_t  value = '0;
  points.delete();
  for (int unsigned b = 0; b < NUM_BG; b++) if (setting[b]) bgs.push_back(b);
  iter = new(mem, rom_program(int'(setting[15:14])), bgs);
  while (iter.next(op)) begin
    word_t seen;
    word_t map;
    if (op.write) begin
      twin.write(op.addr, op.data);
      continue;
    end
    seen  = (twin.read(op.addr) ^ env.agents[mem].scramble(op.addr)) & mem_mask(mem);
    value = signature_fold(value, seen);
    map   = (seen ^ op.data) & mem_mask(mem);
    if (map == 0) continue;
    if (!slot.exists(op.addr)) begin
      diag_point_t point;
      point.address = op.addr;
      point.map     = '0;
      slot[op.addr] = points.size();
      points.push_back(point);
    end
    points[slot[op.addr]].map |= map;
  end
  return value;
endfunction

task automatic test_sig_campaign();
  fault_generator generator;
  fault_scorer    locator = new();
  int unsigned    first_run = 0;
  int unsigned    runs = 4;
  int unsigned    seed = 1;
  setting_t       march_all = setting_of(0, 0, every_background());
  run_args_t      args = run_groups(8'hFF, 0, 1, 0, 0, 0, 0, 1);
  signature_t     good[NUM_MEMS];
  signature_t     walked[NUM_MEMS];
  diag_point_t    points[NUM_MEMS][$];
  fault_t         faults[NUM_MEMS];
  int unsigned    drawn[NUM_CLASSES];
  int unsigned    changed[NUM_CLASSES];
  int unsigned    compare_seen = 0;
  int unsigned    located = 0;
  int unsigned    total = 0;
  int unsigned    found = 0;
  string          misses[$];
  fault_class_e   miss_classes[$];
  string          unseen[$];
  longint unsigned start_cycle = cycle;
  void'($value$plusargs("first_run=%d", first_run));
  void'($value$plusargs("runs=%d", runs));
  void'($value$plusargs("campaign_seed=%d", seed));
  generator = new(seed);
  foreach (drawn[c]) begin
    drawn[c]   = 0;
    changed[c] = 0;
  end
  env.collector_on = 1;
  env.check_order  = 1;

  // Keep the memories still between the walk and the RUN, so that the walk
  // starts from the contents that the job finds
  traffic(0);
  tb_note($sformatf("sig_campaign: runs %0d to %0d, %0d faults, March C with every background by misr",
                    first_run, first_run + runs - 1, runs * NUM_MEMS));

  // Write the fault-free signatures once. March C writes every word before
  // its first read, so they hold for every run.
  clear_faults();
  for (int unsigned m = 0; m < NUM_MEMS; m++) begin
    good[m] = env.predict_signature(m, march_all, 1);
    env.write_signature(m, march_all, good[m]);
  end

  for (int unsigned r = first_run; r < first_run + runs; r++) begin
    clear_faults();
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      faults[m] = generator.draw(cfg_geom(m), m, r);
      inject(m, faults[m]);
      walked[m] = sig_campaign_walk(m, march_all, points[m]);
    end
    env.run_and_check(args, 2_000_000);

    // Count a fault as detected when the design's outcome is a fail
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      logic [31:0]  result;
      fault_class_e chosen = fault_class(faults[m]);
      string        label;
      bit           detected;
      bit           compare_fail = (points[m].size() != 0);
      label = $sformatf("run %0d mem %0d: %s", r, m, fault_text(cfg_geom(m), faults[m]));
      env.apb.read_ok(REG_RESULT_BASE + 12'(4 * m), result);
      if (!(result[3:0] inside {MO_PASS, MO_FAIL}))
        tb_error($sformatf("sig_campaign: %s, outcome %0d in RESULT", label, result[3:0]));
      detected = (result[3:0] == MO_FAIL);
      if (!env.sig_last_valid[m] || env.sig_last[m] != walked[m])
        tb_error($sformatf("testbench: %s, the job folded 0x%0h, the walk 0x%0h", label, env.sig_last[m],
                           walked[m]));
      if (detected != (walked[m] != good[m]))
        tb_error($sformatf("sig_campaign: %s, the design %s, the walked signature 0x%0h %s the fault-free 0x%0h",
                           label, detected ? "fails" : "passes", walked[m],
                           walked[m] != good[m] ? "differs from" : "equals", good[m]));
      env.diag_and_check(m);
      drawn[chosen]++;
      total++;
      if (compare_fail) compare_seen++;
      if (locator.located(cfg_geom(m), faults[m], points[m])) located++;
      if (detected) begin
        changed[chosen]++;
        found++;
      end else begin
        misses.push_back($sformatf("%s (%0d failing addresses by compare)", label, points[m].size()));
        miss_classes.push_back(chosen);
        if (compare_fail) unseen.push_back(label);
      end
    end
    tb_note($sformatf("sig_campaign: run %0d done, %0d of %0d signatures changed so far", r, found,
                      total));
  end
  clear_faults();

  // Tally by class, then every miss and every compare fail that kept the signature
  for (int c = 0; c < NUM_CLASSES; c++) begin
    if (drawn[c] == 0) continue;
    $display("sig_campaign: %s, %0d drawn, %0d changed the signature", class_name(fault_class_e'(c)),
             drawn[c], changed[c]);
  end
  $display("sig_campaign: total %0d drawn, %0d changed the signature, %0d fail by compare, %0d located by compare",
           total, found, compare_seen, located);
  for (int c = 0; c < NUM_CLASSES; c++)
    foreach (misses[i])
      if (miss_classes[i] == fault_class_e'(c))
        $display("sig_campaign: miss, %s, %s", class_name(fault_class_e'(c)), misses[i]);
  foreach (unseen[i]) begin
    $display("sig_campaign: compare fail with the fault-free signature, %s", unseen[i]);
    tb_error($sformatf("sig_campaign: %s fails by compare and keeps the fault-free signature", unseen[i]));
  end
  tb_note($sformatf("sig_campaign: %0d cycles simulated", cycle - start_cycle));
  report_target($sformatf("signature_detection runs %0d-%0d", first_run, first_run + runs - 1),
                $sformatf("%0d.%02d%% of %0d faults change the signature, %0d of %0d compare fails kept it",
                          total == 0 ? 0 : (found * 10000 / total) / 100,
                          total == 0 ? 0 : (found * 10000 / total) % 100, total, unseen.size(),
                          compare_seen),
                "every fault that fails by compare", unseen.size() == 0 && total != 0);
  finish("sig_campaign");
endtask
