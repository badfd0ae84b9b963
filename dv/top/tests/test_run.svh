// RUN by group, by memory, with every algorithm kind

// Random consistent March program: one pattern, every read expects the last
// write, every element visits every word
function automatic program_t random_program(int unsigned elements, bit with_pause = 0);
  program_t prog;
  pattern_e pattern = pattern_e'($urandom_range(3));
  bit state = $urandom_range(1);
  for (int unsigned e = 0; e < elements; e++) begin
    int unsigned ops[$];
    int unsigned count = 1 + $urandom_range(3);
    for (int unsigned j = 0; j < count; j++) begin
      bit write = (e == 0 && j == 0) ? 1'b1 : 1'($urandom_range(1));
      if (write) begin
        state = $urandom_range(1);
        ops.push_back(state ? W1 : W0);
      end else begin
        ops.push_back(state ? R1 : R0);
      end
    end
    prog.push_back(element(order_e'($urandom_range(3)), ops, $urandom_range(1),
                           $urandom_range(1), pattern));
    if (with_pause && e == elements / 2) prog.push_back(pause_element());
  end
  return prog;
endfunction

task automatic test_run_groups();
  env.collector_on = 1;
  traffic(20);

  tb_note("run_groups: group 0, background 0");
  env.run_and_check(run_groups(8'h01, 0, 0, 'b1));
  tb_note("run_groups: group 1, backgrounds 1 and 4");
  env.run_and_check(run_groups(8'h02, 0, 0, 'b1_0010));
  tb_note("run_groups: every group by mask 0xFF, backgrounds 0 and 7, budget 5");
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b1000_0001, 5));
  tb_note("run_groups: both groups by explicit mask, background 3");
  env.run_and_check(run_groups((1 << NUM_GROUPS) - 1, 0, 0, 'b1000));
  env.diag_and_check(0);
  env.diag_and_check(NUM_MEMS - 1);
  traffic(0);
  wait_cycles(50);
  expect_idle_status("after group RUNs");
  finish("run_groups");
endtask

task automatic test_run_mem();
  int unsigned small_mems[$] = '{5, 9, 14, 3};
  env.collector_on = 1;
  traffic(25);

  tb_note("run_mem: March C with every background on small memories");
  foreach (small_mems[i]) env.run_and_check(run_mem(small_mems[i], 0, 1, 0, 8));

  tb_note("run_mem: 9N March with a pause of 60 cycles");
  env.run_and_check(run_mem(5, 1, 0, 'b101, 0, 60));
  env.run_and_check(run_mem(14, 1, 0, 'b10, 0, 60));

  tb_note("run_mem: 9N March with the PAUSE register");
  env.apb.write_ok(REG_PAUSE, 32'd45);
  env.pause_reg = 45;
  env.run_and_check(run_mem(9, 1, 0, 'b1));

  tb_note("run_mem: each memory once with one background");
  for (int unsigned m = 0; m < NUM_MEMS; m++)
    if (mem_words(m) <= 1024) env.run_and_check(run_mem(m, 0, 0, 1 << (m % NUM_BG)));
  env.diag_and_check(12);
  traffic(0);
  finish("run_mem");
endtask

task automatic test_run_all();
  env.collector_on = 1;
  traffic(10);
  tb_note("run_all: RUN groups=0xFF alg=0 bg=ALL");
  env.run_and_check(run_groups(8'hFF, 0, 1, 0, 24), 3_000_000);
  for (int unsigned m = 0; m < NUM_MEMS; m += 5) env.diag_and_check(m);
  traffic(0);
  finish("run_all");
endtask

task automatic test_run_user();
  program_t prog;
  cmd_rec cmd;
  env.collector_on = 1;
  traffic(15);

  tb_note("run_user: random programs through APB at several start entries");
  for (int unsigned k = 0; k < 6; k++) begin
    int unsigned start = (k * 5) % 26;
    prog = random_program(2 + $urandom_range(4), k == 3);
    env.load_program(start, prog);
    env.run_and_check(run_mem(3 + k, 3, 0, 1 << $urandom_range(NUM_BG - 1), 0, 40, start));
  end

  tb_note("run_user: program loaded by CONFIG commands, run on a group");
  prog = random_program(4);
  foreach (prog[i]) begin
    logic [17:0] entry = prog[i];
    if (i == prog.size() - 1) entry[17] = 1'b1;
    command_expect(config_word(REG_UCODE_BASE + 12'(4 * (26 + i)), {14'h0, entry}));
  end
  env.run_and_check(run_groups(8'h02, 3, 0, 'b11, 0, 0, 26));

  tb_note("run_user: up(r0,r0) after up(w0), every pattern");
  for (int p = 0; p < 4; p++) begin
    prog.delete();
    prog.push_back(element(ORD_UP, '{W0}, 0, 0, pattern_e'(p)));
    prog.push_back(element(ORD_DOWN, '{R0, R0, W1, R1}, 1, 1, pattern_e'(p)));
    prog.push_back(element(ORD_EITHER, '{R1, W0, R0}, 0, 1, pattern_e'(p)));
    prog.push_back(element(order_e'(3), '{R0, R0}, 1, 0, pattern_e'(p)));
    env.load_program(10, prog);
    env.run_and_check(run_mem(11, 3, 0, 'b1010, 0, 0, 10));
  end
  traffic(0);
  finish("run_user");
endtask
