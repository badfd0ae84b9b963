// Transparent test through RUN alg=2

word_t       infield_before[NUM_MEMS][$];
int unsigned infield_checked;

// Record every word of every memory as its port shows it
function automatic void infield_snapshot();
  foreach (infield_before[m]) begin
    infield_before[m].delete();
    if (!sram_registry.exists(m)) continue;
    for (int unsigned i = 0; i < mem_words(m); i++)
      infield_before[m].push_back(sram_registry[m].peek(linear_addr(m, i, 0)));
  end
endfunction

// Every word must hold what it held at the snapshot, in the memory and in the
// functional model
function automatic void infield_compare(string where);
  int unsigned wrong = 0;
  int unsigned words = 0;
  foreach (infield_before[m]) begin
    for (int unsigned i = 0; i < infield_before[m].size(); i++) begin
      int unsigned addr = linear_addr(m, i, 0);
      word_t memory = sram_registry[m].peek(addr);
      word_t model = env.agents[m].refmem.read(addr) & mem_mask(m);
      words++;
      if (memory === infield_before[m][i] && model === infield_before[m][i]) continue;
      if (wrong < 8)
        tb_error($sformatf("%s: mem %0d word 0x%0h holds 0x%0h (model 0x%0h), held 0x%0h before",
                           where, m, addr, memory, model, infield_before[m][i]));
      wrong++;
    end
  end
  infield_checked += words;
  if (wrong == 0) tb_note($sformatf("infield: %s: all %0d words kept", where, words));
  else tb_error($sformatf("%s: %0d of %0d words changed", where, wrong, words));
endfunction

