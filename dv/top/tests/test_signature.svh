// Signature mode

// Hierarchical name of the signature compare's difference register of group 0
// that sig_check_stuck holds at equal, and the value that holds it there, from
// the signature unit's design note
`ifndef NMB_SIG_COMPARE_PATH
`define NMB_SIG_COMPARE_PATH dut.g_group[0].u_group.u_misr.diff
`endif
`ifndef NMB_SIG_COMPARE_STUCK
`define NMB_SIG_COMPARE_STUCK '0
`endif

// Memories of the small build with compare data, one at each read latency
// and of several widths
function automatic void signature_spread(ref int unsigned mems[$]);
  mems.delete();
  for (int unsigned latency = 1; latency <= 3; latency++) begin
    int unsigned widths[$];
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      bit seen = 0;
      if (!mem_compare(m) || mem_latency(m) != latency || mem_words(m) > 1024) continue;
      foreach (widths[i]) if (widths[i] == mem_width(m)) seen = 1;
      if (seen || widths.size() == 3) continue;
      widths.push_back(mem_width(m));
      mems.push_back(m);
    end
  end
endfunction

// Memories without compare data in the build
function automatic void signature_only(ref int unsigned mems[$]);
  mems.delete();
  for (int unsigned m = 0; m < NUM_MEMS; m++) if (!mem_compare(m)) mems.push_back(m);
endfunction

// Compare the model's view of a memory's last signature with what it expects
function automatic void expect_last_signature(int unsigned mem, bit valid, string where);
  if (!env.sig_last_known[mem] || env.sig_last_valid[mem] != valid)
    tb_error($sformatf("%s: the model holds the last signature of mem %0d as %s, the scenario expects %s",
                       where, mem, !env.sig_last_known[mem] ? "open" :
                       env.sig_last_valid[mem] ? "valid" : "not valid", valid ? "valid" : "not valid"));
endfunction

function automatic void expect_signature_flag(int unsigned mem, bit flag, string where);
  if (!env.sig_reg_known[mem] || env.sig_fail[mem] != flag)
    tb_error($sformatf("%s: the model gives mem %0d a signature-fail flag of %0d (known %0d), the scenario expects %0d",
                       where, mem, env.sig_fail[mem], env.sig_reg_known[mem], flag));
endfunction

// Expect a command word to complete with a given code
task automatic signature_expect(word64_t word, rcode_e code, string what);
  cmd_rec cmd;
  env.issue(word, cmd);
  if (cmd.code != code)
    tb_error($sformatf("the model gives %s for %s (0x%016h), the specification %s", code_name(cmd.code),
                       what, word, code_name(code)));
  env.drain(20_000, what);
endtask

// Issue a RUN and check that the model predicts the code the scenario is built for
task automatic signature_run(run_args_t args, rcode_e code, string what,
                             longint unsigned limit = 2_000_000);
  cmd_rec cmd;
  rcode_e seen;
  env.issue_run(args, cmd);
  env.drain(limit, what);
  env.check_results();
  if (cmd.run != null) begin
    seen = RC_OK;
    for (int unsigned n = 0; n < NUM_MEMS; n++) begin
      if (!cmd.run.selected[n]) continue;
      if (cmd.run.skipped[n] || (cmd.run.sig_mode[n] && cmd.run.sig_outcome[n] == JR_NO_SIGNATURE))
        seen = RC_NOT_TESTED;
      else if (cmd.run.failed[n] && seen == RC_OK) seen = RC_FAIL;
    end
    if (seen != code)
      tb_error($sformatf("%s: the model completes the RUN with %s, the scenario expects %s", what,
                         code_name(seen), code_name(code)));
  end
endtask

// -----------------------------------------------------------------------------
// Signature RUNs of memories with compare data at every read latency
// -----------------------------------------------------------------------------

