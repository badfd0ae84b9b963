// Redundancy analysis and soft repair

// Turn on the repair checks and write the fuse timing
task automatic repair_setup(int unsigned prog = 20, int unsigned sense = 4,
                            logic [31:0] retry = 32'h33);
  env.repair_built = 1;
  env.collector_on = 1;
  set_fuse_timing(prog, sense, retry);
endtask

task automatic set_fuse_timing(int unsigned prog, int unsigned sense, logic [31:0] retry);
  env.apb.write_ok(REG_FUSE_PROG, 32'(prog));
  env.fuse_timing(REG_FUSE_PROG, 32'(prog));
  env.apb.write_ok(REG_FUSE_SENSE, 32'(sense));
  env.fuse_timing(REG_FUSE_SENSE, 32'(sense));
  env.apb.write_ok(REG_FUSE_RETRY, retry);
  env.fuse_timing(REG_FUSE_RETRY, retry);
endtask

// Row line of a memory as the repair port gives it
function automatic int unsigned line_of(int unsigned bank, int unsigned row);
  return (bank << ROW_W) | row;
endfunction

// A row that fails in two bits of one word, so it must take a spare row
function automatic void fail_row(int unsigned mem, int unsigned bank, int unsigned row,
                                 int unsigned first_bit, int unsigned second_bit);
  inject(mem, stuck_at(pack_addr(mem, bank, row, 1), first_bit, 1'b1));
  inject(mem, stuck_at(pack_addr(mem, bank, row, 1), second_bit, 1'b0));
endfunction

// A stuck I/O seen in several rows, so it must take a spare column
function automatic void fail_column(int unsigned mem, int unsigned bit_index,
                                    int unsigned rows[$]);
  foreach (rows[i]) inject(mem, stuck_at(pack_addr(mem, 0, rows[i], 0), bit_index, i % 2));
endfunction

task automatic analyze(int unsigned groups = 8'hFF);
  command_expect(analyze_word(groups), 200_000);
endtask

task automatic repair_soft(longint unsigned limit = 2_000_000);
  command_expect(op_word(OP_REPAIR_SOFT), limit);
endtask

// Test, analyse and repair in soft form
task automatic repair_cycle(run_args_t args);
  env.signed_run_and_check(args);
  analyze();
  repair_soft();
endtask

// Compare the model's verdict with the one the scenario was built for
function automatic void expect_verdict(int unsigned mem, verdict_e verdict);
  if (env.rep.image[mem].verdict != verdict)
    tb_error($sformatf("mem %0d: the model gives verdict %s, the scenario expects %s", mem,
                       env.rep.image[mem].verdict.name(), verdict.name()));
endfunction

// Check one spare row and one spare column of a repair port
function automatic void expect_port(int unsigned mem, bit row_en, int unsigned line, bit col_en,
                                    int unsigned bit_index, int unsigned row = 0,
                                    int unsigned col = 0);
  repair_port_t port = env.port_seen[mem];
  if (port.row_en[row] !== row_en || (row_en && port.row_addr[row] !== RADDR_W'(line)))
    tb_error($sformatf("mem %0d: spare row %0d enable %b line %0d, expected %b line %0d", mem, row,
                       port.row_en[row], port.row_addr[row], row_en, line));
  if (port.col_en[col] !== col_en || (col_en && port.col_bit[col] !== BIT_W'(bit_index)))
    tb_error($sformatf("mem %0d: spare column %0d enable %b bit %0d, expected %b bit %0d", mem,
                       col, port.col_en[col], port.col_bit[col], col_en, bit_index));
endfunction

task automatic test_repair();
  repair_setup();
  traffic(10);

  tb_note("repair: a failing row in mem 4, a stuck I/O in mem 11, both in mem 3");
  fail_row(4, 0, 3, 2, 5);
  fail_column(11, 7, '{2, 9, 15});
  fail_row(3, 1, 4, 0, 9);
  fail_column(3, 20, '{1, 7, 10});

  // A stuck I/O in every row of bank 0 and one more cell must not turn into
  // must-repair rows (DR-2)
  for (int unsigned r = 0; r < 16; r++) inject(12, stuck_at(pack_addr(12, 0, r, 3), 17, 1'b1));
  inject(12, stuck_at(pack_addr(12, 2, 5, 9), 4, 1'b0));
  env.signed_run_and_check(run_groups(8'hFF, 0, 0, 'b1));
  expect_verdict(4, VD_REPAIRABLE);
  expect_verdict(11, VD_REPAIRABLE);
  expect_verdict(3, VD_REPAIRABLE);
  expect_verdict(12, VD_REPAIRABLE);

  tb_note("repair: ANALYZE of group 0, then of every group");
  analyze(8'h01);
  analyze();

  tb_note("repair: REPAIR SOFT shifts the repairs and re-tests");
  repair_soft();
  expect_port(4, 1, line_of(0, 3), 0, 0);
  expect_port(11, 0, 0, 1, 7);
  expect_port(3, 1, line_of(1, 4), 1, 20);
  expect_port(12, 1, line_of(2, 5), 1, 17);
  for (int unsigned m = 0; m < NUM_MEMS; m++) expect_verdict(m, VD_CLEAN);

  tb_note("repair: two more backgrounds pass on the repaired memories");
  env.signed_run_and_check(run_groups(8'hFF, 0, 0, 'b110));
  for (int unsigned m = 0; m < NUM_MEMS; m++) expect_verdict(m, VD_CLEAN);
  analyze();

  tb_note("repair: REPAIR SOFT with nothing to repair");
  repair_soft();
  traffic(0);
  finish("repair_rows_cols");
endtask

// A spare row with one bad cell fails its re-test and a spare column takes
// the bit in the second round. A dead spare row leaves its memory with the
// spares exhausted.
task automatic test_repair_spare_row();
  repair_setup();
  traffic(10);

  tb_note("repair_spare_row: rows 3 of mem 4 and 4 of mem 11 fail, both spare rows are bad");
  fail_row(4, 0, 3, 2, 5);
  inject(4, spare_row_stuck(0, 1, 6, 1'b1));
  fail_row(11, 0, 4, 1, 8);
  inject(11, spare_row_dead(0, 1'b0));
  env.signed_run_and_check(run_groups(8'hFF, 0, 0, 'b1));
  expect_verdict(4, VD_REPAIRABLE);
  expect_verdict(11, VD_REPAIRABLE);
  analyze();

  tb_note("repair_spare_row: REPAIR SOFT, two rounds for mem 4");
  repair_soft();
  expect_verdict(4, VD_CLEAN);
  expect_verdict(11, VD_EXHAUSTED);
  expect_port(4, 1, line_of(0, 3), 1, 6);
  expect_port(11, 1, line_of(0, 4), 0, 0);
  if (env.rep.soft_round != 2) tb_error($sformatf("model ran %0d rounds, expected 2", env.rep.soft_round));

  tb_note("repair_spare_row: ANALYZE reports the exhausted memory");
  analyze();
  env.run_and_check(run_mem(4, 0, 1, 0));
  expect_verdict(4, VD_CLEAN);
  traffic(0);
  finish("repair_spare_row");
endtask

task automatic test_repair_verdicts();
  repair_setup();
  traffic(10);

  tb_note("repair_verdicts: three failing rows in mem 3, a stuck I/O in mem 11");
  fail_row(3, 0, 2, 1, 4);
  fail_row(3, 0, 5, 6, 11);
  fail_row(3, 0, 9, 13, 30);
  fail_column(11, 7, '{2, 9, 15});
  repair_cycle(run_groups(8'hFF, 0, 0, 'b1));
  expect_verdict(3, VD_UNREPAIRABLE);
  expect_verdict(11, VD_CLEAN);
  expect_port(11, 0, 0, 1, 7);
  expect_port(3, 0, 0, 0, 0);

  tb_note("repair_verdicts: a second stuck I/O in mem 11 finds its spare column used");
  fail_column(11, 3, '{2, 9});
  env.signed_run_and_check(run_groups(8'h02, 0, 0, 'b1));
  expect_verdict(11, VD_EXHAUSTED);
  analyze();

  tb_note("repair_verdicts: a passing RUN keeps the worse verdicts");
  clear_faults();
  env.forget_all();
  env.signed_run_and_check(run_groups(8'hFF, 0, 0, 'b10));
  expect_verdict(3, VD_UNREPAIRABLE);
  expect_verdict(11, VD_EXHAUSTED);
  analyze();
  repair_soft();
  traffic(0);
  finish("repair_verdicts");
endtask

// A retention fault that only the 9N March finds is repaired and re-tested
// with the 9N March after a March C run passed (R2-2)
task automatic test_repair_retention();
  repair_setup();
  traffic(10);

  tb_note("repair_retention: two cells of row 6 in mem 4 lose a 1 after 3000 cycles");
  inject(4, retention(pack_addr(4, 0, 6, 2), 1, 1'b0, 3000));
  inject(4, retention(pack_addr(4, 0, 6, 2), 4, 1'b0, 3000));
  env.run_and_check(run_mem(4, 1, 0, 'b1, 0, 5000));
  expect_verdict(4, VD_REPAIRABLE);

  tb_note("repair_retention: March C passes and the verdict stays");
  env.run_and_check(run_mem(4, 0, 0, 'b1));
  expect_verdict(4, VD_REPAIRABLE);
  if (env.rep.failing_algs(4) != 4'b0010)
    tb_error($sformatf("model keeps failing algorithms 0x%0h, expected alg 1 only", env.rep.failing_algs(4)));
  analyze();

  tb_note("repair_retention: REPAIR SOFT re-tests with the 9N March");
  repair_soft();
  expect_verdict(4, VD_CLEAN);
  expect_port(4, 1, line_of(0, 6), 0, 0);
  env.run_and_check(run_mem(4, 1, 0, 'b1, 0, 5000));
  expect_verdict(4, VD_CLEAN);
  analyze();
  traffic(0);
  finish("repair_retention");
endtask

// A wordline that fails in every bit, the bit of a repaired column included,
// takes the spare row and leaves the column alone (R2-3)
task automatic test_repair_wordline();
  repair_setup();
  traffic(10);

  tb_note("repair_wordline: stuck I/O at bit 30 of mem 13");
  fail_column(13, 30, '{1, 2, 3});
  repair_cycle(run_mem(13, 0, 0, 'b1));
  expect_port(13, 0, 0, 1, 30);

  tb_note("repair_wordline: row 7 of mem 13 fails in every bit");
  for (int unsigned c = 0; c < 8; c++) begin
    inject(13, decoder_none(pack_addr(13, 0, 7, c), 1'b0));
    inject(13, spare_col_stuck(0, pack_addr(13, 0, 7, c), 1'b0));
  end
  env.run_and_check(run_mem(13, 0, 0, 'b1));
  expect_verdict(13, VD_REPAIRABLE);
  if (env.rep.image[13].alloc.defective != '0)
    tb_error("model marks a spare of mem 13 defective");
  analyze();
  repair_soft();
  expect_port(13, 1, line_of(0, 7), 1, 30);
  expect_verdict(13, VD_CLEAN);
  env.run_and_check(run_mem(13, 0, 1, 0));
  expect_verdict(13, VD_CLEAN);
  traffic(0);
  finish("repair_wordline");
endtask

// rst_n alone in mid-traffic keeps a soft repair and the data in its spare
// row (R2-1)
task automatic test_repair_reset();
  repair_setup();
  traffic(10);

  tb_note("repair_reset: soft repair of row 3 in mem 4");
  fail_row(4, 0, 3, 2, 5);
  repair_cycle(run_mem(4, 0, 0, 'b1));
  expect_port(4, 1, line_of(0, 3), 0, 0);

  tb_note("repair_reset: functional traffic on the repaired row");
  env.agents[4].hot_addrs.delete();
  for (int unsigned c = 0; c < 4; c++) env.agents[4].hot_addrs.push_back(pack_addr(4, 0, 3, c));
  env.agents[4].hot_addrs.push_back(pack_addr(4, 0, 4, 0));
  traffic(40);
  wait_cycles(3000);

  for (int i = 0; i < 3; i++) begin
    tb_note($sformatf("repair_reset: rst_n alone, pulse %0d", i));
    env.collector_on = 0;
    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(2 + $urandom_range(6));
    release_rst_with_access();
    env.collector_on = 1;
    wait_cycles(2000 + $urandom_range(2000));
    if (env.repair_settling) tb_error("repair_ready did not rise after rst_n");
    expect_port(4, 1, line_of(0, 3), 0, 0);
  end

  tb_note("repair_reset: the rebuilt image reports the repair and a RUN passes");
  env.repair_built = 1;
  set_fuse_timing(20, 4, 32'h33);
  analyze();
  env.signed_run_and_check(run_groups(8'hFF, 0, 0, 'b1));
  expect_verdict(4, VD_CLEAN);
  traffic(0);
  finish("repair_reset");
endtask

// Cases of the analysis and of the fuse format worked out by hand, checked
// against the reference model alone
function automatic point_t point(int unsigned line, int unsigned bit_index);
  point_t result;
  result.line      = 14'(line);
  result.bit_index = 8'(bit_index);
  return result;
endfunction

function automatic alloc_t spare_alloc(int unsigned spare, int unsigned line, bit used = 1,
                                       bit defective = 0);
  alloc_t result = '0;
  result.used[spare]      = used;
  result.defective[spare] = defective;
  result.line[spare]      = 14'(line);
  return result;
endfunction

task automatic check_analysis(string name, point_t points[$], alloc_t collar, alloc_t image,
                              verdict_e verdict, int unsigned choices,
                              alloc_t first = '0);
  job_analysis result;
  result = analyse_job(points, collar, image);
  if (result.verdict != verdict || result.choices.size() != choices ||
      (verdict == VD_REPAIRABLE && choices == 1 && result.choices[0] != first))
    tb_error($sformatf("model case %s: %s with %0d choices (first%s), expected %s with %0d",
                       name, result.verdict.name(), result.choices.size(),
                       alloc_text(result.choices[0]), verdict.name(), choices));
  else tb_note($sformatf("model case %s: %s", name, verdict.name()));
endtask

task automatic test_repair_model();
  localparam int unsigned Row = 0;
  localparam int unsigned Col = SPARE_ROWS;
  point_t      points[$];
  alloc_t      both;
  logic [15:0] words[FUSE_WORDS];
  fuse_walk    walk;

  tb_note("repair_model: analysis with one spare row and one spare column free");
  check_analysis("one point", '{point(3, 5)}, '0, '0, VD_REPAIRABLE, 2);
  check_analysis("two bits of one row", '{point(3, 5), point(3, 6)}, '0, '0, VD_REPAIRABLE, 1,
                 spare_alloc(Row, 3));
  check_analysis("one bit of two rows", '{point(3, 5), point(9, 5)}, '0, '0, VD_REPAIRABLE, 1,
                 spare_alloc(Col, 5));
  check_analysis("two crossing points", '{point(3, 5), point(9, 6)}, '0, '0, VD_REPAIRABLE, 2);
  check_analysis("three rows and bits", '{point(1, 1), point(2, 2), point(3, 3)}, '0, '0,
                 VD_UNREPAIRABLE, 1);
  both = spare_alloc(Row, 4);
  both.used[Col] = 1;
  both.line[Col] = 7;
  check_analysis("row and stuck I/O", '{point(4, 0), point(4, 9), point(1, 7), point(2, 7),
                 point(4, 7)}, '0, '0, VD_REPAIRABLE, 1, both);

  tb_note("repair_model: spares loaded, kept or retired at job start");
  check_analysis("kept row covers its line", '{point(3, 5), point(3, 6)}, '0, spare_alloc(Row, 3),
                 VD_REPAIRABLE, 1, spare_alloc(Row, 3));
  check_analysis("loaded row fails in two bits", '{point(3, 5), point(3, 6)}, spare_alloc(Row, 3),
                 spare_alloc(Row, 3), VD_EXHAUSTED, 1);
  both = spare_alloc(Row, 3);
  both.used[Col] = 1;
  both.line[Col] = 5;
  check_analysis("loaded row, one bad cell", '{point(3, 5)}, spare_alloc(Row, 3),
                 spare_alloc(Row, 3), VD_REPAIRABLE, 1, both);
  check_analysis("loaded column, second stuck I/O", '{point(2, 3), point(9, 3)},
                 spare_alloc(Col, 7), spare_alloc(Col, 7), VD_EXHAUSTED, 1);
  points.delete();
  for (int unsigned b = 0; b < 12; b++) points.push_back(point(7, b));
  both = spare_alloc(Col, 3);
  both.used[Row] = 1;
  both.line[Row] = 7;
  check_analysis("wordline across a loaded column (R2-3)", points, spare_alloc(Col, 3),
                 spare_alloc(Col, 3), VD_REPAIRABLE, 1, both);
  check_analysis("retired row", '{point(3, 5), point(3, 6)}, '0, spare_alloc(Row, 3, 1, 1),
                 VD_EXHAUSTED, 1);

  tb_note("repair_model: CRC and segment walk");
  if (fuse_crc('{16'h8000}) != 16'h0697 || fuse_crc('{16'h8001, 16'h40A0, 16'h0003}) != 16'h9302)
    tb_error("model CRC differs from the known answers");
  foreach (words[a]) words[a] = '0;
  words[0:4]   = '{16'h8001, 16'h40A0, 16'h0003, 16'h9302, 16'h0000};
  words[5]     = 16'h0001;
  words[6:10]  = '{16'h8001, 16'h40A0, 16'h0003, 16'h9302, 16'h0004};
  walk = walk_segments(words);
  if (!walk.crc_ok || walk.applied != 1 || walk.skipped != 1 || walk.first_free != 11 ||
      walk.records.size() != 1 || walk.records[0] != 32'h40A0_0003)
    tb_error($sformatf("model walk: crc %0d, %0d applied, %0d skipped, first free %0d",
                       walk.crc_ok, walk.applied, walk.skipped, walk.first_free));
  words[8] = 16'h0002;
  walk = walk_segments(words);
  if (walk.crc_ok) tb_error("model walk accepts a segment whose CRC fails");
  words[8]  = 16'h0003;
  words[11] = 16'h807F;
  walk = walk_segments(words);
  if (walk.crc_ok) tb_error("model walk accepts a header that points past the array");
  finish("repair_model");
endtask
