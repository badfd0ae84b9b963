// Fuse program and load

task automatic fuse_program(longint unsigned limit = 400_000);
  efuse_registry.allowed = 1;
  command_expect(op_word(OP_FUSE_PROGRAM), limit);
  env.check_fuse_status("after FUSE PROGRAM");
endtask

task automatic fuse_load(longint unsigned limit = 400_000);
  command_expect(op_word(OP_FUSE_LOAD), limit);
  env.check_fuse_status("after FUSE LOAD");
endtask

// Remove power and bring the block up again: the fuses keep their contents,
// the memories keep theirs, and the repair is loaded from the fuses
task automatic power_cycle(int unsigned prog = 20, int unsigned sense = 4,
                           logic [31:0] retry = 32'h33);
  tb_note("power cycle");
  env.drain(20_000, "commands before power-down");

  // Stop functional traffic, which the agents do not follow while the block is
  // powered down
  traffic(0);
  wait_cycles(20);
  power_on();
  env.forget_all();
  env.check_fuse_status("after por_n");
  set_fuse_timing(prog, sense, retry);
  traffic(10);
endtask

// Segment that the next FUSE PROGRAM should write, and where
function automatic int unsigned next_segment(output logic [15:0] words[$]);
  logic [15:0] cells[FUSE_WORDS];
  int unsigned records;
  env.fuse_cells(cells);
  env.rep.segment_words(words, records);
  return nmb_ref_pkg::list_end(cells);
endfunction

// Segment of one record that repairs row 3 of mem 3 with spare row 0, as a
// part leaves wafer sort with it. The CRC comes from a separate CRC-CCITT
// routine.
function automatic void preload_row_repair(int unsigned first);
  logic [15:0] words[$];
  words = '{16'h8001, 16'h4060, 16'h0003, 16'hB5F5, 16'h0007};
  foreach (words[i]) efuse_registry.cells[first+i] = words[i];
endfunction

function automatic void expect_load(int unsigned applied, int unsigned skipped,
                                    int unsigned loads, bit failed = 0);
  if (env.rep.applied != applied || env.rep.skipped != skipped || env.rep.loads_made != loads ||
      env.rep.load_failed != failed)
    tb_error($sformatf("model load: %0d applied, %0d skipped, %0d loads, failed %0d; the scenario expects %0d, %0d, %0d, %0d",
                       env.rep.applied, env.rep.skipped, env.rep.loads_made, env.rep.load_failed,
                       applied, skipped, loads, failed));
endfunction

