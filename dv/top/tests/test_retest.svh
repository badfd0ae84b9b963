// Re-tests of REPAIR SOFT

// One test operation at a memory port, with the job it belongs to
typedef struct {
  int unsigned     job;
  bit              write;
  int unsigned     addr;
  word_t           data;
  longint unsigned at;
} port_op_t;

bit              watching = 0;
bit              watched_mem[NUM_MEMS];
int unsigned     watched_jobs[NUM_MEMS];
port_op_t        watched[NUM_MEMS][$];

// Record every test operation of the chosen memories until unwatch
task automatic watch(int unsigned mems[$]);
  foreach (watched_mem[m]) begin
    watched_mem[m]  = 0;
    watched_jobs[m] = 0;
    watched[m].delete();
  end
  foreach (mems[i]) watched_mem[mems[i]] = 1;
  watching = 1;
  fork
    begin
      bit busy_before[NUM_MEMS];
      foreach (busy_before[m]) busy_before[m] = 0;
      while (watching) begin
        @(posedge clk);
        for (int unsigned m = 0; m < NUM_MEMS; m++) begin
          port_op_t op;
          if (!watched_mem[m]) continue;
          if (func_busy[m] === 1'b1 && !busy_before[m]) watched_jobs[m]++;
          busy_before[m] = (func_busy[m] === 1'b1);
          if (!busy_before[m] || mem_ce[m] !== 1'b1) continue;
          op.job   = watched_jobs[m] - 1;
          op.write = mem_we[m];
          op.addr  = int'(mem_addr[m]);
          op.data  = mem_wdata[m] & mem_mask(m);
          op.at    = cycle;
          watched[m].push_back(op);
        end
      end
    end
  join_none
endtask

task automatic unwatch();
  watching = 0;
  @(posedge clk);
endtask

// Operations of one watched job
function automatic void job_ops(int unsigned mem, int unsigned job, ref port_op_t ops[$]);
  ops.delete();
  foreach (watched[mem][i]) if (watched[mem][i].job == job) ops.push_back(watched[mem][i]);
endfunction

function automatic void expect_jobs(int unsigned mem, int unsigned jobs, string what);
  if (watched_jobs[mem] != jobs)
    tb_error($sformatf("%s: mem %0d entered test mode %0d times, expected %0d", what, mem,
                       watched_jobs[mem], jobs));
  else tb_note($sformatf("%s: mem %0d ran %0d jobs", what, mem, jobs));
endfunction

// The first operation of a job: a write of the given word at the address
function automatic void expect_first_write(int unsigned mem, int unsigned job, int unsigned addr,
                                           word_t data, string what);
  port_op_t ops[$];
  job_ops(mem, job, ops);
  if (ops.size() == 0) begin
    tb_error($sformatf("%s: job %0d of mem %0d has no operation", what, job, mem));
    return;
  end
  if (!ops[0].write || ops[0].addr != addr || ops[0].data != data)
    tb_error($sformatf("%s: job %0d of mem %0d starts with %s 0x%0h data 0x%0h, expected write 0x%0h data 0x%0h",
                       what, job, mem, ops[0].write ? "write" : "read", ops[0].addr,
                       ops[0].data, addr, data));
  else tb_note($sformatf("%s: job %0d of mem %0d starts with write 0x%0h data 0x%0h", what, job,
                         mem, addr, data));
endfunction

// Cycles from operation index-1 to operation index of a job, the pause
// between them included
function automatic void expect_gap(int unsigned mem, int unsigned job, int unsigned index,
                                   int unsigned cycles, string what);
  port_op_t ops[$];
  job_ops(mem, job, ops);
  if (index == 0 || index >= ops.size()) begin
    tb_error($sformatf("%s: job %0d of mem %0d has %0d operations, none at %0d", what, job, mem,
                       ops.size(), index));
    return;
  end
  if (ops[index].at - ops[index-1].at != cycles)
    tb_error($sformatf("%s: job %0d of mem %0d, operation %0d follows the one before by %0d cycles, expected %0d",
                       what, job, mem, index, ops[index].at - ops[index-1].at, cycles));
  else tb_note($sformatf("%s: job %0d of mem %0d, operation %0d follows the one before by %0d cycles",
                         what, job, mem, index, cycles));
endfunction

function automatic void expect_op_count(int unsigned mem, int unsigned job, int unsigned count,
                                        string what);
  port_op_t ops[$];
  job_ops(mem, job, ops);
  if (ops.size() != count)
    tb_error($sformatf("%s: job %0d of mem %0d ran %0d operations, expected %0d", what, job, mem,
                       ops.size(), count));
endfunction

// Push a command, wait for its completion and check it
task automatic take(word64_t word, rcode_e code, logic [51:0] payload, output cmd_rec cmd,
                    input longint unsigned limit = 2_000_000);
  word64_t expected;
  env.issue(word, cmd);
  env.drain(limit, $sformatf("command 0x%016h", word));
  expected = completion(int'(word[63:60]), code, payload);
  if (!cmd.completed) tb_error($sformatf("command 0x%016h has no completion", word));
  else if (cmd.completion_seen != expected)
    tb_error($sformatf("command 0x%016h completed as %s, the scenario expects %s", word,
                       rec_text(cmd.completion_seen), rec_text(expected)));
endtask

// A RUN of one memory that fails, with its word checked against its fields
task automatic failing_run(word64_t word, run_args_t args);
  cmd_rec cmd;
  if (word != run_word(args))
    tb_error($sformatf("testbench: RUN word 0x%016h, its fields give 0x%016h", word, run_word(args)));
  tb_note($sformatf("RUN 0x%016h: mem %0d alg %0d start %0d backgrounds 0x%0h pause %0d", word,
                    args.mem, args.alg, args.start, args.bg_mask, args.pause));
  take(word, RC_FAIL, run_payload(1, 1, 0), cmd);
  env.check_results();
endtask

function automatic logic [51:0] analyze_payload(int unsigned clean, int unsigned repairable);
  logic [51:0] payload = '0;
  payload[51:44] = 8'(clean);
  payload[43:36] = 8'(repairable);
  return payload;
endfunction

function automatic logic [51:0] soft_payload(int unsigned repaired, int unsigned failed,
                                             int unsigned not_run);
  logic [51:0] payload = '0;
  payload[51:44] = 8'(repaired);
  payload[43:36] = 8'(failed);
  payload[35:28] = 8'(not_run);
  return payload;
endfunction

// VERDICT record of a memory. After REPAIR SOFT the tested flag is not
// compared, and the analysed flag only for a repaired memory.
function automatic void expect_verdict_record(cmd_rec cmd, int unsigned mem, verdict_e verdict,
                                              bit repaired, logic [3:0] algs, logic [8:0] bg,
                                              bit lost, string what);
  word64_t expected = '0;
  word64_t mask = '1;
  bit      found = 0;
  bit      from_soft = (cmd.opcode == OP_REPAIR_SOFT);
  expected[63:60] = REC_VERDICT;
  expected[59:53] = 7'(mem);
  expected[52:51] = 2'(verdict);
  expected[50]    = !from_soft;
  expected[48]    = repaired;
  expected[47:44] = algs;
  expected[43:35] = bg;
  expected[33]    = lost;
  if (from_soft) mask[50] = 1'b0;
  if (from_soft && !repaired) mask[49] = 1'b0;
  foreach (cmd.repair_records[i]) begin
    word64_t rec = cmd.repair_records[i];
    if (rec_kind(rec) != REC_VERDICT || rec[59:53] != 7'(mem)) continue;
    found = 1;
    if ((rec & mask) != (expected & mask))
      tb_error($sformatf("%s: %s, the scenario expects %s", what, rec_text(rec), rec_text(expected)));
    else tb_note($sformatf("%s: %s", what, rec_text(rec)));
  end
  if (!found) tb_error($sformatf("%s: no VERDICT record of mem %0d", what, mem));
endfunction

// The spares that ANALYZE reported used for a memory are enabled at its
// repair port on their lines. The design chooses row or column.
function automatic void expect_reported_spares(cmd_rec analyze_cmd, int unsigned mem, string what);
  int unsigned used = 0;
  foreach (analyze_cmd.repair_records[i]) begin
    word64_t     rec = analyze_cmd.repair_records[i];
    int unsigned index;
    if (rec_kind(rec) != REC_SPARE || rec[59:53] != 7'(mem) || !rec[50] || rec[49]) continue;
    used++;
    index = int'(rec[51]);
    if (!rec[52]) begin
      if (rep_row_en[mem][index] !== 1'b1 || rep_row_addr[mem][index] !== RADDR_W'(rec[13:0]))
        tb_error($sformatf("%s: spare row %0d of mem %0d enable %b line %0d, expected line %0d",
                           what, index, mem, rep_row_en[mem][index], rep_row_addr[mem][index],
                           rec[13:0]));
      else tb_note($sformatf("%s: spare row %0d of mem %0d enabled on line %0d", what, index, mem,
                             rec[13:0]));
    end else begin
      if (rep_col_en[mem][index] !== 1'b1 || rep_col_bit[mem][index] !== BIT_W'(rec[13:0]))
        tb_error($sformatf("%s: spare column %0d of mem %0d enable %b bit %0d, expected bit %0d",
                           what, index, mem, rep_col_en[mem][index], rep_col_bit[mem][index],
                           rec[13:0]));
      else tb_note($sformatf("%s: spare column %0d of mem %0d enabled on bit %0d", what, index,
                             mem, rec[13:0]));
    end
  end
  if (used == 0) tb_error($sformatf("%s: ANALYZE reported no used spare of mem %0d", what, mem));
endfunction

// Microcode of the re-test cases: entries 0 and 1 write and read zeros,
// entries 6 and 7 write ones in row stripes and read them back column-fast
// downwards, entries 10 to 12 write ones downwards, pause and read them
task automatic load_retest_microcode(bit with_pause_program);
  env.write_microcode(0, 18'h00002);
  env.write_microcode(1, 18'h20000);
  env.write_microcode(6, 18'h00803);
  env.write_microcode(7, 18'h26801);
  if (!with_pause_program) return;
  env.write_microcode(10, 18'h04003);
  env.write_microcode(11, 18'h10000);
  env.write_microcode(12, 18'h20001);
endtask

// An alg 3 RUN from entry 6 and a March C RUN fail on one cell. The re-test
// of alg 3 runs from entry 6, not from the start of the last failing RUN.
task automatic test_retest_start();
  cmd_rec analyze_cmd;
  cmd_rec soft_cmd;
  repair_setup();

  tb_note("retest_start: mem 15 stuck at 0 in bit 5 of address 0x050");
  inject(15, stuck_at(12'h050, 5, 1'b0));
  load_retest_microcode(0);
  failing_run(64'h1E60043C00000024, run_mem(15, 3, 0, 'h1, 0, 9, 6));
  failing_run(64'h1800043C00000014, run_mem(15, 0, 0, 'h1, 0, 5));

  tb_note("retest_start: ANALYZE of group 1");
  take(64'h3000000800000000, RC_OK, analyze_payload(7, 1), analyze_cmd);
  expect_verdict_record(analyze_cmd, 15, VD_REPAIRABLE, 0, 4'h9, 9'h001, 0, "ANALYZE");

  tb_note("retest_start: REPAIR SOFT re-tests March C, then alg 3 from entry 6");
  watch('{15});
  take(64'h4000000000000000, RC_OK, soft_payload(1, 0, 0), soft_cmd);
  unwatch();
  expect_verdict_record(soft_cmd, 15, VD_CLEAN, 1, 4'h0, 9'h000, 0, "REPAIR SOFT");
  expect_jobs(15, 2, "REPAIR SOFT");
  expect_first_write(15, 0, 0, '0, "March C re-test");
  expect_first_write(15, 1, 0, mem_mask(15), "alg 3 re-test");
  expect_reported_spares(analyze_cmd, 15, "after REPAIR SOFT");
  finish("retest_start");
endtask

// A 9N March RUN with pause 12 and a March C RUN with pause 5 fail. The
// re-test of the 9N March pauses 12 cycles.
task automatic test_retest_pause();
  cmd_rec      analyze_cmd;
  cmd_rec      soft_cmd;
  int unsigned words = mem_words(15);
  repair_setup();

  tb_note("retest_pause: mem 15 stuck at 0 in bit 5 of address 0x050");
  inject(15, stuck_at(12'h050, 5, 1'b0));
  failing_run(64'h1A00043C00000030, run_mem(15, 1, 0, 'h1, 0, 12));
  failing_run(64'h1800043C00000014, run_mem(15, 0, 0, 'h1, 0, 5));

  tb_note("retest_pause: ANALYZE of group 1");
  take(64'h3000000800000000, RC_OK, analyze_payload(7, 1), analyze_cmd);
  expect_verdict_record(analyze_cmd, 15, VD_REPAIRABLE, 0, 4'h3, 9'h001, 0, "ANALYZE");

  tb_note("retest_pause: REPAIR SOFT re-tests March C, then the 9N March with pause 12");
  watch('{15});
  take(64'h4000000000000000, RC_OK, soft_payload(1, 0, 0), soft_cmd);
  unwatch();
  expect_verdict_record(soft_cmd, 15, VD_CLEAN, 1, 4'h0, 9'h000, 0, "REPAIR SOFT");
  expect_jobs(15, 2, "REPAIR SOFT");
  expect_op_count(15, 1, 12 * words, "9N March re-test");
  expect_gap(15, 1, 9 * words, 13, "9N March re-test, first pause");
  expect_gap(15, 1, 11 * words, 13, "9N March re-test, second pause");
  expect_reported_spares(analyze_cmd, 15, "after REPAIR SOFT");
  finish("retest_pause");
endtask

// Write PAUSE by APB, keep its shadow and read it back
task automatic write_pause(int unsigned cycles);
  env.apb.write_ok(REG_PAUSE, 32'(cycles));
  env.pause_reg = cycles;
  env.apb.expect_read(REG_PAUSE, 32'(cycles), 0, 32'hFF_FFFF);
endtask

// A 9N March RUN with pause field 0 runs with PAUSE at 12 and fails, then
// PAUSE becomes 5 and a March C RUN fails. The re-test of the 9N March keeps
// the 12 cycles that its job ran, not the register's new value.
task automatic test_retest_pause_register();
  cmd_rec      analyze_cmd;
  cmd_rec      soft_cmd;
  int unsigned words = mem_words(15);
  repair_setup();

  tb_note("retest_pause_register: mem 15 stuck at 0 in bit 5 of address 0x050");
  inject(15, stuck_at(12'h050, 5, 1'b0));

  tb_note("retest_pause_register: PAUSE 12, then the 9N March with pause field 0");
  write_pause(12);
  watch('{15});
  failing_run(64'h1A00043C00000000, run_mem(15, 1, 0, 'h1, 0, 0));
  unwatch();
  expect_jobs(15, 1, "9N March RUN");
  expect_gap(15, 0, 9 * words, 13, "9N March RUN, first pause");
  expect_gap(15, 0, 11 * words, 13, "9N March RUN, second pause");

  tb_note("retest_pause_register: PAUSE 5, then March C");
  write_pause(5);
  failing_run(64'h1800043C00000000, run_mem(15, 0, 0, 'h1, 0, 0));

  tb_note("retest_pause_register: ANALYZE of group 1");
  take(64'h3000000800000000, RC_OK, analyze_payload(7, 1), analyze_cmd);
  expect_verdict_record(analyze_cmd, 15, VD_REPAIRABLE, 0, 4'h3, 9'h001, 0, "ANALYZE");

  tb_note("retest_pause_register: REPAIR SOFT re-tests March C, then the 9N March with pause 12");
  watch('{15});
  take(64'h4000000000000000, RC_OK, soft_payload(1, 0, 0), soft_cmd);
  unwatch();
  expect_verdict_record(soft_cmd, 15, VD_CLEAN, 1, 4'h0, 9'h000, 0, "REPAIR SOFT");
  expect_jobs(15, 2, "REPAIR SOFT");
  expect_first_write(15, 1, 0, '0, "9N March re-test");
  expect_op_count(15, 1, 12 * words, "9N March re-test");
  expect_gap(15, 1, 9 * words, 13, "9N March re-test, first pause");
  expect_gap(15, 1, 11 * words, 13, "9N March re-test, second pause");
  expect_reported_spares(analyze_cmd, 15, "after REPAIR SOFT");
  finish("retest_pause_register");
endtask

// Two memories with two slots each: mem 15 fails alg 3 from entries 6 and
// 10, mem 4 fails the 9N March and alg 3 from entry 10. The slot 0 pass runs
// alg 3 on mem 15 and the 9N March on mem 4, and the slot 1 pass alg 3 from
// entry 10 with pause 20 on both.
task automatic test_retest_slots();
  cmd_rec      analyze_cmd;
  cmd_rec      soft_cmd;
  int unsigned words15 = mem_words(15);
  int unsigned words4  = mem_words(4);
  repair_setup();

  tb_note("retest_slots: mem 15 stuck at 0 in bit 5 of 0x050, mem 4 in bit 3 of 0x034");
  inject(15, stuck_at(12'h050, 5, 1'b0));
  inject(4, stuck_at(12'h034, 3, 1'b0));
  load_retest_microcode(1);
  failing_run(64'h1E60043C00000024, run_mem(15, 3, 0, 'h1, 0, 9, 6));
  failing_run(run_word(run_mem(15, 3, 0, 'h1, 0, 20, 10)), run_mem(15, 3, 0, 'h1, 0, 20, 10));
  failing_run(run_word(run_mem(4, 1, 0, 'h1, 0, 12)), run_mem(4, 1, 0, 'h1, 0, 12));
  failing_run(run_word(run_mem(4, 3, 0, 'h1, 0, 20, 10)), run_mem(4, 3, 0, 'h1, 0, 20, 10));

  tb_note("retest_slots: ANALYZE of both groups");
  take(analyze_word(8'h03), RC_OK, analyze_payload(14, 2), analyze_cmd);
  expect_verdict_record(analyze_cmd, 15, VD_REPAIRABLE, 0, 4'h8, 9'h001, 0, "ANALYZE");
  expect_verdict_record(analyze_cmd, 4, VD_REPAIRABLE, 0, 4'hA, 9'h001, 0, "ANALYZE");

  tb_note("retest_slots: REPAIR SOFT runs the slot 0 pass, then the slot 1 pass");
  watch('{4, 15});
  take(64'h4000000000000000, RC_OK, soft_payload(2, 0, 0), soft_cmd);
  unwatch();
  expect_verdict_record(soft_cmd, 15, VD_CLEAN, 1, 4'h0, 9'h000, 0, "REPAIR SOFT");
  expect_verdict_record(soft_cmd, 4, VD_CLEAN, 1, 4'h0, 9'h000, 0, "REPAIR SOFT");
  expect_jobs(15, 2, "REPAIR SOFT");
  expect_jobs(4, 2, "REPAIR SOFT");
  expect_first_write(15, 0, 0, mem_mask(15), "slot 0 re-test, alg 3 from entry 6");
  expect_op_count(15, 0, 2 * words15, "slot 0 re-test, alg 3 from entry 6");
  expect_first_write(15, 1, pack_addr(15, 1, 63, 3), mem_mask(15),
                     "slot 1 re-test, alg 3 from entry 10");
  expect_gap(15, 1, words15, 21, "slot 1 re-test, alg 3 from entry 10");
  expect_first_write(4, 0, 0, '0, "slot 0 re-test, 9N March");
  expect_gap(4, 0, 9 * words4, 13, "slot 0 re-test, 9N March");
  expect_first_write(4, 1, pack_addr(4, 0, 99, 3), mem_mask(4), "slot 1 re-test, alg 3 from entry 10");
  expect_gap(4, 1, words4, 21, "slot 1 re-test, alg 3 from entry 10");
  expect_reported_spares(analyze_cmd, 15, "after REPAIR SOFT");
  expect_reported_spares(analyze_cmd, 4, "after REPAIR SOFT");
  finish("retest_slots");
endtask

// Three distinct failing settings of alg 1 and 3 on one memory, after a
// fourth that merges into the first: the third sets the lost flag, and
// REPAIR SOFT re-tests the two slots but counts the memory as not run.
task automatic test_retest_lost();
  cmd_rec analyze_cmd;
  cmd_rec soft_cmd;
  repair_setup();

  tb_note("retest_lost: mem 15 stuck at 0 in bit 5 of address 0x050");
  inject(15, stuck_at(12'h050, 5, 1'b0));
  load_retest_microcode(0);
  failing_run(64'h1E60043C00000024, run_mem(15, 3, 0, 'h1, 0, 9, 6));
  failing_run(run_word(run_mem(15, 3, 0, 'h4, 0, 9, 6)), run_mem(15, 3, 0, 'h4, 0, 9, 6));
  failing_run(run_word(run_mem(15, 3, 0, 'h1, 0, 30, 6)), run_mem(15, 3, 0, 'h1, 0, 30, 6));
  failing_run(64'h1A00043C00000030, run_mem(15, 1, 0, 'h1, 0, 12));

  tb_note("retest_lost: ANALYZE of group 1 shows the lost flag");
  take(64'h3000000800000000, RC_OK, analyze_payload(7, 1), analyze_cmd);
  expect_verdict_record(analyze_cmd, 15, VD_REPAIRABLE, 0, 4'h8, 9'h005, 1, "ANALYZE");

  tb_note("retest_lost: REPAIR SOFT re-tests both slots and counts mem 15 as not run");
  watch('{15});
  take(64'h4000000000000000, RC_NOT_TESTED, soft_payload(0, 0, 1), soft_cmd);
  unwatch();
  expect_verdict_record(soft_cmd, 15, VD_REPAIRABLE, 0, 4'h8, 9'h005, 1, "REPAIR SOFT");
  expect_jobs(15, 2, "REPAIR SOFT");
  expect_op_count(15, 0, 2 * 2 * mem_words(15), "slot 0 re-test, backgrounds 0 and 2");
  expect_op_count(15, 1, 2 * mem_words(15), "slot 1 re-test, pause 30");
  expect_reported_spares(analyze_cmd, 15, "after REPAIR SOFT");
  finish("retest_lost");
endtask

// A transparent RUN fails. REPAIR SOFT has nothing to re-test, still shifts
// the allocation into the chain and counts the memory as not run.
task automatic test_retest_shift();
  cmd_rec analyze_cmd;
  cmd_rec soft_cmd;
  repair_setup();

  tb_note("retest_shift: mem 4 stuck at 1 in bit 3 of address 0x034");
  inject(4, stuck_at(12'h034, 3, 1'b1));
  failing_run(64'h1C08001000000000, run_mem(4, 2, 1, 0));

  tb_note("retest_shift: ANALYZE of group 0");
  take(64'h3000000400000000, RC_OK, analyze_payload(7, 1), analyze_cmd);
  expect_verdict_record(analyze_cmd, 4, VD_REPAIRABLE, 0, 4'h4, 9'(every_background()), 0,
                        "ANALYZE");

  tb_note("retest_shift: REPAIR SOFT shifts with no re-test");
  watch('{4});
  take(64'h4000000000000000, RC_NOT_TESTED, soft_payload(0, 0, 1), soft_cmd);
  unwatch();
  expect_verdict_record(soft_cmd, 4, VD_REPAIRABLE, 0, 4'h4, 9'(every_background()), 0,
                        "REPAIR SOFT");
  expect_jobs(4, 0, "REPAIR SOFT");
  expect_reported_spares(analyze_cmd, 4, "after REPAIR SOFT");
  finish("retest_shift");
endtask

// Alg 3 from entry 0 as up(w1), up(r1), or as up(w0), up(r0)
task automatic load_ones_microcode();
  env.write_microcode(0, 18'h00003);
  env.write_microcode(1, 18'h20001);
endtask

task automatic load_zeros_microcode();
  env.write_microcode(0, 18'h00002);
  env.write_microcode(1, 18'h20000);
endtask

// The model's view of one memory after REPAIR SOFT against the scenario
function automatic void expect_soft_outcome(int unsigned mem, bit repaired, bit not_run, bit lost,
                                            string what);
  bit seen_repaired = env.rep.soft_repaired[mem];
  bit seen_not_run  = env.rep.soft_not_run[mem];
  bit seen_lost     = env.rep.lost(mem);
  if (seen_repaired != repaired || seen_not_run != not_run || seen_lost != lost)
    tb_error($sformatf("%s: the model gives mem %0d repaired %0d, not run %0d, lost %0d, the scenario expects %0d, %0d, %0d",
                       what, mem, seen_repaired, seen_not_run, seen_lost, repaired, not_run, lost));
  else
    tb_note($sformatf("%s: the model gives mem %0d repaired %0d, not run %0d, lost %0d in %0d rounds",
                      what, mem, repaired, not_run, lost, env.rep.soft_round));
endfunction

// Memory 15 fails alg 3 with a cell stuck at 0, and both of its spares have
// a bad cell on that line. The microcode is written between the failing RUN
// and REPAIR SOFT, so the slot is stale: the memory is shifted with no
// re-test and counts as not run with the lost flag, and the RUN of the
// failing setting then fails on the spare row and merges into the stale
// slot. With no write between them, the re-test repeats the failing code,
// finds the spare row's cell, and a spare column takes the bit in the second
// round.
task automatic test_retest_ucode();
  word64_t analyze_command = 64'h3000000800000000;
  word64_t soft_command = 64'h4000000000000000;
  word64_t failing_command = 64'h1E00043C00000024;
  cmd_rec  analyze_cmd;
  cmd_rec  soft_cmd;
  cmd_rec  run_cmd;
  repair_setup();

  tb_note("retest_ucode: mem 15 stuck at 0 in bit 5 of 0x050, spare row 0 in bit 7 of its column-0 word, spare column 0 at 0x050");
  inject(15, stuck_at(12'h050, 5, 1'b0));
  inject(15, spare_row_stuck(0, 0, 7, 1'b0));
  inject(15, spare_col_stuck(0, 12'h050, 1'b0));

  tb_note("retest_ucode: up(w1), up(r1) from entry 0 fails");
  load_ones_microcode();
  failing_run(failing_command, run_mem(15, 3, 0, 'h1, 0, 9, 0));
  take(analyze_command, RC_OK, analyze_payload(7, 1), analyze_cmd);
  expect_verdict_record(analyze_cmd, 15, VD_REPAIRABLE, 0, 4'h8, 9'h001, 0, "ANALYZE");

  tb_note("retest_ucode: up(w0), up(r0) written, then REPAIR SOFT shifts mem 15 with no re-test");
  load_zeros_microcode();
  watch('{15});
  take(soft_command, RC_NOT_TESTED, soft_payload(0, 0, 1), soft_cmd);
  unwatch();
  expect_soft_outcome(15, 0, 1, 1, "REPAIR SOFT after the microcode write");
  expect_verdict_record(soft_cmd, 15, VD_REPAIRABLE, 0, 4'h8, 9'h001, 1, "REPAIR SOFT");
  expect_jobs(15, 0, "REPAIR SOFT");
  expect_reported_spares(analyze_cmd, 15, "after REPAIR SOFT");

  tb_note("retest_ucode: up(w1), up(r1) written again, and the failing setting fails on the spare row");
  load_ones_microcode();
  take(failing_command, RC_FAIL, run_payload(1, 1, 0), run_cmd);
  env.check_results();
  if (run_cmd.run == null || !run_cmd.run.failed[15])
    tb_error("retest_ucode: the model does not fail mem 15 in the RUN of the failing setting");
  else
    tb_note($sformatf("retest_ucode: the model fails mem 15, verdict now %s",
                      env.rep.image[15].verdict.name()));

  tb_note("retest_ucode: the new fail merges into the stale slot, so ANALYZE still shows the lost flag");
  take(analyze_command, RC_OK, analyze_payload(7, 1), analyze_cmd);
  expect_verdict_record(analyze_cmd, 15, VD_REPAIRABLE, 0, 4'h8, 9'h001, 1, "ANALYZE after the RUN");

  // Same input with no microcode write between the failing RUN and REPAIR SOFT
  tb_note("retest_ucode: FUSE LOAD of the empty fuses clears the image and the repair ports");
  command_expect(op_word(OP_FUSE_LOAD), 400_000);
  env.check_fuse_status("after FUSE LOAD");
  tb_note("retest_ucode: no write before REPAIR SOFT, so the re-test repeats up(w1), up(r1)");
  failing_run(failing_command, run_mem(15, 3, 0, 'h1, 0, 9, 0));
  take(analyze_command, RC_OK, analyze_payload(7, 1), analyze_cmd);
  expect_verdict_record(analyze_cmd, 15, VD_REPAIRABLE, 0, 4'h8, 9'h001, 0, "ANALYZE, no write");
  watch('{15});
  take(soft_command, RC_OK, soft_payload(1, 0, 0), soft_cmd);
  unwatch();
  expect_soft_outcome(15, 1, 0, 0, "REPAIR SOFT, no write");
  if (env.rep.soft_round != 2)
    tb_error($sformatf("retest_ucode: the model ran %0d rounds, the scenario expects 2", env.rep.soft_round));
  expect_verdict_record(soft_cmd, 15, VD_CLEAN, 1, 4'h0, 9'h000, 0, "REPAIR SOFT, no write");
  expect_jobs(15, 2, "REPAIR SOFT, no write");
  expect_first_write(15, 0, 0, mem_mask(15), "round 1 re-test with the failing code");
  expect_first_write(15, 1, 0, mem_mask(15), "round 2 re-test with the failing code");

  tb_note("retest_ucode: the failing setting passes on the repaired memory");
  take(failing_command, RC_OK, run_payload(1, 0, 0), run_cmd);
  env.check_results();
  finish("retest_ucode");
endtask

// Memory 15 fails alg 3 from entry 0, and a write then drops the last flag of
// entry 1. No entry after it was written, so the code has no end. The stale
// slot must not be re-tested: REPAIR SOFT shifts the memory with no job and
// counts it as not run.
task automatic test_retest_ucode_unterminated();
  word64_t failing_command = 64'h1E00043C00000024;
  cmd_rec  analyze_cmd;
  cmd_rec  soft_cmd;
  cmd_rec  run_cmd;
  repair_setup();

  tb_note("retest_ucode_unterminated: mem 15 stuck at 0 in bit 5 of 0x050, good spares");
  inject(15, stuck_at(12'h050, 5, 1'b0));

  tb_note("retest_ucode_unterminated: up(w1), up(r1) from entry 0 fails");
  load_ones_microcode();
  failing_run(failing_command, run_mem(15, 3, 0, 'h1, 0, 9, 0));
  take(64'h3000000800000000, RC_OK, analyze_payload(7, 1), analyze_cmd);
  expect_verdict_record(analyze_cmd, 15, VD_REPAIRABLE, 0, 4'h8, 9'h001, 0, "ANALYZE");

  tb_note("retest_ucode_unterminated: UCODE[1] = 0x00001 drops the last flag");
  env.write_microcode(1, 18'h00001);

  tb_note("retest_ucode_unterminated: REPAIR SOFT completes with mem 15 not run and no re-test");
  watch('{15});
  take(64'h4000000000000000, RC_NOT_TESTED, soft_payload(0, 0, 1), soft_cmd, 400_000);
  unwatch();
  expect_soft_outcome(15, 0, 1, 1, "REPAIR SOFT");
  expect_verdict_record(soft_cmd, 15, VD_REPAIRABLE, 0, 4'h8, 9'h001, 1, "REPAIR SOFT");
  expect_jobs(15, 0, "REPAIR SOFT");
  expect_reported_spares(analyze_cmd, 15, "after REPAIR SOFT");

  tb_note("retest_ucode_unterminated: a RUN of the code with no end is refused");
  take(failing_command, RC_INVALID, '0, run_cmd);

  tb_note("retest_ucode_unterminated: with the last flag back, the failing setting passes on the shifted spare");
  env.write_microcode(1, 18'h20001);
  take(failing_command, RC_OK, run_payload(1, 0, 0), run_cmd);
  env.check_results();
  finish("retest_ucode_unterminated");
endtask

// The model's stale mark of one slot against the scenario
function automatic void expect_stale(int unsigned mem, int unsigned slot, bit stale, string what);
  if (!env.rep.image[mem].slot[slot].used)
    tb_error($sformatf("%s: the model holds no setting in slot %0d of mem %0d", what, slot, mem));
  else if (env.rep.stale(mem, slot) != stale)
    tb_error($sformatf("%s: the model gives slot %0d of mem %0d stale %0d, the scenario expects %0d",
                       what, slot, mem, env.rep.stale(mem, slot), stale));
  else
    tb_note($sformatf("%s: slot %0d of mem %0d, start %0d pause %0d backgrounds 0x%0h, %s", what,
                      slot, mem, env.rep.image[mem].slot[slot].start,
                      env.rep.image[mem].slot[slot].pause, env.rep.image[mem].slot[slot].bg_mask,
                      stale ? "stale" : "not stale"));
endfunction

// The model's lost flag of one memory against the scenario
function automatic void expect_lost(int unsigned mem, bit lost, string what);
  if (env.rep.lost(mem) != lost)
    tb_error($sformatf("%s: the model gives mem %0d lost %0d, the scenario expects %0d", what, mem,
                       env.rep.lost(mem), lost));
  else tb_note($sformatf("%s: the model gives mem %0d lost %0d", what, mem, lost));
endfunction

// Memory 15 fails alg 3 from entry 0, and a write of UCODE[0] with the value
// it already holds makes that slot stale. Memory 4 then fails the same
// setting, and memory 15 the same code with pause 20, both in slots that are
// not stale. Memory 15 fails its stale setting once more with two
// backgrounds, which merge into the stale slot. REPAIR SOFT re-tests slot 0 of
// memory 4 and slot 1 of memory 15 only: memory 4 is repaired, and memory 15
// passes but counts as not run.
task automatic test_retest_ucode_slots();
  word64_t failing_command = 64'h1E00043C00000024;
  cmd_rec  analyze_cmd;
  cmd_rec  soft_cmd;
  repair_setup();

  tb_note("retest_ucode_slots: mem 15 stuck at 0 in bit 5 of 0x050, mem 4 in bit 3 of 0x034, good spares");
  inject(15, stuck_at(12'h050, 5, 1'b0));
  inject(4, stuck_at(12'h034, 3, 1'b0));

  tb_note("retest_ucode_slots: up(w1), up(r1) from entry 0 fails on mem 15");
  load_ones_microcode();
  failing_run(failing_command, run_mem(15, 3, 0, 'h1, 0, 9, 0));
  expect_stale(15, 0, 0, "before the write");

  tb_note("retest_ucode_slots: UCODE[0] = 0x00003 again, the value it holds");
  env.write_microcode(0, 18'h00003);
  expect_stale(15, 0, 1, "after the write");

  tb_note("retest_ucode_slots: the same setting fails on mem 4, the same code with pause 20 on mem 15");
  failing_run(run_word(run_mem(4, 3, 0, 'h1, 0, 9, 0)), run_mem(4, 3, 0, 'h1, 0, 9, 0));
  failing_run(run_word(run_mem(15, 3, 0, 'h1, 0, 20, 0)), run_mem(15, 3, 0, 'h1, 0, 20, 0));
  expect_stale(4, 0, 0, "slot taken after the write");
  expect_stale(15, 1, 0, "slot taken after the write");

  tb_note("retest_ucode_slots: the stale setting fails on mem 15 with backgrounds 0 and 1 and merges");
  failing_run(run_word(run_mem(15, 3, 0, 'h3, 0, 9, 0)), run_mem(15, 3, 0, 'h3, 0, 9, 0));
  expect_stale(15, 0, 1, "after the merge");

  tb_note("retest_ucode_slots: ANALYZE of both groups, mem 15 with the lost flag");
  take(analyze_word(8'h03), RC_OK, analyze_payload(14, 2), analyze_cmd);
  expect_verdict_record(analyze_cmd, 4, VD_REPAIRABLE, 0, 4'h8, 9'h001, 0, "ANALYZE");
  expect_verdict_record(analyze_cmd, 15, VD_REPAIRABLE, 0, 4'h8, 9'h003, 1, "ANALYZE");

  tb_note("retest_ucode_slots: REPAIR SOFT re-tests slot 0 of mem 4 and slot 1 of mem 15");
  watch('{4, 15});
  take(op_word(OP_REPAIR_SOFT), RC_NOT_TESTED, soft_payload(1, 0, 1), soft_cmd);
  unwatch();
  expect_soft_outcome(4, 1, 0, 0, "REPAIR SOFT");
  expect_soft_outcome(15, 0, 1, 1, "REPAIR SOFT");
  expect_verdict_record(soft_cmd, 4, VD_CLEAN, 1, 4'h0, 9'h000, 0, "REPAIR SOFT");
  expect_verdict_record(soft_cmd, 15, VD_REPAIRABLE, 0, 4'h8, 9'h003, 1, "REPAIR SOFT");
  expect_jobs(4, 1, "REPAIR SOFT");
  expect_jobs(15, 1, "REPAIR SOFT");
  expect_first_write(4, 0, 0, mem_mask(4), "slot 0 re-test of mem 4");
  expect_op_count(4, 0, 2 * mem_words(4), "slot 0 re-test of mem 4");
  expect_first_write(15, 0, 0, mem_mask(15), "slot 1 re-test of mem 15");
  expect_op_count(15, 0, 2 * mem_words(15), "slot 1 re-test of mem 15, one background");
  expect_reported_spares(analyze_cmd, 4, "after REPAIR SOFT");
  expect_reported_spares(analyze_cmd, 15, "after REPAIR SOFT");
  finish("retest_ucode_slots");
endtask

// Memories 15 and 4 fail alg 3 from entry 0 and March C. Memory 4 fails in
// two bits of one word, so it must take the spare row, and the spare row's
// own cell in bit 6 of its column-1 word is stuck at 0. A CONFIG write of
// UCODE[20], which the code does not reach, makes the slots of both memories
// stale. REPAIR SOFT re-tests March C alone. Memory 15 passes in round 1, and
// memory 4 fails on the spare row, takes the spare column and passes in round
// 2. Both count as not run.
task automatic test_retest_ucode_march();
  word64_t     failing_command = 64'h1E00043C00000024;
  word64_t     march_command = 64'h1800043C00000014;
  int unsigned word4 = pack_addr(4, 0, 20, 2);
  cmd_rec      analyze_cmd;
  cmd_rec      soft_cmd;
  repair_setup();

  tb_note("retest_ucode_march: mem 15 stuck at 0 in bit 5 of 0x050, good spares");
  inject(15, stuck_at(12'h050, 5, 1'b0));
  tb_note($sformatf("retest_ucode_march: mem 4 stuck at 0 in bits 3 and 9 of 0x%03h, spare row 0 in bit 6 of its column-1 word",
                    word4));
  inject(4, stuck_at(word4, 3, 1'b0));
  inject(4, stuck_at(word4, 9, 1'b0));
  inject(4, spare_row_stuck(0, 1, 6, 1'b0));

  tb_note("retest_ucode_march: up(w1), up(r1) from entry 0 and March C fail on both memories");
  load_ones_microcode();
  failing_run(failing_command, run_mem(15, 3, 0, 'h1, 0, 9, 0));
  failing_run(march_command, run_mem(15, 0, 0, 'h1, 0, 5));
  failing_run(run_word(run_mem(4, 3, 0, 'h1, 0, 9, 0)), run_mem(4, 3, 0, 'h1, 0, 9, 0));
  failing_run(run_word(run_mem(4, 0, 0, 'h1, 0, 5)), run_mem(4, 0, 0, 'h1, 0, 5));

  tb_note("retest_ucode_march: CONFIG writes UCODE[20], outside the code");
  command_expect(config_word(REG_UCODE_BASE + 12'(4 * 20), 32'h0002_0000));
  expect_stale(15, 0, 1, "after the CONFIG");
  expect_stale(4, 0, 1, "after the CONFIG");

  tb_note("retest_ucode_march: ANALYZE of both groups, both with the lost flag");
  take(analyze_word(8'h03), RC_OK, analyze_payload(14, 2), analyze_cmd);
  expect_verdict_record(analyze_cmd, 15, VD_REPAIRABLE, 0, 4'h9, 9'h001, 1, "ANALYZE");
  expect_verdict_record(analyze_cmd, 4, VD_REPAIRABLE, 0, 4'h9, 9'h001, 1, "ANALYZE");

  tb_note("retest_ucode_march: REPAIR SOFT re-tests March C only, mem 4 in two rounds");
  watch('{4, 15});
  take(op_word(OP_REPAIR_SOFT), RC_NOT_TESTED, soft_payload(0, 0, 2), soft_cmd);
  unwatch();
  expect_soft_outcome(15, 0, 1, 1, "REPAIR SOFT");
  expect_soft_outcome(4, 0, 1, 1, "REPAIR SOFT");
  if (env.rep.soft_round != 2)
    tb_error($sformatf("retest_ucode_march: the model ran %0d rounds, the scenario expects 2",
                       env.rep.soft_round));
  expect_verdict_record(soft_cmd, 15, VD_REPAIRABLE, 0, 4'h9, 9'h001, 1, "REPAIR SOFT");
  expect_verdict_record(soft_cmd, 4, VD_REPAIRABLE, 0, 4'h9, 9'h001, 1, "REPAIR SOFT");
  expect_jobs(15, 1, "REPAIR SOFT");
  expect_jobs(4, 2, "REPAIR SOFT");
  expect_first_write(15, 0, 0, '0, "March C re-test of mem 15");
  expect_op_count(15, 0, 10 * mem_words(15), "March C re-test of mem 15");
  expect_first_write(4, 0, 0, '0, "round 1 March C re-test of mem 4");
  expect_op_count(4, 0, 10 * mem_words(4), "round 1 March C re-test of mem 4");
  expect_first_write(4, 1, 0, '0, "round 2 March C re-test of mem 4");
  expect_op_count(4, 1, 10 * mem_words(4), "round 2 March C re-test of mem 4");
  expect_reported_spares(analyze_cmd, 15, "after REPAIR SOFT");
  expect_port(4, 1, line_of(0, 20), 1, 6);
  finish("retest_ucode_march");
endtask

// Writes that reach no slot of alg 3. Memory 13 fails March C and the 9N
// March, and an APB write of the microcode follows, which leaves its 9N March
// slot alone. Memory 15 then fails alg 3 from entry 0. An APB write of
// UCODE[0] during a RUN is refused, a CONFIG of UCODE[0] queued behind a RUN
// is removed by ABORT, and during INFIELD on group 0 a CONFIG of UCODE[0]
// completes with BUSY and an APB write is refused. None of them writes, so
// REPAIR SOFT re-tests every setting and repairs both memories, and an APB
// write during its March C pass is refused too.
task automatic test_retest_ucode_kept();
  word64_t     failing_command = 64'h1E00043C00000024;
  word64_t     ucode_config = config_word(REG_UCODE_BASE, 32'h0000_0002);
  int unsigned word13 = pack_addr(13, 0, 7, 3);
  run_args_t   passing = run_mem(8, 0, 0, 'h1);
  cmd_rec      analyze_cmd;
  cmd_rec      soft_cmd;
  cmd_rec      run_cmd;
  cmd_rec      config_cmd;
  cmd_rec      abort_cmd;
  bit          error;
  repair_setup();

  tb_note($sformatf("retest_ucode_kept: mem 13 stuck at 0 in bit 11 of 0x%03h, mem 15 in bit 5 of 0x050",
                    word13));
  inject(13, stuck_at(word13, 11, 1'b0));
  inject(15, stuck_at(12'h050, 5, 1'b0));

  tb_note("retest_ucode_kept: March C and the 9N March with pause 12 fail on mem 13");
  failing_run(run_word(run_mem(13, 0, 0, 'h1, 0, 5)), run_mem(13, 0, 0, 'h1, 0, 5));
  failing_run(run_word(run_mem(13, 1, 0, 'h1, 0, 12)), run_mem(13, 1, 0, 'h1, 0, 12));

  tb_note("retest_ucode_kept: up(w1), up(r1) written, which leaves the 9N March slot of mem 13 alone");
  load_ones_microcode();
  expect_lost(13, 0, "after the write");
  failing_run(failing_command, run_mem(15, 3, 0, 'h1, 0, 9, 0));

  tb_note("retest_ucode_kept: an APB write of UCODE[0] during a RUN of mem 8 is refused");
  env.issue_run(passing, run_cmd);
  wait_busy(8);
  env.apb.write(REG_UCODE_BASE, 32'h0000_0002, error);
  if (!error) tb_error("retest_ucode_kept: APB write to UCODE during a RUN answered without pslverr");
  env.drain(2_000_000, "RUN of mem 8");
  env.check_results();
  env.apb.expect_read(REG_UCODE_BASE, 32'h8000_0003);
  expect_stale(15, 0, 0, "after the refused APB write");

  tb_note("retest_ucode_kept: a CONFIG of UCODE[0] behind a RUN of mem 8, removed by ABORT");
  env.issue_run(passing, run_cmd);
  env.issue(ucode_config, config_cmd);
  wait_busy(8);
  env.issue(op_word(OP_ABORT), abort_cmd);
  wait_all_idle(STOP_BOUND, "ABORT");
  env.drain(40_000, "ABORT of the RUN and the CONFIG");
  env.check_results();
  if (config_cmd.completion_seen != completion(OP_CONFIG, RC_ABORTED))
    tb_error($sformatf("retest_ucode_kept: the CONFIG completed as %s, the scenario expects ABORTED",
                       rec_text(config_cmd.completion_seen)));
  env.apb.expect_read(REG_UCODE_BASE, 32'h8000_0003);
  expect_stale(15, 0, 0, "after the CONFIG removed by ABORT");

  // The in-field model checks every word at the end of a window, so it takes
  // the contents just before the mode and stops before the re-tests
  tb_note("retest_ucode_kept: INFIELD on group 0, where a CONFIG of UCODE[0] is BUSY and an APB write refused");
  infield_setup();
  infield_start(8'h01, 64, 1000);
  infield_wait_periods(2);
  infield_expect(ucode_config, RC_BUSY, "CONFIG of UCODE[0]");
  env.apb.write(REG_UCODE_BASE, 32'h0000_0002, error);
  if (!error) tb_error("retest_ucode_kept: APB write to UCODE during INFIELD answered without pslverr");
  env.apb.expect_read(REG_UCODE_BASE, 32'h8000_0003);
  infield_stop("after ABORT");
  env.infield.tracking = 0;
  expect_stale(15, 0, 0, "after INFIELD");
  expect_lost(13, 0, "after INFIELD");
  expect_lost(15, 0, "after INFIELD");

  tb_note("retest_ucode_kept: ANALYZE of group 1, no lost flag");
  take(analyze_word(8'h02), RC_OK, analyze_payload(6, 2), analyze_cmd);
  expect_verdict_record(analyze_cmd, 13, VD_REPAIRABLE, 0, 4'h3, 9'h001, 0, "ANALYZE");
  expect_verdict_record(analyze_cmd, 15, VD_REPAIRABLE, 0, 4'h8, 9'h001, 0, "ANALYZE");

  tb_note("retest_ucode_kept: REPAIR SOFT re-tests March C and the 9N March of mem 13 and alg 3 of mem 15");
  watch('{13, 15});
  env.issue(op_word(OP_REPAIR_SOFT), soft_cmd);

  // Write UCODE[0] during the March C pass, ahead of the slot pass of mem 15
  wait_busy(13);
  env.apb.write(REG_UCODE_BASE, 32'h0000_0002, error);
  if (!error) tb_error("retest_ucode_kept: APB write to UCODE during REPAIR SOFT answered without pslverr");
  env.drain(2_000_000, "REPAIR SOFT");
  unwatch();
  if (!soft_cmd.completed) tb_error("retest_ucode_kept: REPAIR SOFT has no completion");
  else if (soft_cmd.completion_seen != completion(OP_REPAIR_SOFT, RC_OK, soft_payload(2, 0, 0)))
    tb_error($sformatf("retest_ucode_kept: REPAIR SOFT completed as %s, the scenario expects %s",
                       rec_text(soft_cmd.completion_seen),
                       rec_text(completion(OP_REPAIR_SOFT, RC_OK, soft_payload(2, 0, 0)))));
  env.apb.expect_read(REG_UCODE_BASE, 32'h8000_0003);
  expect_soft_outcome(13, 1, 0, 0, "REPAIR SOFT");
  expect_soft_outcome(15, 1, 0, 0, "REPAIR SOFT");
  expect_verdict_record(soft_cmd, 13, VD_CLEAN, 1, 4'h0, 9'h000, 0, "REPAIR SOFT");
  expect_verdict_record(soft_cmd, 15, VD_CLEAN, 1, 4'h0, 9'h000, 0, "REPAIR SOFT");
  expect_jobs(13, 2, "REPAIR SOFT");
  expect_jobs(15, 1, "REPAIR SOFT");
  expect_first_write(13, 0, 0, '0, "March C re-test of mem 13");
  expect_gap(13, 1, 9 * mem_words(13), 13, "9N March re-test of mem 13, first pause");
  expect_first_write(15, 0, 0, mem_mask(15), "alg 3 re-test of mem 15");
  expect_reported_spares(analyze_cmd, 13, "after REPAIR SOFT");
  expect_reported_spares(analyze_cmd, 15, "after REPAIR SOFT");
  finish("retest_ucode_kept");
endtask