task automatic test_infield();
  cmd_rec      cmd;
  int unsigned mem;
  int unsigned addr;
  int unsigned bit_index;
  int unsigned ends[9];
  int unsigned inverted;
  word_t       stored;
  env.collector_on = 1;
  infield_checked  = 0;
  traffic(0);

  tb_note("infield: RUN alg=2 on every memory, random contents");
  foreach (env.agents[m]) begin
    if (!sram_registry.exists(m)) continue;
    sram_registry[m].fill({$urandom, $urandom});
    env.agents[m].forget();
    env.agents[m].sync_reference();
  end
  infield_snapshot();
  begin
    int unsigned ones = 0;
    foreach (infield_before[m]) foreach (infield_before[m][i]) ones += $countones(infield_before[m][i]);
    tb_note($sformatf("infield: %0d bits set in the memories before the RUN", ones));
    if (ones == 0) tb_error("the memories hold no data");
  end
  env.run_and_check(run_groups(8'hFF, 2, 1, 0));
  infield_compare("after RUN alg=2");
  env.check_results();

  tb_note("infield: stuck bit against the stored value, RUN mem=3 alg=2");
  mem       = 3;
  addr      = pack_addr(mem, 2, 9, 1);
  bit_index = 17;
  stored    = sram_registry[mem].peek(addr);
  inject(mem, stuck_at(addr, bit_index, !stored[bit_index]));
  infield_snapshot();
  env.run_and_check(run_mem(mem, 2, 1, 0));
  env.diag_and_check(mem);
  infield_compare("after the failing RUN");

  tb_note("infield: the same fault with functional traffic on the other memories");
  traffic(10);
  env.agents[mem].set_mode(FM_IDLE);
  env.run_and_check(run_mem(mem, 2, 1, 0));
  env.diag_and_check(mem);
  traffic(0);
  wait_cycles(50);
  clear_faults();
  env.forget_all();

  tb_note("infield: ABORT at 16 points of a transparent word, then RUN again");
  mem = 0;
  inverted = 0;
  foreach (ends[i]) ends[i] = 0;
  infield_snapshot();
  for (int offset = 0; offset < 16; offset++) begin
    env.issue_run(run_mem(mem, 2, 1, 0), cmd);
    wait_busy(mem);
    while (env.agents[mem].iter == null || env.agents[mem].iter.issued < 9 * (20 + offset) + 1)
      @(posedge clk);
    wait_cycles(offset);
    env.issue(op_word(OP_ABORT), cmd);
    wait_all_idle(256, "ABORT");
    env.drain(20_000, "ABORT");
    ends[env.agents[mem].ended_ops % 9]++;
    if ((env.agents[mem].ended_ops % 9) inside {2, 3, 6, 7}) inverted++;
    tb_note($sformatf("infield: offset %0d stopped after operation %0d of its word", offset,
                      (env.agents[mem].ended_ops + 8) % 9 + 1));
    infield_compare($sformatf("after ABORT at offset %0d", offset));
  end
  if (ends[1] == 0) tb_error("no ABORT landed between a save read and its write");
  if (inverted == 0) tb_error("no ABORT left a word inverted");
  tb_note($sformatf("infield: %0d stops after a save read, %0d with the word inverted", ends[1],
                    inverted));
  env.run_and_check(run_mem(mem, 2, 1, 0));
  infield_compare("after the RUN that follows the aborts");
  env.check_results();

  tb_note("infield: rst_n for two cycles at 24 points of a transparent word (DR-9)");
  inverted = 0;
  foreach (ends[i]) ends[i] = 0;
  infield_snapshot();
  for (int offset = 0; offset < 24; offset++) begin
    env.issue_run(run_mem(mem, 2, 1, 0), cmd);
    wait_busy(mem);
    while (env.agents[mem].iter == null || env.agents[mem].iter.issued < 9 * (20 + offset) + 1)
      @(posedge clk);
    env.collector_on = 0;
    wait_cycles(offset);
    rst_n <= 1'b0;
    wait_cycles(1);
    release_rst_with_access();
    @(posedge clk);
    if (func_busy != '0) tb_error($sformatf("func_busy 0x%0h after rst_n", func_busy));
    env.collector_on = 1;
    ends[env.agents[mem].ended_ops % 9]++;
    if ((env.agents[mem].ended_ops % 9) inside {2, 3, 6, 7}) inverted++;
    infield_compare($sformatf("after rst_n at offset %0d", offset));
  end
  if (inverted == 0) tb_error("no rst_n found a word inverted");
  tb_note($sformatf("infield: %0d resets with the word inverted, %0d after a save read", inverted,
                    ends[1]));
  expect_idle_status("after the resets");
  env.run_and_check(run_mem(mem, 2, 1, 0));
  infield_compare("after the RUN that follows the resets");

  tb_note($sformatf("infield: %0d words compared in all", infield_checked));
  finish("infield");
endtask

// Transparent RUN on the large build: two 144-bit memories, one with a fault
task automatic test_infield_large_run();
  int unsigned mems[2] = '{4, 14};
  int unsigned addr;
  word_t       stored;
  env.collector_on = 1;
  infield_checked  = 0;
  traffic(0);

  tb_note("infield_large_run: RUN alg=2 on mem 4 and mem 14, random contents");
  foreach (mems[i]) begin
    sram_registry[mems[i]].fill({$urandom, $urandom});
    env.agents[mems[i]].forget();
    env.agents[mems[i]].sync_reference();
  end
  infield_snapshot();
  foreach (mems[i]) env.run_and_check(run_mem(mems[i], 2, 1, 0));
  infield_compare("after RUN alg=2 on the large build");
  env.check_results();

  tb_note("infield_large_run: stuck bit against the stored value, RUN mem=14 alg=2");
  addr   = pack_addr(14, 0, 5, 3);
  stored = sram_registry[14].peek(addr);
  inject(14, stuck_at(addr, 131, !stored[131]));
  infield_snapshot();
  env.run_and_check(run_mem(14, 2, 1, 0));
  env.diag_and_check(14);
  infield_compare("after the failing RUN on the large build");
  clear_faults();
  tb_note($sformatf("infield_large_run: %0d words compared in all", infield_checked));
endtask
