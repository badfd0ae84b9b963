// STATUS, queue limits, invalid commands, refusals and the budget

// Take every record through APB in FIFO order until the FIFO stays empty
task automatic fetch_all(output word64_t recs[$], input int unsigned quiet = 400);
  word64_t rec;
  longint unsigned last = cycle;
  recs.delete();
  while (cycle - last < quiet) begin
    env.fetch(rec);
    if (rec_kind(rec) == REC_EMPTY) begin
      wait_cycles(8);
      continue;
    end
    recs.push_back(rec);
    last = cycle;
  end
endtask

// Wait until the result FIFO holds this many records
task automatic wait_res_level(int unsigned level, longint unsigned limit = 100_000);
  status_word_t status;
  longint unsigned start = cycle;
  do begin
    wait_cycles(20);
    read_status(status);
    if (cycle - start > limit) begin
      tb_error($sformatf("result FIFO at %0d records, never reached %0d", status.res_level, level));
      return;
    end
  end while (status.res_level < level);
endtask

// A STATUS record pushed while the FIFO is full goes ahead of every record
// not yet written, except one already waiting for room. It is written as soon
// as the reader makes room, so its status word shows the FIFO one short of
// full.
function automatic void check_status_place(word64_t recs[$], int unsigned ahead, word64_t waiting,
                                           string where);
  int index = -1;
  foreach (recs[i]) begin
    if (i < ahead) continue;
    if (rec_kind(recs[i]) == REC_COMPLETION && rec_opcode(recs[i]) == OP_STATUS) begin
      index = i;
      break;
    end
  end
  if (index < 0) begin
    tb_error($sformatf("%s: no STATUS record after the %0d records of the full FIFO", where, ahead));
    return;
  end
  tb_note($sformatf("%s: STATUS record at position %0d of %0d", where, index, recs.size()));
  if (index > ahead + 1)
    tb_error($sformatf("%s: STATUS record behind %0d records written after the FIFO was full, at most one may go first",
                       where, index - ahead));
  if (index == ahead + 1 && waiting != '0 && recs[ahead] != waiting)
    tb_error($sformatf("%s: %s went ahead of STATUS, only %s was waiting for room", where,
                       rec_text(recs[ahead]), rec_text(waiting)));
  if (status_of(recs[index][51:20]).res_level != RES_DEPTH - 1)
    tb_error($sformatf("%s: STATUS record shows res_level %0d, expected %0d", where,
                       status_of(recs[index][51:20]).res_level, RES_DEPTH - 1));
endfunction

task automatic test_status();
  cmd_rec cmd;
  cmd_rec run_cmd;
  status_word_t status;
  logic [31:0] bits;
  int unsigned pushed = 0;
  env.collector_on = 1;
  traffic(20);

  tb_note("status: STATUS pushed at random times during a long RUN");
  env.issue_run(run_groups(8'hFF, 0, 0, 'b101), run_cmd);
  wait_any_busy();
  for (int i = 0; i < 12; i++) begin
    longint unsigned start;
    wait_cycles(200 + $urandom_range(4000));
    if (env.cmd_q.size() == 0) break;
    env.issue(op_word(OP_STATUS), cmd, i % 3 == 2);
    pushed++;
    start = cycle;
    while (env.status_pending > 0 && cycle - start < 3000) @(posedge clk);
    if (env.status_pending > 0) tb_error("STATUS record not written within 3000 cycles");
    else if (env.cmd_q.size() == 0)
      tb_error("STATUS record arrived after the RUN it was pushed during");
    else begin
      status = status_of(env.status_records[$][51:20]);
      if (!status.busy || status.opcode != OP_RUN)
        tb_error($sformatf("STATUS during RUN: busy %0d opcode %0d", status.busy, status.opcode));
    end

    // The register and the JTAG register agree on the running command
    read_status(status);
    env.check_status_word(status, "STATUS register during RUN");
    if (env.cmd_q.size() > 0 && func_busy != '0 && (!status.busy || status.opcode != OP_RUN))
      tb_error($sformatf("STATUS register during RUN: 0x%08h", status));
    env.jtag.read_status(bits);
    env.check_status_word(bits, "JTAG STATUS during RUN");
  end
  tb_note($sformatf("status: %0d STATUS commands answered during the RUN", pushed));
  env.drain(2_000_000, "RUN");
  env.check_results();

  tb_note("status: STATUS while idle through both ports");
  for (int i = 0; i < 4; i++) begin
    env.issue(op_word(OP_STATUS), cmd, i % 2);
    env.drain(3000, "idle STATUS");
    status = status_of(env.status_records[$][51:20]);
    if (status.busy || status.cmd_level != 0) tb_error($sformatf("idle STATUS 0x%08h", status));
  end

  tb_note("status: STATUS while a DIAG stream waits for room in a full FIFO");
  for (int i = 0; i < 14; i++) inject(12, stuck_at(pack_addr(12, 1, i % 16, i / 16), 1, 1'b1));
  env.run_and_check(run_mem(12, 0, 0, 'b1));
  begin
    word64_t recs[$];
    env.collector_on = 0;
    env.issue(diag_word(12), cmd);
    wait_res_level(RES_DEPTH);
    wait_cycles(100);
    env.issue(op_word(OP_STATUS), cmd);
    wait_cycles(100);
    fetch_all(recs);
    check_status_place(recs, RES_DEPTH, '0, "STATUS behind a DIAG stream");
    foreach (recs[i]) begin
      if (rec_kind(recs[i]) == REC_COMPLETION && rec_opcode(recs[i]) == OP_STATUS) begin
        status = status_of(recs[i][51:20]);
        if (!status.busy || status.opcode != OP_DIAG || status.cmd_level != 0)
          tb_error($sformatf("STATUS during a DIAG: 0x%08h", status));
      end
      env.consume(recs[i]);
    end
  end
  clear_faults();
  env.forget_all();

  tb_note("status: STATUS after ABORT with the FIFO full, ahead of the ABORT and killed completions");
  env.issue_run(run_groups(8'hFF, 0, 0, 'b1), run_cmd);
  wait_any_busy();
  env.issue(config_word(REG_PAUSE, 32'd500), cmd);
  env.issue(config_word(REG_PAUSE, 32'd600), cmd);
  for (int i = 0; i < RES_DEPTH; i++) env.issue(op_word(OP_STATUS), cmd);
  wait_res_level(RES_DEPTH);
  begin
    word64_t recs[$];
    env.issue(op_word(OP_ABORT), cmd);
    wait_all_idle(256, "ABORT");
    wait_cycles(100);
    env.issue(op_word(OP_STATUS), cmd);
    wait_cycles(100);
    fetch_all(recs);
    check_status_place(recs, RES_DEPTH, completion(OP_RUN, RC_ABORTED, recs.size() > RES_DEPTH ?
                                                   recs[RES_DEPTH][51:0] : '0),
                       "STATUS after ABORT");
    foreach (recs[i]) env.consume(recs[i]);
  end
  env.collector_on = 1;
  env.drain(20_000, "ABORT with a full FIFO");
  env.check_results();
  traffic(0);
  finish("status");
endtask

task automatic test_queue_full();
  cmd_rec cmd;
  bit error;
  logic [1:0] flags;
  status_word_t status;
  env.collector_on = 0;

  tb_note("queue_full: eight commands behind a running RUN through APB");
  env.issue_run(run_mem(0, 0, 0, 'b1), cmd);
  wait_busy(0);
  for (int i = 0; i < CMD_DEPTH; i++) env.issue_run(run_mem(5, 0, 0, 1 << (i % NUM_BG)), cmd);
  read_status(status);
  if (status.cmd_level != CMD_DEPTH) tb_error($sformatf("cmd_level %0d with a full queue", status.cmd_level));
  env.push_apb(run_word(run_mem(9, 0, 0, 'b1)), error);
  if (!error) tb_error("push into a full queue accepted");
  env.issue(op_word(OP_STATUS), cmd);
  wait_cycles(200);
  env.collector_on = 1;
  env.drain(200_000, "queued commands");

  tb_note("queue_full: eight commands behind a running RUN through JTAG");
  env.issue_run(run_mem(0, 0, 0, 'b1), cmd);
  wait_busy(0);
  for (int i = 0; i < CMD_DEPTH; i++) begin
    void'(env.expect_command(run_word(run_mem(14, 0, 0, 'b1))));
    env.jtag.push(run_word(run_mem(14, 0, 0, 'b1)), flags, 8);
    if (i > 0 && flags !== 2'b01) tb_error($sformatf("JTAG push %0d: previous push flags %b", i, flags));
  end
  env.jtag.push(run_word(run_mem(9, 0, 0, 'b1)), flags);
  void'(env.expect_command(op_word(OP_STATUS)));
  env.jtag.push(op_word(OP_STATUS), flags, 0);
  if (flags !== 2'b10) tb_error($sformatf("flags after a refused JTAG push %b, expected 10", flags));
  read_status(status);
  if (!status.jtag_overflow) tb_error("jtag_overflow clear after a refused push");
  env.apb.expect_read(REG_IRQ_STATUS, 32'h8, 0, 32'h8);

  tb_note("queue_full: clear jtag_overflow by IRQ_STATUS, then by a TAP reset");
  env.apb.write_ok(REG_IRQ_STATUS, 32'h8);
  read_status(status);
  if (status.jtag_overflow) tb_error("jtag_overflow still set after the write of 1");
  if (status.cmd_level == CMD_DEPTH) begin
    env.jtag.push(run_word(run_mem(9, 0, 0, 'b1)), flags);
    read_status(status);
    if (!status.jtag_overflow) tb_error("jtag_overflow clear after a second refused push");
    env.jtag.tms_reset();
    read_status(status);
    if (status.jtag_overflow) tb_error("jtag_overflow still set after a TAP reset");
  end else begin
    tb_error("queue drained before the second overflow; the RUN was too short");
  end
  env.collector_on = 1;
  env.drain(300_000, "queued JTAG commands");

  tb_note("queue_full: APB and JTAG pushes close together, nothing lost");
  for (int delay = 0; delay < 24; delay++) begin
    logic [31:0] value;
    void'(env.expect_command(config_word(REG_PAUSE, 32'(1000 + delay))));
    void'(env.expect_command(config_word(REG_BUDGET, 32'(30 + delay))));
    fork
      begin
        env.jtag.push(config_word(REG_PAUSE, 32'(1000 + delay)), flags, 0);
      end
      begin
        // Aim the APB push at the cycles around the JTAG push reaching clk
        while (env.jtag.state != TAP_UPDATE_DR) @(posedge jtag.tck);
        wait_cycles(delay);
        env.push_apb(config_word(REG_BUDGET, 32'(30 + delay)), error);
        if (error) tb_error("APB push refused next to a JTAG push");
      end
    join
    env.jtag.idle(8);
    env.drain(5000, "paired CONFIG");
    env.apb.expect_read(REG_PAUSE, 32'(1000 + delay), 0, 32'hFF_FFFF);
    env.apb.expect_read(REG_BUDGET, 32'(30 + delay), 0, 32'hFF);
  end
  env.set_budget(24);
  finish("queue_full");
endtask

typedef struct {
  word64_t word;
  rcode_e  code;
  string   why;
} invalid_case_t;

task automatic test_invalid();
  invalid_case_t cases[$];
  logic [11:0] targets[$];
  logic [31:0] watchdog_settings[$] = '{32'd0, 32'd1, 32'd63, 32'h0100_0000, 32'hFF00_003F, 32'd64};
  program_t prog;
  env.collector_on = 1;
  env.infield_built = 1;
  traffic(10);

  // Microcode for the user algorithm rules
  prog.push_back(element(ORD_UP, '{W0}));
  prog.push_back(element(ORD_UP, '{R0}));
  env.load_program(4, prog);
  for (int e = 28; e < 32; e++) begin
    env.apb.write_ok(REG_UCODE_BASE + 12'(4 * e), {14'h0, 18'(element(ORD_UP, '{W1}))});
    env.ucode[e] = element(ORD_UP, '{W1});
    env.ucode_written[e] = 1;
  end
  env.apb.write_ok(REG_UCODE_BASE + 12'(4 * 16), {14'h0, 18'(element(ORD_UP, '{W0}))});
  env.ucode[16] = element(ORD_UP, '{W0});
  env.ucode_written[16] = 1;
  env.apb.write_ok(REG_UCODE_BASE + 12'(4 * 18), {14'h0, 18'(element(ORD_UP, '{R0}, 0, 0, PAT_SOLID, 1))});
  env.ucode[18] = element(ORD_UP, '{R0}, 0, 0, PAT_SOLID, 1);
  env.ucode_written[18] = 1;

  // Opcodes
  cases.push_back('{64'h0, RC_INVALID, "opcode 0"});
  for (int op = 'hC; op <= 'hF; op++) cases.push_back('{64'(op) << 60, RC_INVALID, "unlisted opcode"});

  // Bits outside the fields
  cases.push_back('{run_word(run_mem(5, 0, 1, 0)) | 64'h1, RC_INVALID, "RUN bit 0"});
  cases.push_back('{run_word(run_mem(5, 0, 1, 0)) | 64'h2, RC_OK, "RUN bit 1, the misr bit"});
  cases.push_back('{run_word(run_mem(9, 2, 1, 0)) | 64'h2, RC_INVALID, "RUN alg 2 with the misr bit"});
  cases.push_back('{run_word(run_mem(5, 0, 1, 0)) | (64'h1 << 41), RC_INVALID, "RUN by_mem with bit 41"});
  cases.push_back('{diag_word(5) | (64'h1 << 45), RC_INVALID, "DIAG bit 45"});
  cases.push_back('{diag_word(5) | (64'h1 << 41), RC_INVALID, "DIAG bit 41"});
  cases.push_back('{op_word(OP_REPAIR_SOFT) | 64'h2, RC_INVALID, "REPAIR SOFT bit 1"});
  cases.push_back('{op_word(OP_FUSE_LOAD) | (64'h1 << 59), RC_INVALID, "FUSE LOAD bit 59"});
  cases.push_back('{op_word(OP_FUSE_PROGRAM) | (64'h1 << 33), RC_INVALID, "FUSE PROGRAM bit 33"});
  cases.push_back('{analyze_word(1) | (64'h1 << 20), RC_INVALID, "ANALYZE bit 20"});
  cases.push_back('{infield_word(1, 64, 50000) | 64'h1, RC_INVALID, "INFIELD bit 0"});
  cases.push_back('{infield_word(1, 64, 50000) | (64'h1 << 59), RC_INVALID, "INFIELD bit 59"});
  cases.push_back('{config_word(REG_BUDGET, 10) | (64'h1 << 40), RC_INVALID, "CONFIG bit 40"});
  cases.push_back('{op_word(OP_STATUS) | 64'h4, RC_INVALID, "STATUS bit 2"});
  cases.push_back('{op_word(OP_ABORT) | (64'h1 << 10), RC_INVALID, "ABORT bit 10"});
  cases.push_back('{signature_word(7, 0, 48'h1) | (64'h1 << 57), RC_INVALID, "SIGNATURE bit 57"});
  cases.push_back('{signature_word(7, 0, 48'h1) | (64'h1 << 59), RC_INVALID, "SIGNATURE bit 59"});

  // SIGNATURE chunks and keys
  cases.push_back('{signature_word(NUM_MEMS, 0, 48'h1), RC_INVALID, "SIGNATURE mem at the count"});
  if (SIGNATURE_CHUNKS < 3)
    cases.push_back('{signature_word(7, 2, 48'h1), RC_INVALID, "SIGNATURE chunk at SIG_CHUNKS"});
  cases.push_back('{signature_word(7, SIGNATURE_CHUNKS - 1, 48'h1 << (MAX_WIDTH - 48 * (SIGNATURE_CHUNKS - 1))),
                    RC_INVALID, "SIGNATURE bit at MAX_WIDTH"});
  cases.push_back('{signature_word(7, SIGNATURE_CHUNKS - 1, 48'h1 << (MAX_WIDTH - 1 - 48 * (SIGNATURE_CHUNKS - 1))),
                    RC_OK, "SIGNATURE bit below MAX_WIDTH"});
  cases.push_back('{key_word(7, setting_of(2, 0, 1)), RC_INVALID, "SIGNATURE key of alg 2"});
  cases.push_back('{key_word(7, setting_of(0, 1, 1)), RC_INVALID, "SIGNATURE key of alg 0 with a start"});
  cases.push_back('{key_word(7, setting_of(1, 0, 0)), RC_INVALID, "SIGNATURE key with no background"});
  cases.push_back('{signature_word(7, KEY_CHUNK, 48'h1_0001), RC_INVALID, "SIGNATURE key with bit 16"});
  cases.push_back('{key_word(7, setting_of(3, 9, 1)), RC_OK, "SIGNATURE key of alg 3"});

  // Selections
  cases.push_back('{run_word(run_groups(0, 0, 1)), RC_INVALID, "RUN with no group"});
  if (NUM_GROUPS < 8) begin
    cases.push_back('{run_word(run_groups(1 << NUM_GROUPS, 0, 1)), RC_INVALID, "RUN group above the count"});
    cases.push_back('{run_word(run_groups(8'h7F, 0, 1)), RC_INVALID, "RUN mask 0x7F"});
    cases.push_back('{analyze_word(1 << NUM_GROUPS), RC_INVALID, "ANALYZE group above the count"});
  end
  cases.push_back('{analyze_word(0), RC_INVALID, "ANALYZE with no group"});
  cases.push_back('{run_word(run_mem(NUM_MEMS, 0, 1)), RC_INVALID, "RUN mem at the count"});
  cases.push_back('{run_word(run_mem(127, 0, 1)), RC_INVALID, "RUN mem 127"});
  cases.push_back('{diag_word(NUM_MEMS), RC_INVALID, "DIAG mem at the count"});
  cases.push_back('{diag_word(127), RC_INVALID, "DIAG mem 127"});

  // Backgrounds
  cases.push_back('{run_word(run_mem(5, 0, 0, 0)), RC_INVALID, "RUN with no background"});
  if (NUM_BG < 9) begin
    cases.push_back('{run_word(run_mem(5, 0, 0, 1 << NUM_BG)), RC_INVALID, "RUN background at NUM_BG"});
    cases.push_back('{run_word(run_mem(5, 0, 1, 1 << NUM_BG)), RC_INVALID, "RUN bg_all with a background at NUM_BG"});
  end
  cases.push_back('{run_word(run_mem(5, 0, 1, 'b101)), RC_OK, "RUN bg_all with a mask in range"});

  // Algorithms
  cases.push_back('{run_word(run_mem(5, 3, 0, 1, 0, 0, 20)), RC_INVALID, "user start never written"});
  cases.push_back('{run_word(run_mem(5, 3, 0, 1, 0, 0, 28)), RC_INVALID, "user with no last flag"});
  cases.push_back('{run_word(run_mem(5, 3, 0, 1, 0, 0, 16)), RC_INVALID, "user entry 17 never written"});
  cases.push_back('{run_word(run_mem(5, 0, 0, 1, 0, 0, 4)), RC_INVALID, "start with March C"});
  cases.push_back('{run_word(run_mem(5, 1, 0, 1, 0, 0, 1)), RC_INVALID, "start with 9N March"});
  cases.push_back('{run_word(run_mem(5, 2, 0, 1, 0, 0, 4)), RC_INVALID, "start with transparent March"});
  cases.push_back('{infield_word(1, 64, 50000, 2, 3), RC_INVALID, "INFIELD start with alg 2"});
  cases.push_back('{run_word(run_mem(5, 2, 0, 'b1)), RC_INVALID, "transparent March without bg_all"});
  cases.push_back('{run_word(run_mem(9, 2, 1, 'b11)), RC_OK, "transparent March ignores the mask"});

  // CONFIG targets
  targets = '{REG_ID, REG_CMD_LO, REG_STATUS, REG_IRQ_ENABLE, REG_RESULT_BASE, 12'h040, 12'h026,
              REG_WEIGHT_BASE + 12'(4 * (NUM_MEMS / 8)), REG_UCODE_BASE + 12'h080, 12'h300,
              REG_SIG_BASE, REG_SIG_BASE + 12'(4 * (NUM_MEMS - 1))};
  foreach (targets[i]) cases.push_back('{config_word(targets[i], 32'h1), RC_INVALID, "CONFIG target not writable"});
  cases.push_back('{config_word(REG_WEIGHT_BASE, 32'h1111_0111), RC_INVALID, "CONFIG zero weight"});
  cases.push_back('{config_word(REG_FAULT, 32'h1), RC_OK, "CONFIG clearing FAULT"});
  cases.push_back('{config_word(REG_WATCHDOG, 32'd0), RC_INVALID, "CONFIG WATCHDOG 0"});
  cases.push_back('{config_word(REG_WATCHDOG, 32'd1), RC_INVALID, "CONFIG WATCHDOG 1"});
  cases.push_back('{config_word(REG_WATCHDOG, 32'd63), RC_INVALID, "CONFIG WATCHDOG 63"});
  cases.push_back('{config_word(REG_WATCHDOG, 32'h0100_0000), RC_INVALID, "CONFIG WATCHDOG 0 with bit 24"});
  cases.push_back('{config_word(REG_WATCHDOG, 32'd64), RC_OK, "CONFIG WATCHDOG 64"});
  cases.push_back('{config_word(REG_WATCHDOG, 32'd65535), RC_OK, "CONFIG WATCHDOG 65535"});

  // INFIELD, ended by ABORT once accepted
  cases.push_back('{infield_word(1, 64, 512), RC_INVALID, "INFIELD period below the window bound"});
  cases.push_back('{infield_word(1, 8, 50000), RC_INVALID, "INFIELD window shorter than one word"});
  cases.push_back('{infield_word(1, 64, 50000), RC_OK, "INFIELD"});

  tb_note($sformatf("invalid: %0d commands", cases.size()));
  foreach (cases[i]) begin
    rcode_e model = env.classify(cases[i].word);
    if (model != cases[i].code)
      tb_error($sformatf("model classifies %s as %s", cases[i].why, code_name(model)));
    command_expect(cases[i].word);
    if (cmd_opcode(cases[i].word) == OP_INFIELD && cases[i].code == RC_OK)
      command_expect(op_word(OP_ABORT));
  end

  tb_note("invalid: the same commands queued back to back through JTAG");
  for (int i = 0; i < cases.size(); i += 3) begin
    cmd_rec cmd;
    if (cmd_opcode(cases[i].word) inside {OP_STATUS, OP_ABORT}) continue;
    if (cmd_opcode(cases[i].word) == OP_INFIELD && cases[i].code == RC_OK) continue;
    env.issue(cases[i].word, cmd, 1);
  end
  env.drain(100_000, "queued invalid commands");

  tb_note("invalid: no effect on registers or memories");
  env.check_results();
  for (int w = 0; w < NUM_MEMS / 8; w++) env.apb.expect_read(REG_WEIGHT_BASE + 12'(4 * w), env.weight_word(w));
  env.apb.expect_read(REG_BUDGET, 32'(env.budget_reg), 0, 32'hFF);
  env.apb.expect_read(REG_UCODE_BASE + 12'(4 * 20), 32'h0);
  env.apb.expect_read(REG_WATCHDOG, 32'(env.watchdog_reg), 0, 32'hFF_FFFF);

  tb_note("invalid: CONFIG of WATCHDOG below 64 keeps the register");
  command_expect(config_word(REG_WATCHDOG, 32'd1000));
  env.apb.expect_read(REG_WATCHDOG, 32'd1000, 0, 32'hFF_FFFF);
  foreach (watchdog_settings[i]) begin
    command_expect(config_word(REG_WATCHDOG, watchdog_settings[i]));
    env.apb.expect_read(REG_WATCHDOG, 32'(env.watchdog_reg), 0, 32'hFF_FFFF);
  end
  if (env.watchdog_reg != 64) tb_error($sformatf("WATCHDOG shadow %0d, expected 64", env.watchdog_reg));

  tb_note("invalid: RUN under WATCHDOG 64 set by CONFIG");
  env.run_and_check(run_mem(9, 1, 0, 'b10, 0, 200));
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b100));
  env.apb.expect_read(REG_FAULT, 32'h0);
  command_expect(config_word(REG_WATCHDOG, 32'd65535));
  env.apb.expect_read(REG_WATCHDOG, 32'd65535, 0, 32'hFF_FFFF);
  traffic(0);
  wait_cycles(100);
  expect_idle_status("after invalid commands");
  finish("invalid");
endtask

task automatic test_refusal();
  cmd_rec cmd;
  env.collector_on = 1;
  traffic(15);

  tb_note("refusal: mem 2 held busy for the whole RUN is not tested");
  env.agents[2].set_mode(FM_HOLD);
  wait_cycles(10);
  env.run_and_check(run_groups(8'h01, 0, 0, 'b1));
  env.agents[2].set_mode(FM_RANDOM, 15);

  tb_note("refusal: mem 0 held for its first attempt runs after every other memory of group 0");
  env.agents[0].set_mode(FM_HOLD);
  wait_cycles(10);
  env.issue_run(run_groups(8'h01, 0, 0, 'b10), cmd);
  env.plan_refuse_first(0);
  wait_any_busy();
  env.agents[0].set_mode(FM_RANDOM, 15);
  env.drain(1_000_000, "RUN with a refusal");
  env.check_results();
  if (env.started_order[0][$] != 0) tb_error("mem 0 was not tested last in its group");

  tb_note("refusal: requests raised during test mode are served when it ends");
  foreach (env.agents[m]) env.agents[m].set_mode(FM_BUSY_ONLY, 30);
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b100));
  foreach (env.agents[m])
    if (env.agents[m].held_cycles == 0) tb_error($sformatf("mem %0d never held a request", m));

  tb_note("refusal: traffic at 60 percent around every enter handshake");
  traffic(60);
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b1));
  traffic(0);
  finish("refusal");
endtask

task automatic test_budget();
  env.collector_on = 1;
  traffic(10);

  tb_note("budget: mem 3 weighs 15 against a budget of 10");
  env.set_weight(3, 15);
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b1, 10));
  if (env.drawn_peak > 10) tb_error($sformatf("drawn power peaked at %0d", env.drawn_peak));

  tb_note("budget: budget 2 with a memory over it");
  env.drawn_peak = 0;
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b10, 2));
  env.set_weight(3, mem_default_weight(3));

  tb_note("budget: budget 2 with every memory within it");
  env.drawn_peak = 0;
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b10, 2));
  if (env.drawn_peak != 2) tb_error($sformatf("drawn power peaked at %0d with budget 2", env.drawn_peak));

  tb_note("budget: weights of 3 set by CONFIG, budget 4");
  command_expect(config_word(REG_WEIGHT_BASE + 12'(4 * (NUM_MEMS / 8 - 1)), 32'h3333_3333));
  env.drawn_peak = 0;
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b1, 4));
  if (env.drawn_peak > 4) tb_error($sformatf("drawn power peaked at %0d", env.drawn_peak));

  tb_note("budget: the BUDGET register stands in for a zero field");
  env.set_budget(1);
  env.run_and_check(run_groups(8'h01, 0, 0, 'b1, 0));
  env.set_budget(3);
  env.run_and_check(run_mem(NUM_MEMS - 1, 0, 0, 'b1, 0));
  env.set_budget(24);
  traffic(0);
  finish("budget");
endtask
