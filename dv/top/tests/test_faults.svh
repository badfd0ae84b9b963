// Injected faults, fail log contents and DIAG streaming

function automatic mem_geom_t geom_of(int unsigned mem);
  return cfg_geom(mem);
endfunction

function automatic int unsigned last_addr(int unsigned mem);
  return pack_addr(mem, (1 << mem_bank_bits(mem)) - 1, mem_rows(mem) - 1,
                   (1 << mem_col_bits(mem)) - 1);
endfunction

task automatic test_faults();
  program_t prog;
  env.collector_on = 1;
  traffic(10);

  tb_note("faults: stuck bits at address 0 and at the last address, March C (DR-1)");
  inject(9, stuck_at(0, 0, 1'b1));
  inject(9, stuck_at(last_addr(9), 0, 1'b0));
  env.run_and_check(run_mem(9, 0, 0, 'b1));
  env.diag_and_check(9);
  env.run_and_check(run_mem(9, 0, 1, 0));
  env.diag_and_check(9);

  tb_note("faults: two reads at one new address in consecutive cycles, up(r0,r0) (DR-1)");
  prog.delete();
  prog.push_back(element(ORD_UP, '{W0}));
  prog.push_back(element(ORD_UP, '{R0, R0}));
  prog.push_back(element(ORD_DOWN, '{R0, R0, W1}));
  prog.push_back(element(ORD_DOWN, '{R1, R1}));
  env.load_program(0, prog);
  env.run_and_check(run_mem(9, 3, 0, 'b1));
  env.diag_and_check(9);
  clear_faults();
  env.forget_all();

  tb_note("faults: one fault of each class in memories of both groups");
  inject(1, transition_fault(pack_addr(1, 1, 3, 5), 17, 1'b1));
  inject(3, coupling_invert(pack_addr(3, 2, 4, 1), 4, 1'b1, pack_addr(3, 2, 4, 1), 9));
  inject(4, coupling_idempotent(pack_addr(4, 0, 10, 0), 2, 1'b0, pack_addr(4, 0, 70, 3), 11, 1'b1));
  inject(6, coupling_state(pack_addr(6, 0, 5, 5), 0, 1'b1, pack_addr(6, 0, 6, 2), 38, 1'b0));
  inject(9, decoder_remap(pack_addr(9, 0, 16, 3), pack_addr(9, 0, 2, 1)));
  inject(11, decoder_none(pack_addr(11, 1, 32, 3), 1'b0));
  inject(13, decoder_multi(pack_addr(13, 0, 7, 7), pack_addr(13, 0, 8, 0)));
  inject(15, stuck_at(pack_addr(15, 0, 19, 3), 11, 1'b0));
  env.signed_run_and_check(run_groups(8'hFF, 0, 0, 'b11));
  for (int unsigned m = 0; m < NUM_MEMS; m++) env.diag_and_check(m);
  clear_faults();
  env.forget_all();

  tb_note("faults: a full log sets the overflow flag and fails are still counted");
  for (int unsigned i = 0; i < 80; i++)
    inject(3, stuck_at(pack_addr(3, (i / 16) % 4, i % 16, i / 64), i % 32, 1'b1));
  env.run_and_check(run_mem(3, 0, 0, 'b1));
  env.diag_and_check(3);
  env.signed_run_and_check(run_groups(8'h01, 0, 0, 'b100));
  env.diag_and_check(3);
  env.diag_and_check(0);
  clear_faults();
  env.forget_all();

  tb_note("faults: an entry count saturates at 255");
  inject(9, decoder_none(pack_addr(9, 0, 9, 2), 1'b1));
  prog.delete();
  prog.push_back(element(ORD_UP, '{W0}));
  for (int i = 0; i < 8; i++) prog.push_back(element(order_e'(i % 2), '{R0, R0, R0, R0}));
  env.load_program(0, prog);
  env.run_and_check(run_mem(9, 3, 1, 0), 100_000);
  env.diag_and_check(9);
  clear_faults();
  env.forget_all();
  traffic(0);
  finish("faults");
endtask

task automatic test_diag_backpressure();
  cmd_rec cmd;
  status_word_t status;
  longint unsigned start;
  env.collector_on = 1;

  tb_note("diag_backpressure: 24 failing addresses in mem 12");
  for (int unsigned i = 0; i < 24; i++)
    inject(12, stuck_at(pack_addr(12, i / 16, i % 16, (i * 7) % 16), (i * 5) % 36, i % 2));
  env.run_and_check(run_mem(12, 0, 0, 'b1));

  tb_note("diag_backpressure: DIAG with nobody reading");
  env.collector_on = 0;
  wait_cycles(50);
  env.issue(diag_word(12), cmd);
  start = cycle;
  do begin
    wait_cycles(20);
    read_status(status);
  end while (status.res_level < RES_DEPTH && cycle - start < 20_000);
  if (status.res_level != RES_DEPTH) tb_error($sformatf("result FIFO holds %0d records, never full", status.res_level));
  env.apb.expect_read(REG_IRQ_STATUS, 32'h11, 0, 32'h11);
  tb_note("diag_backpressure: FIFO full, holding for 3000 cycles");
  wait_cycles(3000);
  read_status(status);
  if (status.res_level != RES_DEPTH || status.busy !== 1'b1 || status.opcode != OP_DIAG)
    tb_error($sformatf("while full: level %0d busy %0d opcode %0d", status.res_level, status.busy, status.opcode));

  tb_note("diag_backpressure: reading in bursts");
  for (int burst = 0; burst < 8; burst++) begin
    env.collector_on = 1;
    wait_cycles(100 + $urandom_range(300));
    env.collector_on = 0;
    wait_cycles(500);
  end
  env.drain(50_000, "DIAG under backpressure");
  env.apb.expect_read(REG_IRQ_STATUS, 32'h0, 0, 32'h11);

  tb_note("diag_backpressure: DIAG of both groups read through JTAG");
  inject(10, stuck_at(pack_addr(10, 0, 3, 3), 70, 1'b1));
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b1));
  env.use_reader(READ_JTAG);
  env.diag_and_check(12, 200_000);
  env.diag_and_check(10, 200_000);
  env.use_reader(READ_APB);
  clear_faults();
  env.forget_all();
  finish("diag_backpressure");
endtask