task automatic test_sig_latency();
  int unsigned mems[$];
  int unsigned none[$];
  program_t    prog;
  env.collector_on = 1;
  traffic(10);
  signature_spread(mems);
  signature_only(none);

  foreach (mems[i]) begin
    int unsigned m = mems[i];
    tb_note($sformatf("sig_latency: mem %0d, %0d words of %0d bits, latency %0d, March C by misr",
                      m, mem_words(m), mem_width(m), mem_latency(m)));
    env.sign_run(run_mem(m, 0, 0, 'b101, 0, 0, 0, 1));
    signature_run(run_mem(m, 0, 0, 'b101, 0, 0, 0, 1), RC_OK, "March C by misr");
    expect_last_signature(m, 1, "sig_latency");
    env.diag_and_check(m);
  end

  tb_note("sig_latency: 9N March by misr with a pause of 40 cycles at each latency");
  foreach (mems[i]) begin
    if (i % 3 != 0) continue;
    env.signed_run_and_check(run_mem(mems[i], 1, 0, 'b10, 0, 40, 0, 1));
  end

  tb_note("sig_latency: user algorithm by misr, checkerboard and column-fast with complement");
  prog.push_back(element(ORD_UP, '{W0}, 0, 0, PAT_CHECKER));
  prog.push_back(element(ORD_DOWN, '{R0, W1, R1}, 1, 1, PAT_CHECKER));
  prog.push_back(element(ORD_UP, '{R1, R1, W0, R0}, 0, 1, PAT_CHECKER));
  env.load_program(6, prog);
  foreach (mems[i]) begin
    if (i % 3 != 1) continue;
    env.signed_run_and_check(run_mem(mems[i], 3, 0, 'b1001, 0, 0, 6, 1));
    env.diag_and_check(mems[i]);
  end

  tb_note("sig_latency: memories without compare data, March C with every background");
  foreach (none[i]) begin
    tb_note($sformatf("sig_latency: mem %0d, %0d words of %0d bits, latency %0d", none[i],
                      mem_words(none[i]), mem_width(none[i]), mem_latency(none[i])));
    env.signed_run_and_check(run_mem(none[i], 0, 1, 0));
    env.diag_and_check(none[i]);
  end

  tb_note("sig_latency: every group by misr, one background, signatures from the model");
  env.signed_run_and_check(run_groups(8'hFF, 0, 0, 'b100, 0, 0, 0, 1));
  foreach (mems[i]) if (i % 2 == 0) env.diag_and_check(mems[i]);
  traffic(0);
  wait_cycles(50);
  expect_idle_status("after the signature RUNs");
  finish("sig_latency");
endtask

// -----------------------------------------------------------------------------
// Group RUNs that mix memories with and without compare data
// -----------------------------------------------------------------------------

task automatic test_sig_groups();
  int unsigned none[$];
  env.collector_on = 1;
  traffic(15);
  signature_only(none);

  tb_note("sig_groups: RUN groups=ALL alg=0 on backgrounds 0 and 2 with no expected signature written");
  signature_run(run_groups(8'hFF, 0, 0, 'b101), RC_NOT_TESTED, "RUN with no expected signature");
  foreach (none[i]) env.diag_and_check(none[i]);

  tb_note("sig_groups: the same RUN after SIGNATURE of every memory without compare data");
  env.sign_run(run_groups(8'hFF, 0, 0, 'b101));
  signature_run(run_groups(8'hFF, 0, 0, 'b101), RC_OK, "RUN with expected signatures");
  foreach (none[i]) env.diag_and_check(none[i]);

  tb_note("sig_groups: RUN groups=ALL alg=2 leaves the memories without compare data untested");
  signature_run(run_groups(8'hFF, 2, 1, 0), RC_NOT_TESTED, "RUN alg=2");
  foreach (none[i]) signature_run(run_mem(none[i], 2, 1, 0), RC_NOT_TESTED, "RUN alg=2 by memory");

  tb_note("sig_groups: group 1 by misr with a budget of 2");
  env.sign_run(run_groups(8'h02, 0, 0, 'b11, 2, 0, 0, 1));
  signature_run(run_groups(8'h02, 0, 0, 'b11, 2, 0, 0, 1), RC_OK, "group 1 by misr");

  tb_note("sig_groups: 9N March on every group with a pause of 30, signatures written");
  env.sign_run(run_groups(8'hFF, 1, 0, 'b10, 0, 30));
  signature_run(run_groups(8'hFF, 1, 0, 'b10, 0, 30), RC_OK, "9N March on every group");
  traffic(0);
  wait_cycles(50);
  expect_idle_status("after the group RUNs");
  finish("sig_groups");
endtask

// The large build once, in the simulator alone
task automatic test_sig_groups_large();
  int unsigned none[$];
  env.collector_on = 1;
  traffic(5);
  signature_only(none);
  tb_note($sformatf("sig_groups_large: %0d memories without compare data", none.size()));

  tb_note("sig_groups_large: RUN mem=37 with no expected signature");
  signature_run(run_mem(37, 0, 0, 'b1), RC_NOT_TESTED, "RUN mem=37");
  env.diag_and_check(37);

  tb_note("sig_groups_large: RUN groups=ALL alg=0 with one background, signatures written");
  env.sign_run(run_groups(8'hFF, 0, 0, 'b1000));
  signature_run(run_groups(8'hFF, 0, 0, 'b1000), RC_OK, "RUN groups=ALL", 4_000_000);
  foreach (none[i]) env.diag_and_check(none[i]);
  traffic(0);
  finish("sig_groups_large");
endtask

// -----------------------------------------------------------------------------
// Not tested for want of an expected signature (S-1), and the INVALID rules
// -----------------------------------------------------------------------------

task automatic test_sig_not_tested();
  int unsigned mem = 14;
  int unsigned other = 3;
  setting_t    march_all = setting_of(0, 0, every_background());
  setting_t    user_key;
  signature_t  value;
  program_t    prog;
  env.collector_on = 1;
  traffic(10);

  tb_note("sig_not_tested: SIGNATURE and RUN words that break a rule, and some that just meet it");
  signature_expect(signature_word(NUM_MEMS, 0, 48'h1), RC_INVALID, "SIGNATURE of a memory at the count");
  signature_expect(signature_word(127, 0, 48'h1), RC_INVALID, "SIGNATURE of mem 127");
  if (SIGNATURE_CHUNKS < 3)
    signature_expect(signature_word(15, 2, 48'h1), RC_INVALID, "SIGNATURE chunk above the width");
  signature_expect(signature_word(15, SIGNATURE_CHUNKS - 1,
                                  48'h1 << (MAX_WIDTH - (SIGNATURE_CHUNKS - 1) * 48)),
                   RC_INVALID, "SIGNATURE bit at MAX_WIDTH");
  signature_expect(signature_word(15, SIGNATURE_CHUNKS - 1,
                                  48'h1 << (MAX_WIDTH - 1 - (SIGNATURE_CHUNKS - 1) * 48)),
                   RC_OK, "SIGNATURE bit just below MAX_WIDTH");
  signature_expect(key_word(15, setting_of(2, 0, 1)), RC_INVALID, "key of alg 2");
  signature_expect(key_word(15, setting_of(0, 3, 1)), RC_INVALID, "key of alg 0 with a start");
  signature_expect(key_word(15, setting_of(1, 1, 1)), RC_INVALID, "key of alg 1 with a start");
  signature_expect(key_word(15, setting_of(0, 0, 0)), RC_INVALID, "key with no background");
  if (NUM_BG < 9)
    signature_expect(signature_word(15, KEY_CHUNK, 48'(1 << NUM_BG)), RC_INVALID,
                     "key with a background at NUM_BG");
  signature_expect(signature_word(15, KEY_CHUNK, 48'h1_0000 | 48'h1), RC_INVALID, "key with bit 16 set");
  signature_expect(signature_word(15, 0, 48'h1) | (64'h1 << 57), RC_INVALID, "SIGNATURE bit 57");
  signature_expect(key_word(15, setting_of(3, 31, every_background())), RC_OK,
                   "key of alg 3 from entry 31, every background");
  signature_expect(key_word(15, setting_of(1, 0, 1 << (NUM_BG - 1))), RC_OK,
                   "key of alg 1, the last background");
  signature_expect(run_word(run_mem(3, 2, 1, 0, 0, 0, 0, 1)), RC_INVALID, "RUN alg=2 with misr");
  signature_expect(run_word(run_groups(8'hFF, 2, 1, 0, 0, 0, 0, 1)), RC_INVALID,
                   "RUN groups=ALL alg=2 with misr");

  tb_note("sig_not_tested: a missing chunk leaves the memory not tested");
  value = env.predict_signature(mem, march_all);
  signature_expect(signature_word(mem, 0, signature_chunk(value, 0)), RC_OK, "chunk 0 alone");
  signature_expect(key_word(mem, march_all), RC_OK, "key of March C");
  if (SIGNATURE_CHUNKS > 1)
    signature_run(run_mem(mem, 0, 1, 0), RC_NOT_TESTED, "RUN with a chunk missing");
  env.diag_and_check(mem);
  env.write_signature(mem, march_all, value);
  signature_run(run_mem(mem, 0, 1, 0), RC_OK, "RUN with every chunk written");
  env.diag_and_check(mem);

  tb_note("sig_not_tested: a key of another setting, RUN alg=1 and a smaller background mask");
  signature_run(run_mem(mem, 1, 1, 0, 0, 50), RC_NOT_TESTED, "9N March against a March C key");
  signature_run(run_mem(mem, 0, 0, 'b11), RC_NOT_TESTED, "March C on two backgrounds");
  env.diag_and_check(mem);
  signature_run(run_mem(mem, 0, 1, 0), RC_OK, "March C with every background");

  tb_note("sig_not_tested: a microcode write drops the keys of alg 3 and keeps the others");
  prog.push_back(element(ORD_UP, '{W1}, 0, 0, PAT_ROW));
  prog.push_back(element(ORD_DOWN, '{R1, W0, R0}, 1, 0, PAT_ROW));
  env.load_program(4, prog);
  user_key = setting_of(3, 4, 'b110);
  env.sign_run(run_mem(mem, 3, 0, 'b110, 0, 0, 4));
  env.sign_run(run_mem(other, 0, 0, 'b1, 0, 0, 0, 1));
  signature_run(run_mem(mem, 3, 0, 'b110, 0, 0, 4), RC_OK, "user algorithm with its key");

  tb_note("sig_not_tested: APB write of an unrelated microcode entry");
  env.load_program(20, prog);
  signature_run(run_mem(mem, 3, 0, 'b110, 0, 0, 4), RC_NOT_TESTED, "user algorithm after an APB write");
  signature_run(run_mem(other, 0, 0, 'b1, 0, 0, 0, 1), RC_OK, "March C key kept");

  tb_note("sig_not_tested: the key written again, then a CONFIG write of the microcode");
  signature_expect(key_word(mem, user_key), RC_OK, "key of the user algorithm");
  signature_run(run_mem(mem, 3, 0, 'b110, 0, 0, 4), RC_OK, "user algorithm with its key again");
  command_expect(config_word(REG_UCODE_BASE + 12'(4 * 24), {14'h0, 18'(prog[0])}));
  signature_run(run_mem(mem, 3, 0, 'b110, 0, 0, 4), RC_NOT_TESTED, "user algorithm after a CONFIG write");

  tb_note("sig_not_tested: a key queued right behind the microcode CONFIG is kept");
  begin
    cmd_rec cmd;
    env.issue(config_word(REG_UCODE_BASE + 12'(4 * 25), {14'h0, 18'(prog[1])}), cmd);
    env.issue(key_word(mem, user_key), cmd);
    env.drain(20_000, "CONFIG and SIGNATURE");
  end
  signature_run(run_mem(mem, 3, 0, 'b110, 0, 0, 4), RC_OK, "user algorithm, key after the CONFIG");
  env.diag_and_check(mem);
  traffic(0);
  finish("sig_not_tested");
endtask

// -----------------------------------------------------------------------------
// Element cost in signature mode (S-2)
// -----------------------------------------------------------------------------

task automatic test_sig_element_cost();
  program_t    prog;
  string       text;
  int          worst;
  int unsigned mems[$];
  int unsigned timeout;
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
    tb_note($sformatf("sig_element_cost: mem %0d, %0d words, latency %0d, %s", mems[i],
                      mem_words(mems[i]), mem_latency(mems[i]),
                      mem_compare(mems[i]) ? "by misr" : "no compare data"));
    env.signed_run_and_check(run_mem(mems[i], 0, 0, 'b110, 0, 0, 0, 1));
    env.signed_run_and_check(run_mem(mems[i], 3, 0, 'b1001, 0, 0, 0, 1));
  end
  env.signed_run_and_check(run_groups(8'hFF, 3, 0, 'b10, 0, 0, 0, 1));
  worst = env.worst_element_overhead(text);
  tb_note($sformatf("sig_element_cost: worst element %s", text));
  report_target("element_cost_signature", $sformatf("worst element cost N x k + %0d cycles", worst),
                "N x k + 8", worst <= 8);

  // The job result keeps one slot, so the retry time of the build table holds
  timeout = (NUM_GROUPS == 8) ? 668 : 200;
  tb_note($sformatf("sig_element_cost: link TIMEOUT %0d cycles, %0d beats a slot",
                    nmb_link_pkg::TIMEOUT, nmb_link_pkg::SLOT_BEATS));
  if (nmb_link_pkg::TIMEOUT != timeout)
    tb_error($sformatf("link TIMEOUT is %0d cycles, the build table gives %0d", nmb_link_pkg::TIMEOUT,
                       timeout));
  traffic(0);
  finish("sig_element_cost");
endtask

// -----------------------------------------------------------------------------
// Signature compare held at equal (S-3)
// -----------------------------------------------------------------------------

task automatic test_sig_check_stuck();
  cmd_rec      cmd;
  longint unsigned seen;
  int unsigned mem = 5;
  run_args_t   args = run_mem(5, 0, 0, 'b1);
  bit          flag;
  setting_t    setting;
  bit          setting_known;
  env.collector_on = 1;
  traffic(10);

  tb_note("sig_check_stuck: mem 5 passes its signature RUN");
  env.signed_run_and_check(args);
  env.diag_and_check(mem);

  tb_note("sig_check_stuck: the signature compare of group 0 held at equal");
  flag          = env.sig_fail[mem];
  setting       = env.sig_setting[mem];
  setting_known = env.sig_setting_known[mem];
`ifdef NMB_SIG_COMPARE_PATH
  dut.g_group[0].u_group.u_misr.u_misr_chk.excuse_check_diff = 1'b1;
  force `NMB_SIG_COMPARE_PATH = `NMB_SIG_COMPARE_STUCK;
`else
  tb_error("sig_check_stuck: no hierarchical name of the signature compare is set for the force");
`endif
  env.issue_run(args, cmd);
  wait_busy(mem);
  expect_fault_abort();
  wait_fault(FAULT_CHECK_MISSED, 2_000, "sig_check_stuck", seen);
`ifdef NMB_SIG_COMPARE_PATH
  release `NMB_SIG_COMPARE_PATH;
  dut.g_group[0].u_group.u_misr.u_misr_chk.excuse_check_diff = 1'b0;
`endif

  // The job ends not tested with no last signature, and the flag stays
  env.sig_last_valid[mem]    = 0;
  env.sig_last_known[mem]    = 1;
  env.sig_fail[mem]          = flag;
  env.sig_setting[mem]       = setting;
  env.sig_setting_known[mem] = setting_known;
  env.sig_reg_known[mem]     = 1;
  fault_aftermath(FAULT_CHECK_MISSED, 0, "sig_check_stuck", 9);
  env.check_signature_registers();
  env.diag_and_check(mem);

  tb_note("sig_check_stuck: mem 5 passes its signature RUN after the clear");
  env.run_and_check(args);
  expect_last_signature(mem, 1, "sig_check_stuck");
  env.diag_and_check(mem);
  env.forget_all();
  traffic(0);
  finish("sig_check_stuck");
endtask

// -----------------------------------------------------------------------------
// Signature fail of a memory with compare data, then its repair (S-4)
// -----------------------------------------------------------------------------

task automatic test_sig_fail_repair();
  int unsigned mem = 3;
  int unsigned second = 15;
  run_args_t   misr_run = run_mem(3, 0, 0, 'b1, 0, 0, 0, 1);
  run_args_t   compare_run = run_mem(3, 0, 0, 'b1);
  setting_t    setting = setting_of(0, 0, 'b1);
  setting_t    wide = setting_of(0, 0, 'b11);
  repair_setup();
  traffic(10);

  tb_note("sig_fail_repair: expected signature of a good mem 3, then a stuck cell");
  env.write_signature(mem, setting, env.predict_signature(mem, setting, 1));
  inject(mem, stuck_at(pack_addr(mem, 1, 5, 2), 7, 1'b1));
  signature_run(misr_run, RC_FAIL, "RUN by misr with a stuck cell");
  expect_signature_flag(mem, 1, "after the failing signature RUN");
  env.diag_and_check(mem);

  tb_note("sig_fail_repair: ANALYZE and REPAIR SOFT while the flag is set");
  analyze(8'h01);
  repair_soft();
  expect_signature_flag(mem, 1, "after REPAIR SOFT with the flag set");

  tb_note("sig_fail_repair: a compare RUN of the same setting clears the flag and finds the cell");
  signature_run(compare_run, RC_FAIL, "compare RUN");
  expect_signature_flag(mem, 0, "after the compare RUN");
  expect_verdict(mem, VD_REPAIRABLE);
  env.diag_and_check(mem);
  analyze(8'h01);
  repair_soft();
  if (!env.rep.soft_repaired[mem]) tb_error("sig_fail_repair: the model does not repair mem 3");

  tb_note("sig_fail_repair: the repaired memory passes by misr and by compare");
  signature_run(misr_run, RC_OK, "RUN by misr after the repair");
  signature_run(compare_run, RC_OK, "compare RUN after the repair");

  tb_note("sig_fail_repair: only a compare setting that covers the failing one clears the flag");
  env.write_signature(second, wide, env.predict_signature(second, wide, 1));
  inject(second, transition_fault(pack_addr(second, 1, 9, 3), 4, 1'b1));
  signature_run(run_mem(second, 0, 0, 'b11, 0, 0, 0, 1), RC_FAIL, "RUN by misr with a transition fault");
  expect_signature_flag(second, 1, "after the failing signature RUN");
  signature_run(run_mem(second, 0, 0, 'b1), RC_FAIL, "compare RUN of one background");
  expect_signature_flag(second, 1, "after a compare RUN of fewer backgrounds");
  signature_run(run_mem(second, 1, 0, 'b11, 0, 60), RC_FAIL, "compare RUN of another algorithm");
  expect_signature_flag(second, 1, "after a compare RUN of another algorithm");
  env.agents[second].clear_faults();
  env.forget_all();
  signature_run(run_mem(second, 0, 0, 'b11, 0, 0, 0, 1), RC_OK, "RUN by misr without the fault");
  expect_signature_flag(second, 0, "after a matching signature RUN");
  analyze(8'hFF);
  clear_faults();
  traffic(0);
  finish("sig_fail_repair");
endtask

// -----------------------------------------------------------------------------
// Microcode writes between a failing signature job of alg 3 and a compare job
// -----------------------------------------------------------------------------

// A signature RUN of alg 3 fails on memory 3. A compare RUN of the same
// setting clears the flag with no microcode write between them, and keeps it
// after an APB or a CONFIG write. Only a passing signature RUN clears a flag
// that has seen a write.
task automatic test_sig_ucode();
  int unsigned mem = 3;
  setting_t    setting = setting_of(3, 8, 'b1);
  run_args_t   misr_run = run_mem(3, 3, 0, 'b1, 0, 0, 8, 1);
  run_args_t   compare_run = run_mem(3, 3, 0, 'b1, 0, 0, 8);
  fault_t      stuck = stuck_at(pack_addr(mem, 1, 5, 2), 7, 1'b0);
  program_t    prog;
  repair_setup();
  traffic(10);

  tb_note("sig_ucode: up(w1), up(r1) from entry 8, signed for a good mem 3, then a cell stuck at 0");
  prog.push_back(element(ORD_UP, '{W1}));
  prog.push_back(element(ORD_UP, '{R1}));
  env.load_program(8, prog);
  env.write_signature(mem, setting, env.predict_signature(mem, setting, 1));
  inject(mem, stuck);
  signature_run(misr_run, RC_FAIL, "signature RUN of alg 3 with a stuck cell");
  expect_signature_flag(mem, 1, "after the failing signature RUN");

  tb_note("sig_ucode: a compare RUN of the same setting with no write between clears the flag");
  signature_run(compare_run, RC_FAIL, "compare RUN with no microcode write");
  expect_signature_flag(mem, 0, "after the compare RUN with no microcode write");
  env.check_signature_registers();

  tb_note("sig_ucode: failed again, then an APB write of another microcode entry keeps the flag through a compare RUN");
  env.write_signature(mem, setting, env.predict_signature(mem, setting, 1));
  signature_run(misr_run, RC_FAIL, "signature RUN of alg 3, signed again");
  expect_signature_flag(mem, 1, "after the second failing signature RUN");
  env.write_microcode(20, 18'(element(ORD_UP, '{R0}, 0, 0, PAT_SOLID, 1)));
  signature_run(compare_run, RC_FAIL, "compare RUN after an APB microcode write");
  expect_signature_flag(mem, 1, "after the compare RUN that followed an APB microcode write");
  env.check_signature_registers();

  tb_note("sig_ucode: without the fault, a passing signature RUN clears the flag");
  env.agents[mem].clear_faults();
  env.forget_all();
  env.write_signature(mem, setting, env.predict_signature(mem, setting, 1));
  signature_run(misr_run, RC_OK, "signature RUN of alg 3 without the fault");
  expect_signature_flag(mem, 0, "after the passing signature RUN");

  tb_note("sig_ucode: failed again, then a CONFIG write of the microcode keeps the flag through a compare RUN");
  inject(mem, stuck);
  signature_run(misr_run, RC_FAIL, "signature RUN of alg 3, fault injected again");
  expect_signature_flag(mem, 1, "after the third failing signature RUN");
  command_expect(config_word(REG_UCODE_BASE + 12'(4 * 21), {14'h0, 18'(prog[0])}));
  signature_run(compare_run, RC_FAIL, "compare RUN after a CONFIG microcode write");
  expect_signature_flag(mem, 1, "after the compare RUN that followed a CONFIG microcode write");
  env.check_signature_registers();

  tb_note("sig_ucode: without the fault, a passing signature RUN clears the flag");
  env.agents[mem].clear_faults();
  env.forget_all();
  env.write_signature(mem, setting, env.predict_signature(mem, setting, 1));
  signature_run(misr_run, RC_OK, "signature RUN of alg 3 without the fault");
  expect_signature_flag(mem, 0, "after the passing signature RUN");
  env.check_signature_registers();
  analyze(8'h01);
  traffic(0);
  finish("sig_ucode");
endtask

// A failing signature job of alg 3 sets the flag of memory 15 and the
// microcode is written. A second failing signature job of the same setting
// replaces the setting but keeps the mark of the write, so a compare RUN of
// that setting, which fails only on the cell that the second code finds,
// leaves the flag set.
task automatic test_sig_ucode_second_fail();
  int unsigned mem = 15;
  setting_t    setting = setting_of(3, 0, 'b1);
  run_args_t   misr_run = run_mem(15, 3, 0, 'h1, 0, 9, 0, 1);
  run_args_t   compare_run = run_mem(15, 3, 0, 'h1, 0, 9, 0);
  repair_setup();
  traffic(10);
  if (run_word(misr_run) != 64'h1E00043C00000026 || run_word(compare_run) != 64'h1E00043C00000024)
    tb_error($sformatf("testbench: RUN words 0x%016h and 0x%016h", run_word(misr_run),
                       run_word(compare_run)));

  tb_note("sig_ucode_second_fail: mem 15 stuck at 0 in bit 5 of 0x050 and stuck at 1 in bit 2 of 0x0A0");
  inject(mem, stuck_at(12'h050, 5, 1'b0));
  inject(mem, stuck_at(12'h0A0, 2, 1'b1));

  tb_note("sig_ucode_second_fail: up(w1), up(r1) from entry 0, signed, fails on the first cell");
  env.write_microcode(0, 18'h00003);
  env.write_microcode(1, 18'h20001);
  env.write_signature(mem, setting, env.predict_signature(mem, setting, 1));
  signature_run(misr_run, RC_FAIL, "signature RUN of up(w1), up(r1)");
  expect_signature_flag(mem, 1, "after the first failing signature RUN");

  tb_note("sig_ucode_second_fail: up(w0), up(r0) written and signed, and the same setting fails on the second cell");
  env.write_microcode(0, 18'h00002);
  env.write_microcode(1, 18'h20000);
  env.write_signature(mem, setting, env.predict_signature(mem, setting, 1));
  signature_run(misr_run, RC_FAIL, "signature RUN of up(w0), up(r0)");
  expect_signature_flag(mem, 1, "after the second failing signature RUN");
  env.check_signature_registers();

  tb_note("sig_ucode_second_fail: a compare RUN of the setting fails on the second cell and keeps the flag");
  signature_run(compare_run, RC_FAIL, "compare RUN of up(w0), up(r0)");
  expect_signature_flag(mem, 1, "after the compare RUN");
  env.check_signature_registers();

  tb_note("sig_ucode_second_fail: ANALYZE reports mem 15 unrepairable with the signature bit");
  analyze(8'h02);

  tb_note("sig_ucode_second_fail: without the faults, a passing signature RUN clears the flag");
  env.agents[mem].clear_faults();
  env.forget_all();
  env.write_signature(mem, setting, env.predict_signature(mem, setting, 1));
  signature_run(misr_run, RC_OK, "signature RUN of up(w0), up(r0) without the faults");
  expect_signature_flag(mem, 0, "after the passing signature RUN");
  env.check_signature_registers();
  traffic(0);
  finish("sig_ucode_second_fail");
endtask

// A microcode write holds back only the flags of alg 3, and only those that a
// failing signature job set before it. Memory 3 fails a March C signature
// RUN, the microcode is written, and a compare RUN of March C still clears the
// flag. A signature RUN of alg 3 then fails and the microcode is written, so
// the same RUN finds no key and leaves the flag, and a passing signature RUN
// clears it. The same setting fails again with no write after it, so a
// compare RUN of that setting clears the flag.
task automatic test_sig_ucode_fresh();
  int unsigned mem = 3;
  setting_t    march = setting_of(0, 0, 'b1);
  run_args_t   march_misr = run_mem(3, 0, 0, 'b1, 0, 0, 0, 1);
  run_args_t   march_compare = run_mem(3, 0, 0, 'b1);
  setting_t    user = setting_of(3, 8, 'b1);
  run_args_t   user_misr = run_mem(3, 3, 0, 'b1, 0, 0, 8, 1);
  run_args_t   user_compare = run_mem(3, 3, 0, 'b1, 0, 0, 8);
  fault_t      stuck = stuck_at(pack_addr(mem, 1, 5, 2), 7, 1'b0);
  program_t    prog;
  repair_setup();
  traffic(10);

  tb_note("sig_ucode_fresh: up(w1), up(r1) at entry 8, March C signed for a good mem 3, then a cell stuck at 0");
  prog.push_back(element(ORD_UP, '{W1}));
  prog.push_back(element(ORD_UP, '{R1}));
  env.load_program(8, prog);
  env.write_signature(mem, march, env.predict_signature(mem, march, 1));
  inject(mem, stuck);

  tb_note("sig_ucode_fresh: a March C signature RUN fails, and a compare RUN of March C after a microcode write clears the flag");
  signature_run(march_misr, RC_FAIL, "signature RUN of March C");
  expect_signature_flag(mem, 1, "after the failing signature RUN of March C");
  env.write_microcode(20, 18'(element(ORD_UP, '{R0}, 0, 0, PAT_SOLID, 1)));
  signature_run(march_compare, RC_FAIL, "compare RUN of March C after a microcode write");
  expect_signature_flag(mem, 0, "after the compare RUN of March C");
  env.check_signature_registers();

  tb_note("sig_ucode_fresh: a signature RUN of alg 3 fails, and after a microcode write the same RUN has no key");
  env.write_signature(mem, user, env.predict_signature(mem, user, 1));
  signature_run(user_misr, RC_FAIL, "signature RUN of alg 3");
  expect_signature_flag(mem, 1, "after the failing signature RUN of alg 3");
  env.write_microcode(21, 18'(prog[0]));
  signature_run(user_misr, RC_NOT_TESTED, "signature RUN of alg 3 after the write");
  expect_signature_flag(mem, 1, "after the signature RUN with no key");
  env.check_signature_registers();

  tb_note("sig_ucode_fresh: without the fault, a signature RUN passes");
  env.agents[mem].clear_faults();
  env.forget_all();
  env.write_signature(mem, user, env.predict_signature(mem, user, 1));
  signature_run(user_misr, RC_OK, "signature RUN of alg 3 without the fault");
  expect_signature_flag(mem, 0, "after the passing signature RUN");

  tb_note("sig_ucode_fresh: the fault back, the setting fails with no write after it, and a compare RUN clears the flag");
  inject(mem, stuck);
  signature_run(user_misr, RC_FAIL, "signature RUN of alg 3 with no write after it");
  expect_signature_flag(mem, 1, "after the last failing signature RUN");
  signature_run(user_compare, RC_FAIL, "compare RUN of alg 3");
  expect_signature_flag(mem, 0, "after the compare RUN of alg 3");
  env.check_signature_registers();
  analyze(8'h01);

  tb_note("sig_ucode_fresh: without the fault, the compare RUN passes");
  env.agents[mem].clear_faults();
  env.forget_all();
  signature_run(user_compare, RC_OK, "compare RUN of alg 3 without the fault");
  traffic(0);
  finish("sig_ucode_fresh");
endtask

// -----------------------------------------------------------------------------
// ABORT in every stage of signature work
// -----------------------------------------------------------------------------

task automatic test_sig_abort();
  cmd_rec      cmd;
  int unsigned mem = 14;
  int unsigned near = 5;
  run_args_t   first = run_mem(14, 0, 0, 'b1);
  run_args_t   second = run_mem(14, 0, 0, 'b10);
  env.collector_on = 1;
  traffic(10);
  env.sign_run(second);
  env.sign_run(run_mem(near, 0, 0, 'b1));

  tb_note("sig_abort: ABORT while the signature folds");
  for (int unsigned k = 1; k <= 3; k++) begin
    env.issue_run(second, cmd);
    wait_busy(mem);
    while (env.agents[mem].iter != null && env.agents[mem].iter.issued < k * 200) @(posedge clk);
    env.issue(op_word(OP_ABORT), cmd);
    wait_all_idle(256, "ABORT");
    env.drain(20_000, "ABORT while folding");
    env.check_results();
    expect_last_signature(mem, 0, "ABORT while folding");
    env.diag_and_check(mem);
  end

  // Each case first leaves the signature of another setting as the last one,
  // so that DIAG tells the stopped job's signature from the one before it
  tb_note("sig_abort: ABORT around the end of a signature job, from its last reads to its store");
  for (int offset = -6; offset <= 30; offset += 2) begin
    longint unsigned total;
    env.signed_run_and_check(first);
    env.sign_run(second);
    env.issue_run(second, cmd);
    wait_busy(mem);
    while (env.agents[mem].iter == null) @(posedge clk);
    total = env.agents[mem].iter.total_ops();
    if (offset < 0) begin
      while (env.agents[mem].iter != null && env.agents[mem].iter.issued < total - longint'(-offset))
        @(posedge clk);
    end else begin
      while (env.agents[mem].iter != null && !env.agents[mem].iter.done()) @(posedge clk);
      wait_cycles(offset);
    end
    env.issue(op_word(OP_ABORT), cmd);
    wait_all_idle(256, "ABORT");
    env.drain(20_000, "ABORT at the end of a job");
    env.check_results();
    tb_note($sformatf("sig_abort: ABORT %0d cycles from the last operation, last signature %s", offset,
                      env.sig_last_known[mem] ? (env.sig_last_valid[mem] ? "valid" : "not valid") :
                      "valid or not"));
    env.diag_and_check(mem);
    env.run_and_check(second);
    expect_last_signature(mem, 1, "RUN after the ABORT");
  end

  tb_note("sig_abort: ABORT during SIGNATURE commands");
  for (int delay = 0; delay <= 24; delay += 3) begin
    signature_t value = env.predict_signature(near, setting_of(0, 0, 'b1));
    env.issue(signature_word(near, delay % SIGNATURE_CHUNKS, signature_chunk(value, delay % SIGNATURE_CHUNKS)),
              cmd);
    env.issue(key_word(near, setting_of(0, 0, 'b1)), cmd);
    wait_cycles(delay);
    env.issue(op_word(OP_ABORT), cmd);
    env.drain(20_000, "ABORT during SIGNATURE");
    env.write_signature(near, setting_of(0, 0, 'b1), value);
    env.run_and_check(run_mem(near, 0, 0, 'b1));
  end

  tb_note("sig_abort: ABORT during the signature fetch of DIAG");
  for (int delay = 0; delay <= 40; delay += 4) begin
    env.collector_on = 0;
    env.issue(diag_word(near), cmd);
    wait_cycles(delay);
    env.issue(op_word(OP_ABORT), cmd);
    wait_cycles(50);
    env.collector_on = 1;
    env.drain(20_000, "ABORT during DIAG");
  end
  env.diag_and_check(near);

  tb_note("sig_abort: both memories pass after the aborts");
  env.run_and_check(run_mem(near, 0, 0, 'b1));
  env.run_and_check(second);
  env.diag_and_check(mem);
  traffic(0);
  finish("sig_abort");
endtask

// -----------------------------------------------------------------------------
// rst_n alone in mid-job and in mid-SIGNATURE
// -----------------------------------------------------------------------------

// Release rst_n and push a command by APB from the first cycle after the
// units leave reset
task automatic release_rst_with_command(word64_t word);
  logic [31:0] data;
  bit error;
  bit done;
  @(posedge clk);
  rst_n <= 1'b1;
  env.reset_shadows();
  repeat (RESET_DELAY) @(posedge clk);
  env.apb.transfer(1, REG_CMD_LO, word[31:0], 4'hF, data, error, done, 1);
  if (!done || error) tb_error($sformatf("first APB write after rst_n: done %0d error %0d", done, error));
  env.apb.write(REG_CMD_HI, word[63:32], error);
  if (error) tb_error("push in the first cycles after rst_n refused");
  void'(env.expect_command(word));
endtask

task automatic test_sig_reset();
  cmd_rec      cmd;
  int unsigned mem = 14;
  int unsigned flagged = 3;
  run_args_t   args = run_mem(14, 0, 0, 'b1);
  setting_t    setting = setting_of(0, 0, 'b1);
  signature_t  value;
  env.collector_on = 1;
  traffic(15);

  tb_note("sig_reset: a passing signature job and a failing one before the reset");
  env.signed_run_and_check(args);
  env.write_signature(flagged, setting, ~env.predict_signature(flagged, setting) & mem_mask(flagged));
  signature_run(run_mem(flagged, 0, 0, 'b1, 0, 0, 0, 1), RC_FAIL, "RUN by misr against a wrong signature");
  expect_signature_flag(flagged, 1, "before rst_n");

  tb_note("sig_reset: rst_n alone in the middle of a signature job, then SIGNATURE in the next cycle");
  value = env.predict_signature(mem, setting);
  env.issue_run(args, cmd);
  wait_busy(mem);
  while (env.agents[mem].iter != null && env.agents[mem].iter.issued < 300) @(posedge clk);
  env.collector_on = 0;
  @(posedge clk);
  rst_n <= 1'b0;
  wait_cycles(3);
  release_rst_with_command(signature_word(mem, 0, signature_chunk(value, 0)));
  env.collector_on = 1;
  while (repair_ready !== 1'b1) @(posedge clk);
  env.drain(20_000, "SIGNATURE after rst_n");
  if (func_busy != '0) tb_error($sformatf("func_busy 0x%0h after rst_n", func_busy));
  env.check_results();
  env.diag_and_check(mem);
  env.diag_and_check(flagged);
  signature_run(args, RC_NOT_TESTED, "RUN with one chunk written after rst_n");
  env.write_signature(mem, setting, value);
  signature_run(args, RC_OK, "RUN with its signature written again");

  tb_note("sig_reset: rst_n alone in the middle of SIGNATURE commands");
  for (int delay = 1; delay <= 9; delay += 4) begin
    env.write_signature(5, setting, env.predict_signature(5, setting));
    env.issue(signature_word(mem, 0, 48'h0), cmd);
    env.issue(signature_word(mem, SIGNATURE_CHUNKS - 1, 48'h0), cmd);
    env.issue(key_word(mem, setting), cmd);
    wait_cycles(delay);
    env.collector_on = 0;
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(2 + delay % 3);
    release_rst_with_command(key_word(5, setting));
    env.collector_on = 1;
    while (repair_ready !== 1'b1) @(posedge clk);
    env.drain(20_000, "SIGNATURE after rst_n");
    env.check_results();
    signature_run(args, RC_NOT_TESTED, "RUN after rst_n in mid-SIGNATURE");
    signature_run(run_mem(5, 0, 0, 'b1), RC_NOT_TESTED, "RUN with only its key written");
  end

  tb_note("sig_reset: both memories pass once their signatures are written again");
  env.signed_run_and_check(run_mem(5, 0, 0, 'b1));
  env.signed_run_and_check(args);
  env.diag_and_check(mem);
  traffic(0);
  finish("sig_reset");
endtask

// -----------------------------------------------------------------------------
// SIGNATURE to an unreachable group
// -----------------------------------------------------------------------------

task automatic test_sig_unreachable();
  cmd_rec      cmd;
  word64_t     rec;
  status_word_t status;
  int unsigned group = 1;
  int unsigned mem = 14;
  run_args_t   args = run_mem(14, 0, 0, 'b1);
  setting_t    setting = setting_of(0, 0, 'b1);
  signature_t  value;
  longint unsigned start;
  env.collector_on = 1;
  traffic(10);
  for (int unsigned hop = 0; hop < LINK_HOPS; hop++) begin
    link_injected[hop] = 0;
    fork
      automatic int unsigned h = hop;
      link_injector(h);
    join_none
  end

  tb_note("sig_unreachable: every acknowledgement of group 1 lost during DIAGs of mem 14");
  env.collector_on = 0;
  env.allow_unreachable = 1;
  link_target = group;
  link_fault  = LINK_ACK_DROPS;
  start = cycle;
  status = '0;
  for (int probe = 0; probe < 4 && !status.unreachable[group]; probe++) begin
    bit error;
    env.push_apb(diag_word(mem), error);
    if (error) tb_error("sig_unreachable: DIAG push refused");
    rec = '0;
    while (!(rec_kind(rec) == REC_COMPLETION && rec_opcode(rec) == OP_DIAG)) begin
      env.fetch(rec);
      if (rec_kind(rec) != REC_EMPTY) tb_note($sformatf("sig_unreachable: %s", rec_text(rec)));
      if (cycle - start > 400_000) begin
        tb_error("sig_unreachable: a DIAG of the lost group never completed");
        break;
      end
      wait_cycles(20);
    end
    if (!(rec_code(rec) inside {RC_OK, RC_NOT_TESTED}))
      tb_error($sformatf("sig_unreachable: DIAG of the lost group completed as %s", rec_text(rec)));
    read_status(status);
  end
  link_fault = LINK_CLEAN;
  if (status.unreachable != 8'(1 << group))
    tb_error($sformatf("sig_unreachable: unreachable 0x%02h, expected group %0d", status.unreachable, group));

  tb_note("sig_unreachable: SIGNATURE to the unreachable group writes nothing");
  env.collector_on = 1;
  env.group_down[group] = 1;
  value = env.predict_signature(mem, setting);
  for (int unsigned c = 0; c < SIGNATURE_CHUNKS; c++)
    signature_expect(signature_word(mem, c, signature_chunk(value, c)), RC_NOT_TESTED,
                     "SIGNATURE to an unreachable group");
  signature_expect(key_word(mem, setting), RC_NOT_TESTED, "key to an unreachable group");
  read_status(status);
  if (status.unreachable != 8'(1 << group))
    tb_error($sformatf("sig_unreachable: unreachable 0x%02h after SIGNATURE", status.unreachable));

  tb_note("sig_unreachable: the next RUN reaches the group again and finds nothing written");
  env.group_down[group] = 0;
  signature_run(args, RC_NOT_TESTED, "RUN after SIGNATURE to the unreachable group");
  read_status(status);
  if (status.unreachable != 0)
    tb_error($sformatf("sig_unreachable: unreachable 0x%02h after the RUN", status.unreachable));
  env.allow_unreachable = 0;

  tb_note("sig_unreachable: SIGNATURE to the reachable group, then the RUN passes");
  env.write_signature(mem, setting, value);
  signature_run(args, RC_OK, "RUN with its signature written");
  traffic(0);
  finish("sig_unreachable");
endtask

// -----------------------------------------------------------------------------
// SIGNATURE during INFIELD, which never enters a memory without compare data
// -----------------------------------------------------------------------------

task automatic test_sig_infield();
  int unsigned none[$];
  status_word_t status;
  infield_setup();
  traffic_mix();
  foreach (env.agents[m]) if (!mem_compare(m)) env.agents[m].set_mode(FM_RANDOM, 30);
  signature_only(none);

  tb_note("sig_infield: alg 2, window 64, period 1000, every group, traffic on every memory");
  infield_start(8'hFF, 64, 1000);
  infield_wait_periods(20);

  tb_note("sig_infield: SIGNATURE of the memories without compare data while the mode runs");
  foreach (none[i]) begin
    setting_t setting = setting_of(0, 0, 'b11);
    signature_t value = env.predict_signature(none[i], setting);
    for (int unsigned c = 0; c < SIGNATURE_CHUNKS; c++)
      signature_expect(signature_word(none[i], c, signature_chunk(value, c)), RC_OK,
                       "SIGNATURE during INFIELD");
    signature_expect(key_word(none[i], setting), RC_OK, "key during INFIELD");
  end
  signature_expect(run_word(run_mem(none[0], 0, 0, 'b11)), RC_BUSY, "RUN during INFIELD");
  read_status(status);
  if (status.infield !== 1'b1) tb_error("sig_infield: infield bit clear while the mode runs");
  for (int i = 1; i <= 4; i++) begin
    infield_wait_periods(20);
    tb_note($sformatf("sig_infield: %0d windows", env.infield.total_windows()));
  end
  infield_stop("after the mode");

  foreach (env.infield.windows[m]) begin
    if (!mem_compare(m) && env.infield.windows[m] != 0)
      tb_error($sformatf("sig_infield: mem %0d without compare data had %0d windows", m,
                         env.infield.windows[m]));
    if (mem_compare(m) && env.infield.windows[m] < 2)
      tb_error($sformatf("sig_infield: mem %0d had %0d windows, the round robin passed it over", m,
                         env.infield.windows[m]));
  end

  // March C leaves its own data, so the functional contents are taken again after it
  tb_note("sig_infield: the signatures written during the mode let RUN pass");
  traffic(10);
  env.infield.tracking = 0;
  foreach (none[i]) begin
    signature_run(run_mem(none[i], 0, 0, 'b11), RC_OK, "RUN with the signature written in the mode");
    env.diag_and_check(none[i]);
  end
  @(posedge clk);
  #0.1;
  env.infield.track_contents();
  infield_end("sig_infield");
endtask