// Program, then power up from the fuses and test
task automatic test_fuse_power_up();
  logic [15:0] words[$];
  logic [15:0] known[$];
  repair_setup(DEFAULT_FUSE_PROG, DEFAULT_FUSE_SENSE);
  traffic(10);

  tb_note("fuse_power_up: repair row 3 of mem 3, burn it with the default timing");
  fail_row(3, 0, 3, 2, 5);
  repair_cycle(run_mem(3, 0, 0, 'b1));

  // Segment worked out by hand, with the CRC of a separate CRC-CCITT routine
  known = '{16'h8001, 16'h4060, 16'h0003, 16'hB5F5, 16'h0007};
  if (next_segment(words) != 0 || words != known)
    tb_error("model segment for mem 3 row 3 differs from the known answer");
  fuse_program(1_000_000);

  tb_note("fuse_power_up: nothing left to burn");
  fuse_program();

  tb_note("fuse_power_up: repair a stuck I/O in mem 11, burn it with short timing");
  set_fuse_timing(20, 4, 32'h33);
  fail_column(11, 7, '{2, 9, 15});
  repair_cycle(run_mem(11, 0, 0, 'b1));
  fuse_program();
  analyze();

  power_cycle();
  expect_load(2, 0, 1);
  expect_port(3, 1, line_of(0, 3), 0, 0);
  expect_port(11, 0, 0, 1, 7);
  tb_note("fuse_power_up: the repaired memories pass after power-up");
  env.signed_run_and_check(run_groups(8'hFF, 0, 0, 'b110));
  expect_verdict(3, VD_CLEAN);
  expect_verdict(11, VD_CLEAN);
  analyze();

  tb_note("fuse_power_up: FUSE LOAD on command");
  fuse_load();
  expect_load(2, 0, 1);
  traffic(0);
  finish("fuse_power_up");
endtask

// One weak record bit fails the CRC of the first load only
task automatic test_fuse_crc_retry();
  int unsigned first = 0;
  repair_setup();
  traffic(10);

  tb_note("fuse_crc_retry: a part with row 3 of mem 3 repaired in its fuses");
  fail_row(3, 0, 3, 2, 5);
  preload_row_repair(first);
  power_cycle();
  expect_load(1, 0, 1);
  expect_port(3, 1, line_of(0, 3), 0, 0);

  tb_note("fuse_crc_retry: a record bit reads 0 in the first pair of reads of FUSE LOAD");
  efuse_registry.add_weak(weak_bit(first + 1, 14, 0, 1, 0, 2));
  env.fuse_failed_loads = 1;
  fuse_load();
  expect_load(1, 0, 2);
  expect_port(3, 1, line_of(0, 3), 0, 0);

  tb_note("fuse_crc_retry: the same at power-up");
  efuse_registry.add_weak(weak_bit(first + 1, 14, 0, 1, 0, 2));
  env.fuse_failed_loads = 1;
  power_cycle();
  expect_load(1, 0, 2);
  expect_port(3, 1, line_of(0, 3), 0, 0);

  tb_note("fuse_crc_retry: a bit that always reads wrong fails every load");
  efuse_registry.add_weak(weak_bit(first + 1, 14, 0, 1, 100));
  fuse_load();
  expect_load(0, 0, 3, 1);
  expect_port(3, 0, 0, 0, 0);
  if (repair_error !== 1'b1) tb_error("repair_error low after a failed FUSE LOAD");

  tb_note("fuse_crc_retry: the bit recovers and the next load passes");
  efuse_registry.clear_weak();
  fuse_load();
  expect_load(1, 0, 1);
  expect_port(3, 1, line_of(0, 3), 0, 0);
  if (repair_error !== 1'b0) tb_error("repair_error high after a good FUSE LOAD");
  env.run_and_check(run_mem(3, 0, 0, 'b1));
  expect_verdict(3, VD_CLEAN);
  traffic(0);
  finish("fuse_crc_retry");
endtask

// A committed segment whose commit mark reads partly clear is still applied
// after its CRC check (R2-5)
task automatic test_fuse_commit_weak();
  int unsigned first = 0;
  repair_setup();
  traffic(10);

  tb_note("fuse_commit_weak: a part with row 3 of mem 3 repaired in its fuses");
  fail_row(3, 0, 3, 2, 5);
  preload_row_repair(first);

  tb_note("fuse_commit_weak: commit bit 0 always reads 0");
  efuse_registry.add_weak(weak_bit(first + 4, 0, 0, 1, 100));
  fuse_load();
  expect_load(1, 0, 1);
  expect_port(3, 1, line_of(0, 3), 0, 0);
  power_cycle();
  expect_load(1, 0, 1);
  expect_port(3, 1, line_of(0, 3), 0, 0);

  tb_note("fuse_commit_weak: commit bits 0 and 2 always read 0");
  efuse_registry.add_weak(weak_bit(first + 4, 2, 0, 1, 100));
  fuse_load();
  expect_load(1, 0, 1);
  expect_port(3, 1, line_of(0, 3), 0, 0);
  env.run_and_check(run_mem(3, 0, 0, 'b1));
  expect_verdict(3, VD_CLEAN);
  traffic(0);
  finish("fuse_commit_weak");
endtask

// A segment cut off by a verify failure, then one cut off by ABORT, are
// skipped by FUSE LOAD, and the next FUSE PROGRAM appends after them (DR-7)
task automatic test_fuse_cut();
  logic [15:0] words[$];
  int unsigned first;
  int unsigned mark;
  cmd_rec      cmd;
  cmd_rec      abort_cmd;
  longint unsigned start;
  repair_setup(20, 4, 32'h32);
  traffic(10);

  tb_note("fuse_cut: a record bit that never takes its pulse");
  fail_row(3, 0, 3, 2, 5);
  repair_cycle(run_mem(3, 0, 0, 'b1));
  first = next_segment(words);
  efuse_registry.add_weak(weak_bit(first + 1, 14, 0, 1, 100));
  mark = efuse_registry.pulse_address.size();
  env.fuse_fail_next = 1;
  fuse_program();
  if (efuse_registry.pulses_on(first + 1, 14, mark) != 2)
    tb_error($sformatf("word %0d bit 14 took %0d pulses, expected 2 from FUSE_RETRY", first + 1,
                       efuse_registry.pulses_on(first + 1, 14, mark)));

  tb_note("fuse_cut: FUSE LOAD skips the uncommitted segment");
  fuse_load();
  expect_load(0, 1, 1);
  expect_port(3, 0, 0, 0, 0);

  tb_note("fuse_cut: repair again and ABORT in the middle of FUSE PROGRAM");
  repair_cycle(run_mem(3, 0, 0, 'b1));
  first = next_segment(words);
  mark = efuse_registry.pulse_address.size();
  efuse_registry.allowed = 1;
  env.issue(op_word(OP_FUSE_PROGRAM), cmd);
  start = cycle;
  while (efuse_registry.pulse_address.size() < mark + 8 && cycle - start < 100_000) @(posedge clk);
  env.issue(op_word(OP_ABORT), abort_cmd);
  env.drain(100_000, "FUSE PROGRAM and ABORT");
  wait_cycles(200);
  efuse_registry.allowed = 0;
  env.check_uncommitted(cmd, "aborted FUSE PROGRAM");

  tb_note("fuse_cut: FUSE LOAD skips both segments");
  fuse_load();
  expect_load(0, 2, 1);

  tb_note("fuse_cut: repair again, program and load");
  repair_cycle(run_mem(3, 0, 0, 'b1));
  fuse_program();
  fuse_load();
  expect_load(1, 2, 1);
  expect_port(3, 1, line_of(0, 3), 0, 0);
  power_cycle(20, 4, 32'h32);
  expect_load(1, 2, 1);
  env.run_and_check(run_mem(3, 0, 0, 'b1));
  expect_verdict(3, VD_CLEAN);
  traffic(0);
  finish("fuse_cut");
endtask

// A fuse array with no room for the next segment
task automatic test_fuse_full();
  logic [15:0] empty_segment[$];
  repair_setup();
  traffic(10);

  tb_note("fuse_full: 84 committed segments of no record fill words 0 to 251");
  empty_segment.push_back(FUSE_HEADER_MARK);
  for (int unsigned a = 0; a < 252; a += 3) begin
    efuse_registry.cells[a]   = FUSE_HEADER_MARK;
    efuse_registry.cells[a+1] = nmb_ref_pkg::fuse_crc(empty_segment);
    efuse_registry.cells[a+2] = 16'h0007;
  end
  power_cycle();
  expect_load(84, 0, 1);

  tb_note("fuse_full: a segment of one record does not fit");
  fail_row(3, 0, 3, 2, 5);
  repair_cycle(run_mem(3, 0, 0, 'b1));
  fuse_program();
  fuse_load();
  expect_load(84, 0, 1);
  expect_port(3, 0, 0, 0, 0);
  traffic(0);
  finish("fuse_full");
endtask

// Large build: a burned spare row later found dead is retired, and every
// collar of the chain is checked at power-up (DR-6)
task automatic test_fuse_retire();
  int unsigned old_row = 0;
  int unsigned new_row = 1;
  repair_setup();

  tb_note("fuse_retire: repair and burn row 3 of mem 1 and a stuck I/O of mem 3");
  fail_row(1, 0, 3, 2, 5);
  for (int unsigned r = 0; r < 16; r++) inject(3, stuck_at(pack_addr(3, 0, r, 2), 9, 1'b0));
  env.run_and_check(run_mem(1, 0, 0, 'b1));
  env.run_and_check(run_mem(3, 0, 0, 'b1));
  expect_verdict(3, VD_REPAIRABLE);
  analyze(8'h01);
  repair_soft();
  expect_verdict(3, VD_CLEAN);
  if (port_of(env.rep.collar[3]).col_en == '0 || env.port_seen[3].col_en == '0)
    tb_error("mem 3 has no spare column enabled after REPAIR SOFT");
  for (int unsigned s = 0; s < SPARE_ROWS; s++) begin
    if (env.rep.image[1].alloc.used[s]) begin
      old_row = s;
      new_row = 1 - s;
    end
  end
  expect_port(1, 1, line_of(0, 3), 0, 0, old_row);
  fuse_program();

  tb_note($sformatf("fuse_retire: spare row %0d goes dead", old_row));
  inject(1, spare_row_dead(old_row, 1'b1));
  env.run_and_check(run_mem(1, 0, 0, 'b1));
  expect_verdict(1, VD_REPAIRABLE);
  if (!env.rep.image[1].alloc.defective[old_row])
    tb_error($sformatf("model does not retire spare row %0d of mem 1", old_row));
  analyze(8'h01);
  repair_soft();
  expect_verdict(1, VD_CLEAN);
  expect_port(1, 1, line_of(0, 3), 0, 0, new_row);
  expect_port(1, 0, 0, 0, 0, old_row);

  tb_note("fuse_retire: burn the new repair and the retirement");
  fuse_program();
  power_cycle();
  expect_load(2, 0, 1);
  expect_port(1, 1, line_of(0, 3), 0, 0, new_row);
  expect_port(1, 0, 0, 0, 0, old_row);
  env.run_and_check(run_mem(1, 0, 1, 0));
  env.run_and_check(run_mem(3, 0, 0, 'b11));
  expect_verdict(1, VD_CLEAN);
  expect_verdict(3, VD_CLEAN);
  analyze(8'h01);
  finish("fuse_retire");
endtask

// rst_n alone in mid-traffic after a repair from the fuses: the repair port
// keeps its value, the data in the spare row survives, the fuses are not read
// again, and the rebuilt image keeps the burned flag (R2-1)
task automatic test_fuse_reset();
  repair_setup();
  traffic(10);

  tb_note("fuse_reset: a part with row 3 of mem 3 repaired in its fuses");
  fail_row(3, 0, 3, 2, 5);
  preload_row_repair(0);
  power_cycle();
  expect_port(3, 1, line_of(0, 3), 0, 0);

  tb_note("fuse_reset: functional traffic on the repaired row");
  env.agents[3].hot_addrs.delete();
  for (int unsigned c = 0; c < 4; c++) env.agents[3].hot_addrs.push_back(pack_addr(3, 0, 3, c));
  env.agents[3].hot_addrs.push_back(pack_addr(3, 0, 4, 0));
  traffic(40);
  wait_cycles(2000);

  for (int i = 0; i < 3; i++) begin
    tb_note($sformatf("fuse_reset: rst_n alone, pulse %0d", i));
    env.collector_on = 0;
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(2 + $urandom_range(6));
    release_rst_with_access();
    env.collector_on = 1;

    // A RUN pushed while the image is rebuilt waits for repair_ready
    if (i == 2) begin
      cmd_rec cmd;
      env.issue_run(run_mem(3, 0, 0, 'b1), cmd);
      env.drain(200_000, "RUN pushed right after rst_n");
    end
    wait_cycles(1500 + $urandom_range(1500));
    if (env.repair_settling) tb_error("repair_ready did not rise after rst_n");
    expect_port(3, 1, line_of(0, 3), 0, 0);
  end

  tb_note("fuse_reset: the rebuilt image keeps the burned flag and a RUN passes");
  set_fuse_timing(20, 4, 32'h33);
  analyze();
  env.run_and_check(run_mem(3, 0, 0, 'b1));
  expect_verdict(3, VD_CLEAN);
  traffic(0);
  finish("fuse_reset");
endtask
