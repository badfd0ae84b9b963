// Scheduler testbench scenarios

// Shared steps

task automatic wait_records(int count);
  int waited = 0;
  while (records.size() < count && waited < TIMEOUT) begin
    @(posedge clk);
    waited++;
  end
  if (records.size() < count) error($sformatf("fewer than %0d records", count));
endtask

task automatic write_ok(int addr, logic [31:0] data);
  bit err;
  reg_write(addr, data, err);
  if (err) error($sformatf("write of %h to %03h refused", data, addr));
endtask

task automatic read_expect(int addr, logic [31:0] expected, bit expect_err = 0);
  logic [31:0] data;
  bit err;
  reg_read(addr, data, err);
  if (err != expect_err || data != expected)
    error(
        $sformatf(
        "read %03h gave %h error %0b, expected %h error %0b", addr, data, err, expected, expect_err
        ));
endtask

function automatic logic [31:0] weight_word(int w);
  logic [31:0] v = '0;
  for (int j = 0; j < 8; j++) v[4*j+:4] = 4'(model.weight[8*w+j]);
  return v;
endfunction

// Program every weight through APB, each from 1 to the limit given
task automatic random_weights(int limit);
  for (int w = 0; w < NUM_MEMS / 8; w++) begin
    for (int j = 0; j < 8; j++) model.weight[8*w+j] = $urandom_range(limit, 1);
    write_ok('h100 + 4 * w, weight_word(w));
  end
endtask

task automatic default_weights();
  for (int m = 0; m < NUM_MEMS; m++) model.weight[m] = reset_weight(m);
  for (int w = 0; w < NUM_MEMS / 8; w++) write_ok('h100 + 4 * w, weight_word(w));
endtask

task automatic random_script(int fail_percent, int refuse_percent);
  for (int m = 0; m < NUM_MEMS; m++) begin
    script[m].delete();
    for (int k = 0; k < 4; k++) begin
      answer_t a = make_answer(JR_PASS);
      int roll = $urandom_range(99);
      if (roll < refuse_percent) begin
        a.code = JR_REFUSED;
      end else if (roll < refuse_percent + fail_percent) begin
        a.code = JR_FAIL;
        a.fails = $urandom_range(65535, 1);
        a.overflow = $urandom_range(1);
        a.verdict = verdict_e'($urandom_range(3, 1));
        a.has_repair = $urandom_range(1);
        a.repair = random_repair(m, allocation(img[m]));
      end
      script[m].push_back(a);
    end
  end
endtask

task automatic clear_scripts();
  for (int m = 0; m < NUM_MEMS; m++) script[m].delete();
endtask

task automatic run_and_check(logic [63:0] w, string what);
  begin_run(w);
  push(w);
  finish_run(what);
  wait_idle();
endtask

// DIAG payload as the log answers it, zero fail fields when no answer came
function automatic logic [51:0] diag_payload(int m, bit answered);
  logic [51:0] p = '0;
  if (answered) begin
    p[43] = log_overflow[m];
    p[42:27] = 16'(log_fails[m]);
  end
  p[26:23] = model.outcome[m];
  return p;
endfunction

// Registers

// Each value is written by APB and then by CONFIG. Bits 31:24 take no part in the check.
task automatic test_watchdog_minimum();
  logic [31:0] values[$];
  logic [31:0] kept;
  bit err;
  values = '{32'd0, 32'd1, 32'd63, 32'd64, 32'd65535, 32'hFF00_003F, 32'h0100_0000, 32'hFF00_0040};
  kept = 32'(watchdog);
  foreach (values[i]) begin
    bit refused = watchdog_refused(values[i]);
    logic [31:0] expected = refused ? kept : {8'd0, values[i][23:0]};
    string what = $sformatf("WATCHDOG %h", values[i]);

    // Write by APB
    reg_write('h02C, values[i], err);
    if (err != refused) error($sformatf("%s by APB: pslverr %0b", what, err));
    read_expect('h02C, expected);
    wait_cycles(1);
    if (32'(watchdog) != expected) error($sformatf("%s by APB: output %h", what, watchdog));

    // Put back the previous value, then write by CONFIG
    write_ok('h02C, kept);
    push(config_word('h02C, values[i]));
    expect_completion(OP_CONFIG, refused ? RC_INVALID : RC_OK, '0, {what, " by CONFIG"});
    wait_idle();
    read_expect('h02C, expected);
    if (32'(watchdog) != expected) error($sformatf("%s by CONFIG: output %h", what, watchdog));
    kept = expected;
  end
  write_ok('h02C, 32'h00C0_FFEE);
endtask

task automatic test_registers();
  logic [31:0] data;
  bit err;
  int fault_clears;
  int bad_addr[$];
  $display("registers: reset values, writes and refused accesses");

  // Reset values
  read_expect('h024, 24);
  read_expect('h028, 2000000);
  read_expect('h02C, 65535);
  read_expect('h030, 2665);
  read_expect('h034, 54);
  read_expect('h038, 32'h33);
  read_expect('h040, fuse_status);
  read_expect('h03C, 0);
  for (int w = 0; w < NUM_MEMS / 8; w++) read_expect('h100 + 4 * w, weight_word(w));
  for (int e = 0; e < 32; e++) read_expect('h400 + 4 * e, 0);
  check_results("reset");
  check_sig("reset");
  if (watchdog != 65535 || fuse_prog != 2665 || fuse_sense != 54 || fuse_retry != 8'h33)
    error("settings outputs after reset");

  // Writes and read-back
  write_ok('h024, 32'hFFFF_FF30);
  read_expect('h024, 32'h30);
  write_ok('h024, 24);
  write_ok('h028, 32'hAB12_3456);
  read_expect('h028, 32'h12_3456);
  write_ok('h028, DEFAULT_PAUSE);
  write_ok('h02C, 32'h00C0_FFEE);
  read_expect('h02C, 32'hC0_FFEE);
  write_ok('h030, 32'h1_2345);
  read_expect('h030, 32'h2345);
  write_ok('h034, 77);
  write_ok('h038, 32'h1F);
  read_expect('h038, 32'h1F);
  write_ok('h038, 32'hFFFF_FFA5);
  read_expect('h038, 32'hA5);
  fuse_status = 32'hFEDC_BA98;
  read_expect('h040, fuse_status);
  reg_write('h040, 32'h0, err);
  if (!err) error("write to FUSE_STATUS accepted");
  read_expect('h040, fuse_status);
  wait_cycles(2);
  if (watchdog != 24'hC0_FFEE || fuse_prog != 16'h2345 || fuse_sense != 77 || fuse_retry != 8'hA5)
    error("settings outputs after writes");

  // Refused accesses
  bad_addr = '{'h044, 'h0FC, 'h026, 'h101, 'h100 + 4 * (NUM_MEMS / 8), 'h480, 'h5FC, 'h602, 'h800,
              'hFFC};
  if (NUM_MEMS < 128) bad_addr.push_back('h200 + 4 * NUM_MEMS);
  if (NUM_MEMS < 128) bad_addr.push_back('h600 + 4 * NUM_MEMS);
  foreach (bad_addr[i]) begin
    reg_write(bad_addr[i], 32'h1111_1111, err);
    if (!err) error($sformatf("write to %03h accepted", bad_addr[i]));
    read_expect(bad_addr[i], 0, 1);
  end
  reg_write('h200, 32'h1, err);
  if (!err) error("write to RESULT accepted");
  reg_write('h600 + 4 * (NUM_MEMS - 1), 32'h1_0000, err);
  if (!err) error("write to SIG accepted");
  read_expect('h600 + 4 * (NUM_MEMS - 1), 0);
  reg_write('h100, 32'h1111_1101, err);
  if (!err) error("zero weight accepted");
  read_expect('h100, weight_word(0));
  reg_write('h100, 32'h0111_1111, err);
  if (!err) error("zero weight in the top field accepted");

  // Refuse WATCHDOG values below the minimum by APB and by CONFIG
  test_watchdog_minimum();

  // Weights
  for (int j = 0; j < 8; j++) model.weight[j] = j + 8;
  write_ok('h100, weight_word(0));
  read_expect('h100, weight_word(0));
  default_weights();

  // Fault read-back and clear
  fault = 1'b1;
  fault_code = 4'h5;
  read_expect('h03C, 32'h51);
  fault_clears = 0;
  fork
    begin
      repeat (8) begin
        @(posedge clk);
        if (fault_clear) fault_clears++;
      end
    end
    begin
      write_ok('h03C, 32'h0);
      write_ok('h03C, 32'h1);
    end
  join
  if (fault_clears != 1) error($sformatf("%0d fault clears for one write of 1", fault_clears));
  fault = 1'b0;
  fault_code = 4'h0;

  // A CONFIG write wins over an APB write to the same register in the same cycle
  reg_setup('h024, 55);
  push(config_word('h024, 77));
  regs.wr_valid <= 1'b1;
  do @(negedge clk); while (!dut.u_regs.cfg_valid);
  @(posedge clk);
  regs.wr_valid <= 1'b0;
  expect_completion(OP_CONFIG, RC_OK, '0, "CONFIG against APB");
  read_expect('h024, 77);
  write_ok('h024, 24);
  wait_idle();
endtask

// Repair commands

function automatic logic [63:0] analyze_word(logic [7:0] groups);
  logic [63:0] w = '0;
  w[63:60] = OP_ANALYZE;
  w[41:34] = groups;
  return w;
endfunction

// Check ANALYZE records against the image model, and mark the memories analysed in it
task automatic expect_analyze(logic [7:0] group_field, string what);
  logic [NUM_GROUPS-1:0] groups = (group_field == 8'hFF) ? '1 : group_field[NUM_GROUPS-1:0];
  int counts[4] = '{0, 0, 0, 0};
  logic [63:0] rec;
  logic [51:0] payload = '0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    image_t e = img[m];
    bit sig = model.sig_fail[m];
    if (!groups[m/CPG]) continue;
    next_record(rec);
    if (rec != verdict_record(m, e, 0, sig))
      error($sformatf("%s: VERDICT %h, expected %h", what, rec, verdict_record(m, e, 0, sig)));
    for (int i = 0; i < SPARE_ROWS; i++) begin
      if (!(e.rows[i].state.used || e.rows[i].state.defective)) continue;
      next_record(rec);
      if (rec != spare_record(m, 0, i, e.rows[i].state, int'(e.rows[i].row)))
        error($sformatf("%s: SPARE %h for row %0d of memory %0d", what, rec, i, m));
    end
    for (int i = 0; i < SPARE_COLS; i++) begin
      if (!(e.cols[i].state.used || e.cols[i].state.defective)) continue;
      next_record(rec);
      if (rec != spare_record(m, 1, i, e.cols[i].state, int'(e.cols[i].bit_index)))
        error($sformatf("%s: SPARE %h for column %0d of memory %0d", what, rec, i, m));
    end
    if (sig) counts[VD_UNREPAIRABLE]++;
    else if (e.tested) counts[int'(e.verdict)]++;
    else counts[0]++;
    img[m].analysed = 1;
  end
  payload[51:44] = 8'(counts[0]);
  payload[43:36] = 8'(counts[1]);
  payload[35:28] = 8'(counts[2]);
  payload[27:20] = 8'(counts[3]);
  expect_completion(OP_ANALYZE, (counts[2] + counts[3] > 0) ? RC_FAIL : RC_OK, payload, what);
  wait_idle();
  check_image(what);
endtask

// Expected REPAIR SOFT: the re-test jobs of every memory, the records and the completion,
// worked out on the image model from the scripted answers
task automatic plan_repair(bit chain_error, output rcode_e code, output logic [51:0] payload,
                           output logic [63:0] recs[$]);
  bit took[NUM_MEMS];
  bit member[NUM_MEMS];
  bit part[NUM_MEMS];
  bit failed[NUM_MEMS];
  bit not_run[NUM_MEMS];
  bit passed[NUM_MEMS];
  answer_t plan[NUM_MEMS][$];
  int round = 1;
  int repaired = 0;
  int not_repaired = 0;
  int missed = 0;
  recs.delete();
  planned_shifts = 0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    plan[m] = script[m];
    retests[m].delete();
    // An analysed memory whose signature failed takes part in nothing and is not repaired. A
    // member with no setting to re-test takes part in the shift and is not run.
    took[m] = img[m].analysed && (img[m].verdict == VD_REPAIRABLE || model.sig_fail[m]);
    member[m] = took[m] && !model.sig_fail[m];
    part[m] = member[m] && holds_retest(img[m].failing, code_stale[m]);
    failed[m] = 0;
    not_run[m] = member[m] && !part[m];
    passed[m] = 0;
  end
  forever begin
    bit any = 0;
    bit again = 0;
    foreach (member[m]) any |= member[m];
    if (!any) break;
    planned_shifts++;
    if (chain_error) begin
      foreach (part[m]) if (part[m]) not_run[m] = 1;
      break;
    end
    foreach (img[m]) img[m] = shifted(img[m], model.sig_fail[m]);
    for (int pass = 0; pass < RETEST_PASSES; pass++) begin
      for (int m = 0; m < NUM_MEMS; m++) begin
        int refusals = 0;
        bit done = 0;
        if (!part[m] || failed[m] || not_run[m] || !holds_pass(img[m].failing, pass, code_stale[m]))
          continue;
        if (model.weight[m] > budget_reg) begin
          not_run[m] = 1;
          model.set_outcome(m, MO_OVER_BUDGET);
          continue;
        end
        while (!done) begin
          retest_t t;
          answer_t a = (plan[m].size() > 0) ? plan[m].pop_front() : make_answer(JR_PASS);
          t.fields = retest_job(img[m], pass);
          t.alg = t.fields.alg;
          retests[m].push_back(t);
          done = 1;
          unique case (a.code)
            JR_PASS: model.set_outcome(m, MO_PASS, a.fails, a.overflow);
            JR_FAIL: begin
              img[m] = take_allocation(img[m], a.has_repair ? a.repair : t.fields.kept);
              img[m].verdict = a.verdict;
              failed[m] = 1;
              model.set_outcome(m, MO_FAIL, a.fails, a.overflow);
            end
            JR_REFUSED: begin
              refusals++;
              if (refusals <= BUSY_RETRIES) begin
                done = 0;
              end else begin
                not_run[m] = 1;
                model.set_outcome(m, MO_NOT_TESTED);
              end
            end
            default: begin
              not_run[m] = 1;
              model.set_outcome(m, MO_NOT_TESTED);
            end
          endcase
        end
      end
    end
    foreach (part[m]) if (part[m] && !failed[m] && !not_run[m]) passed[m] = 1;
    foreach (part[m]) again |= part[m] && failed[m];
    if (round >= REPAIR_ROUNDS || !again) break;
    foreach (part[m]) begin
      part[m]   = part[m] && failed[m] && img[m].verdict == VD_REPAIRABLE;
      member[m] = part[m];
      failed[m] = 0;
    end
    round++;
  end

  // A memory with the lost flag is never repaired, and counts as not run unless a re-test failed
  for (int m = 0; m < NUM_MEMS; m++) begin
    bit repaired_now = passed[m] && !img[m].failing.lost;
    if (!took[m]) continue;
    if (repaired_now) begin
      img[m].verdict  = VD_CLEAN;
      img[m].tested   = 0;
      img[m].analysed = 0;
      img[m].failing  = '0;
      repaired++;
    end else if (not_run[m] || passed[m]) begin
      missed++;
    end else begin
      not_repaired++;
    end
    recs.push_back(verdict_record(m, img[m], repaired_now, model.sig_fail[m]));
  end
  payload = '0;
  payload[51:44] = 8'(repaired);
  payload[43:36] = 8'(not_repaired);
  payload[35:28] = 8'(missed);
  if (chain_error && planned_shifts > 0) code = RC_CHAIN_ERROR;
  else if (missed > 0) code = RC_NOT_TESTED;
  else if (not_repaired > 0) code = RC_FAIL;
  else code = RC_OK;
endtask

// Run REPAIR SOFT against the plan
task automatic repair_and_check(string what);
  rcode_e code;
  logic [51:0] payload;
  logic [63:0] recs[$];
  logic [63:0] rec;
  int shifts_before = ops_done[RO_SHIFT];
  plan_repair(op_code_next == RC_CHAIN_ERROR, code, payload, recs);
  in_repair   = 1;
  retest_jobs = 0;
  push({OP_REPAIR_SOFT, 60'h0});
  foreach (recs[i]) begin
    next_record(rec);
    if (rec != recs[i]) error($sformatf("%s: record %h, expected %h", what, rec, recs[i]));
  end
  expect_completion(OP_REPAIR_SOFT, code, payload, what);
  $display("  %s: %s, %0d shifts, %0d re-tests, %0d repaired, %0d not repaired, %0d not run",
           what, code.name(), ops_done[RO_SHIFT] - shifts_before, retest_jobs, payload[51:44],
           payload[43:36], payload[35:28]);
  wait_idle();
  in_repair = 0;
  if (ops_done[RO_SHIFT] - shifts_before != planned_shifts)
    error($sformatf("%s: %0d shifts, expected %0d", what, ops_done[RO_SHIFT] - shifts_before,
                    planned_shifts));
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (retests[m].size() != 0)
      error($sformatf("%s: %0d re-tests of memory %0d not run", what, retests[m].size(), m));
    script[m].delete();
  end
  check_image(what);
  check_results(what);
endtask

task automatic fuse_and_check(opcode_e opcode, string what);
  push({opcode, 60'h0});
  expect_completion(opcode, op_code_next, {op_info_next, 20'h0}, what);
  wait_idle();
endtask

// Validation

function automatic logic [63:0] random_word();
  logic [63:0] w = {$urandom, $urandom};
  int shape = $urandom_range(9);
  w[63:60] = 4'($urandom_range(15));
  if (shape < 4) w[63:60] = OP_RUN;
  if (shape == 4) w[63:60] = OP_CONFIG;
  if (shape == 5) w[63:60] = OP_DIAG;
  if (shape == 6) w[63:60] = OP_SIGNATURE;
  // Clear most spare fields so that many words pass
  if ($urandom_range(3) != 0) begin
    unique case (w[63:60])
      OP_RUN: begin
        w[1:0]   = 0;
        w[56:52] = 0;
        if ($urandom_range(1)) w[58:57] = 2'($urandom_range(1));
        if (w[59]) begin
          w[41] = 0;
          if (NUM_MEMS < 128) w[40:34] = 7'($urandom_range(NUM_MEMS - 1));
        end else if ($urandom_range(1)) begin
          w[41:34] = 8'hFF;
        end else begin
          w[41:34] = 8'($urandom_range((1 << NUM_GROUPS) - 1));
        end
        if (w[33:26] < 8 && $urandom_range(1)) w[33:26] = 0;
        w[25:2] = 24'($urandom_range(100));
      end
      OP_DIAG: begin
        w[59:41] = 0;
        w[33:0]  = 0;
        if (NUM_MEMS < 128 && $urandom_range(1)) w[40:34] = 7'($urandom_range(NUM_MEMS - 1));
      end
      OP_ANALYZE: begin
        w[59:42] = 0;
        w[33:0]  = 0;
      end
      OP_CONFIG: begin
        w[47:32] = 0;
        unique case ($urandom_range(
            3
        ))
          0: w[59:48] = 12'h02C;
          1: w[59:48] = 12'h030 + 12'(4 * $urandom_range(2));
          2: w[59:48] = 12'h100 + 12'(4 * $urandom_range(NUM_MEMS / 8 - 1));
          default: w[59:48] = 12'($urandom_range('h7FF));
        endcase
      end
      OP_REPAIR_SOFT, OP_FUSE_PROGRAM, OP_FUSE_LOAD: w[59:0] = 0;
      OP_SIGNATURE: begin
        w[59:57] = 0;
        if (NUM_MEMS < 128) w[54:48] = 7'($urandom_range(NUM_MEMS - 1));
        if (w[56:55] == 3) begin
          w[47:16] = 0;
          if (w[15:14] != 3 && $urandom_range(1)) w[13:9] = 0;
        end else if ($urandom_range(1)) begin
          for (int i = 0; i < 48; i++) if (48 * int'(w[56:55]) + i >= MAX_WIDTH) w[i] = 0;
        end
      end
      OP_INFIELD: begin
        w[59] = 0;
        w[33:26] = 0;
        w[1:0] = 0;
        if (w[58:57] != 3) w[56:52] = 0;
      end
      default: ;
    endcase
  end
  // Keep STATUS and ABORT out of the queue
  if (w[63:60] == OP_STATUS || w[63:60] == OP_ABORT) w[63:60] = 4'hB;
  return w;
endfunction

task automatic check_word(logic [63:0] w, string what);
  rcode_e code;
  unique case (classify(
      w, ucode, code
  ))
    EXP_RUN: begin
      run_and_check(w, what);
    end
    EXP_DIAG: begin
      int m = int'(w[40:34]);
      push(w);
      expect_diag(m, RC_OK, what);
    end
    EXP_SIGNATURE: begin
      int writes = sig_writes.size();
      push(w);
      expect_completion(OP_SIGNATURE, RC_OK, '0, what);
      check_sig_write(w, writes, what);
    end
    EXP_CONFIG: begin
      int addr = int'(w[59:48]);
      push(w);
      expect_completion(OP_CONFIG, RC_OK, '0, what);
      if (weight_reg(addr)) begin
        for (int j = 0; j < 8; j++) model.weight[8*((addr-'h100)/4)+j] = int'(w[4*j+:4]);
      end
      if (addr == 'h024) budget_reg = int'(w[7:0]);
      if (addr == 'h028) pause_reg = int'(w[23:0]);
      if (addr >= 'h400) ucode.write((addr - 'h400) / 4, w[17:0]);
    end
    EXP_ANALYZE: begin
      push(w);
      expect_analyze(w[41:34], what);
    end
    EXP_REPAIR: repair_and_check(what);
    EXP_FUSE:   fuse_and_check(opcode_e'(w[63:60]), what);
    EXP_INFIELD: begin
      start_infield(w, RC_OK, what);
      end_infield(what);
    end
    default: begin
      push(w);
      expect_completion(w[63:60], code, '0, what);
    end
  endcase
endtask

// Carry out every checked command in one process, so that its checks are built once
logic [63:0] command_word;
string command_what;
bit command_request = 0;

initial begin
  forever begin
    wait (command_request);
    check_word(command_word, command_what);
    command_request = 0;
  end
end

task automatic check_command(logic [63:0] w, string what);
  command_word = w;
  command_what = what;
  command_request = 1;
  wait (!command_request);
endtask

task automatic test_validation();
  logic [63:0] cases[$];
  int fuzz = 300;
  $display("validation: directed and random command words");
  job_min = 10;
  job_max = 40;
  ready_percent = 70;

  // Directed cases, each against the model's reading of the rules
  cases.push_back(64'h0);
  cases.push_back({4'hB, 60'h0});
  cases.push_back({4'hF, 60'h0});
  cases.push_back(run_word(0, 0, 8'h01, 0, 0, 1, 0, 0, 0) | 64'h1);
  cases.push_back(run_word(0, 0, 8'h00, 0, 0, 1, 0, 0, 0));
  cases.push_back(run_word(0, 0, 8'(1 << NUM_GROUPS), 0, 0, 1, 0, 0, 0));
  cases.push_back(run_word(0, 0, 8'h7F, 0, 0, 1, 0, 0, 0));
  cases.push_back(run_word(1, NUM_MEMS - 1, 0, 0, 0, 1, 0, 0, 0) | (64'h1 << 41));
  cases.push_back(run_word(1, 127, 0, 0, 0, 1, 0, 0, 0));
  cases.push_back(run_word(0, 0, 8'h01, 0, 0, 0, 0, 0, 0));
  cases.push_back(run_word(0, 0, 8'h01, 0, 0, 0, 1 << 8, 0, 0));
  cases.push_back(run_word(0, 0, 8'h01, 0, 0, 0, 1 << (NUM_BG - 1), 0, 0));
  cases.push_back(run_word(0, 0, 8'h01, 0, 3, 1, 0, 0, 0));
  cases.push_back(run_word(0, 0, 8'h01, 3, 0, 1, 0, 0, 0));
  cases.push_back(run_word(0, 0, 8'h01, 2, 0, 1, 0, 0, 0));
  cases.push_back(run_word(0, 0, 8'h01, 2, 1, 1, 0, 0, 0));
  cases.push_back(run_word(1, 3, 0, 1, 0, 0, 3, 4, 7));
  cases.push_back(diag_word(NUM_MEMS - 1));
  cases.push_back(diag_word(127));
  cases.push_back(diag_word(0) | (64'h1 << 41));
  cases.push_back({4'h3, 18'h0, 8'hFF, 34'h0});
  cases.push_back({4'h3, 18'h0, 8'h00, 34'h0});
  cases.push_back({4'h3, 18'h0, 8'h01, 34'h1});
  cases.push_back({4'h4, 60'h0});
  cases.push_back({4'h4, 60'h100});
  cases.push_back({4'h5, 60'h0});
  cases.push_back({4'h6, 60'h0});
  cases.push_back({4'h6, 59'h0, 1'b1});
  cases.push_back({4'h7, 1'b0, 2'd0, 5'd0, 10'd64, 8'h03, 8'd0, 24'd50000, 2'd0});
  cases.push_back({4'h7, 1'b0, 2'd0, 5'd0, 10'd64, 8'h03, 8'd1, 24'd50000, 2'd0});
  cases.push_back({4'h7, 1'b0, 2'd3, 5'd0, 10'd64, 8'h03, 8'd0, 24'd50000, 2'd0});
  cases.push_back(config_word('h024, 30));
  cases.push_back(config_word('h024, 24));
  cases.push_back(config_word('h025, 30));
  cases.push_back(config_word('h000, 30));
  cases.push_back(config_word('h014, 30));
  cases.push_back(config_word('h200, 30));
  cases.push_back(config_word('h100, 32'h1111_1110));
  cases.push_back(config_word('h100, weight_word(0)));
  cases.push_back(config_word('h100, weight_word(0)) | (64'h1 << 40));
  cases.push_back(config_word('h03C, 0));
  cases.push_back(config_word('h02C, 0));
  cases.push_back(config_word('h02C, 1));
  cases.push_back(config_word('h02C, 63));
  cases.push_back(config_word('h02C, 64));
  cases.push_back(config_word('h02C, 65535));
  cases.push_back(config_word('h02C, 32'hFF00_003F));
  foreach (cases[i]) check_command(cases[i], $sformatf("directed case %0d", i));

  // Random words
  void'($value$plusargs("fuzz=%d", fuzz));
  for (int i = 0; i < fuzz; i++) check_command(random_word(), $sformatf("random word %0d", i));
  default_weights();
  write_ok('h024, 24);
  budget_reg = 24;
  write_ok('h028, DEFAULT_PAUSE);
  pause_reg = DEFAULT_PAUSE;
  check_results("after validation");
  wait_idle();
endtask

// Dispatch order, one event at a time

task automatic test_order();
  int budgets[3];
  $display("order: most-work group first, largest fitting memory, budget kept");
  serial = 1;
  check_order = 1;
  ready_random = 0;
  ready_percent = 80;
  job_min = 40;
  job_max = 400;
  clear_scripts();

  // Default weights under a tight budget, then random weights
  budgets = '{3, 5, 12};
  foreach (budgets[i]) begin
    run_and_check(run_word(0, 0, 8'hFF, 0, 0, 1, 0, budgets[i], 0), $sformatf(
                  "ordered RUN under budget %0d", budgets[i]));
  end
  for (int k = 0; k < 3; k++) begin
    random_weights(6);
    random_script(20, 0);
    run_and_check(run_word(0, 0, 8'hFF, 1, 0, 0, 9'h05, $urandom_range(16, 6), 1000), $sformatf(
                  "ordered RUN with random weights %0d", k));
  end
  check_results("after ordered RUNs");

  // A weight write while a RUN runs applies to later dispatches
  default_weights();
  clear_scripts();
  begin
    logic [63:0] w = run_word(0, 0, 8'hFF, 0, 0, 1, 0, 4, 0);
    int written = 0;
    begin_run(w);
    push(w);
    while (!model.finished() || written == 0) begin
      int g;
      int m;
      @(posedge clk);
      if (written == 0 && dispatches > 0 && !model.pick(g, m) && now - last_dn > GAP) begin
        int word = -1;
        for (int mem = NUM_MEMS - 1; mem >= 0; mem--) if (model.pending[mem]) word = mem / 8;
        if (word >= 0) begin
          hold_results = 1;
          for (int j = 0; j < 8; j++) model.weight[8*word+j] = 1 + (model.weight[8*word+j] % 3);
          write_ok('h100 + 4 * word, weight_word(word));
          hold_results = 0;
          written = 1;
        end
      end
      if (model.finished() && written == 0) written = 2;
    end
    finish_run("RUN with a weight change");
    wait_idle();
  end
  default_weights();

  // Single memories
  for (int k = 0; k < 4; k++) begin
    int m = $urandom_range(NUM_MEMS - 1);
    run_and_check(run_word(1, m, 0, 0, 0, 0, 9'h1, 0, 0), $sformatf("RUN of memory %0d", m));
  end
  check_results("after single RUNs");
  serial = 0;
  check_order = 0;
endtask

// Busy refusals

task automatic test_refusal();
  answer_t refuse;
  answer_t pass;
  answer_t failing;
  $display("refusal: retried after the rest of the group, at most twice");
  serial = 1;
  check_order = 1;
  job_min = 40;
  job_max = 300;
  clear_scripts();
  refuse = make_answer(JR_REFUSED);
  pass = make_answer(JR_PASS);
  failing = make_answer(JR_FAIL, 3, 0, VD_REPAIRABLE);

  // Memory 1 refused once, 2 twice then fails, 3 three times, 4 every time
  script[1] = '{refuse, pass};
  script[2] = '{refuse, refuse, failing};
  script[3] = '{refuse, refuse, refuse, pass};
  script[4] = '{refuse, refuse, refuse, refuse};
  script[CPG+1] = '{refuse, refuse, pass};
  run_and_check(run_word(0, 0, 8'hFF, 0, 0, 1, 0, 12, 0), "RUN with refusals");
  if (model.outcome[3] != MO_NOT_TESTED || model.outcome[4] != MO_NOT_TESTED ||
      model.outcome[1] != MO_PASS || model.outcome[2] != MO_FAIL)
    error("refusal outcomes in the model");

  // A single memory refused three times
  script[5] = '{refuse, refuse, refuse};
  run_and_check(run_word(1, 5, 0, 0, 0, 1, 0, 0, 0), "single memory refused three times");
  check_results("after refusals");
  clear_scripts();
  serial = 0;
  check_order = 0;
endtask

// Budget under random timing

task automatic test_budget();
  int runs = 6;
  $display("budget: random weights, budgets, answers and link readiness");
  serial = 0;
  check_order = 0;
  ready_random = 30;
  ready_percent = 60;
  job_min = 5;
  job_max = 300;
  void'($value$plusargs("budget_runs=%d", runs));
  for (int k = 0; k < runs; k++) begin
    random_weights(15);
    random_script(25, 15);
    run_and_check(run_word(0, 0, 8'hFF, $urandom_range(1), 0, 1, 0, $urandom_range(40, 1), 0),
                  $sformatf("random RUN %0d", k));
  end
  check_results("after random RUNs");
  default_weights();
  clear_scripts();
  ready_random  = 0;
  ready_percent = 100;
endtask

// Retirement order

// Poll the RESULT entries of two memories until both show OVER_BUDGET, and check that the first
// shows it no later than the second
task automatic retire_order(int first, int second, int budget, string what);
  int seen_first = -1;
  int seen_second = -1;
  int polls = 0;
  logic [63:0] w = run_word(0, 0, 8'hFF, 0, 0, 1, 0, budget, 0);
  logic [31:0] data;
  bit err;
  begin_run(w);
  push(w);
  while ((seen_first < 0 || seen_second < 0) && polls < 200) begin
    reg_read('h200 + 4 * first, data, err);
    if (seen_first < 0 && data[3:0] == MO_OVER_BUDGET) seen_first = polls;
    reg_read('h200 + 4 * second, data, err);
    if (seen_second < 0 && data[3:0] == MO_OVER_BUDGET) seen_second = polls;
    polls++;
  end
  if (seen_first < 0 || seen_second < 0 || seen_first > seen_second)
    error($sformatf(
          "%s: memory %0d retired at poll %0d, memory %0d at poll %0d",
          what,
          first,
          seen_first,
          second,
          seen_second
          ));
  finish_run(what);
  wait_idle();
endtask

task automatic test_retire();
  $display("retire: over-budget memories leave lowest group and collar first");
  ready_percent = 100;
  job_min = 200;
  job_max = 300;
  clear_scripts();

  // Clear the entries, then make memories 1, 3 and CPG+2 too heavy for a budget of 5
  for (int m = 0; m < NUM_MEMS; m++) model.weight[m] = 1;
  for (int word = 0; word < NUM_MEMS / 8; word++) write_ok('h100 + 4 * word, weight_word(word));
  run_and_check(run_word(0, 0, 8'hFF, 0, 0, 1, 0, 0, 0), "RUN that passes every memory");
  model.weight[1] = 9;
  model.weight[3] = 9;
  model.weight[CPG+2] = 9;
  write_ok('h100, weight_word(0));
  write_ok('h100 + 4 * ((CPG + 2) / 8), weight_word((CPG + 2) / 8));
  retire_order(1, 3, 5, "lower collar first");
  run_and_check(run_word(0, 0, 8'hFF, 0, 0, 1, 0, 0, 0), "RUN that passes every memory again");
  retire_order(1, CPG + 2, 5, "lower group first");
  default_weights();
endtask

// Microcode

function automatic logic [17:0] element(bit last, int ops);
  logic [17:0] e = '0;
  e[17] = last;
  e[9:8] = 2'(ops - 1);
  e[7:0] = 8'($urandom);
  e[15:10] = 6'($urandom);
  return e;
endfunction

task automatic test_ucode();
  bit err;
  logic [63:0] w;
  int starts[6] = '{0, 3, 13, 20, 21, 31};
  int dispatched;
  $display("ucode: shadow, written flags, copies to every group, user algorithm checks");
  ready_random = 40;
  job_min = 100;
  job_max = 300;

  // APB writes of entries 4 to 9, last at 9
  for (int e = 4; e <= 9; e++) begin
    ucode.write(e, element(e == 9, 1 + e % 4));
    write_ok('h400 + 4 * e, {14'h3FFF, ucode.entry[e]});
  end
  for (int e = 0; e < 32; e++) begin
    read_expect('h400 + 4 * e, ucode.written[e] ? {1'b1, 13'd0, ucode.entry[e]} : 0);
  end

  // CONFIG writes of entries 10 to 12, then entries 20 and 21 with no last flag
  for (int e = 10; e <= 12; e++) begin
    ucode.write(e, element(e == 12, 2));
    push(config_word('h400 + 4 * e, 32'(ucode.entry[e])));
    expect_completion(OP_CONFIG, RC_OK, '0, "CONFIG of a microcode entry");
  end
  for (int e = 20; e <= 21; e++) begin
    ucode.write(e, element(0, 1));
    write_ok('h400 + 4 * e, 32'(ucode.entry[e]));
  end

  // Every group gets every entry before its next job
  run_and_check(run_word(0, 0, 8'hFF, 3, 4, 1, 0, 0, 0), "user algorithm from entry 4");
  run_and_check(run_word(1, 1, 0, 3, 11, 0, 9'h3, 0, 0), "user algorithm from entry 11");
  for (int g = 0; g < NUM_GROUPS; g++) begin
    for (int e = 0; e < 32; e++) begin
      if (ucode.written[e] && (!ucode_seen_valid[g][e] || ucode_seen[g][e] != ucode.entry[e]))
        error($sformatf("group %0d lacks microcode entry %0d", g, e));
    end
  end

  // Undefined algorithms, unless earlier random CONFIG words defined them
  job_min = 20;
  job_max = 60;
  foreach (starts[i]) begin
    w = run_word(0, 0, 8'hFF, 3, starts[i], 1, 0, 0, 0);
    check_command(w, $sformatf("user algorithm from entry %0d", starts[i]));
  end

  // No APB write while a command runs
  job_min = 2000;
  job_max = 3000;
  w = run_word(0, 0, 8'hFF, 0, 0, 1, 0, 0, 0);
  dispatched = dispatches;
  begin_run(w);
  push(w);
  while (dispatches == dispatched) @(posedge clk);
  wait_cycles(10);
  reg_write('h400 + 4 * 30, 32'h1_0000, err);
  if (!err) error("microcode write accepted while a command runs");
  read_expect('h400 + 4 * 30, 0);
  finish_run("RUN during a refused microcode write");
  wait_idle();

  // A write right before a RUN reaches the groups first
  ucode.write(9, element(1, 4));
  write_ok('h400 + 4 * 9, 32'(ucode.entry[9]));
  job_min = 20;
  job_max = 60;
  run_and_check(run_word(0, 0, 8'hFF, 3, 4, 1, 0, 0, 0), "user algorithm after a rewrite");
  ready_random = 0;
endtask

// DIAG

function automatic log_entry_t random_entry(int m);
  log_entry_t e = '0;
  e.collar = COLLAR_W'(m % CPG);
  e.addr.bank = BANK_W'($urandom);
  e.addr.row = ROW_W'($urandom);
  e.addr.col = COL_W'($urandom);
  for (int b = 0; b < GEOM[m].width; b++) e.map[b] = 1'($urandom);
  e.count = LOG_COUNT_W'($urandom_range(255, 1));
  e.element = ELEM_W'($urandom);
  e.bg = BG_W'($urandom_range(NUM_BG - 1));
  return e;
endfunction

task automatic expect_diag(int m, rcode_e code, string what);
  int g = m / CPG;
  int entries = 0;
  logic [63:0] rec;
  logic [51:0] payload = '0;
  for (int i = 0; i < logs[g].size(); i++) begin
    log_entry_t e = logs[g][i].entry;
    logic [MAP_CHUNKS*48-1:0] map = (MAP_CHUNKS * 48)'(e.map);
    if (logs[g][i].collar != m % CPG) continue;
    entries++;
    next_record(rec);
    if (rec[63:60] != REC_DIAG_ENTRY || rec[59:53] != 7'(m) || rec[52:51] != 2'(e.addr.bank) ||
        rec[50:39] != 12'(e.addr.row) || rec[38:35] != 4'(e.addr.col) ||
        rec[34:30] != e.element || rec[29:26] != e.bg || rec[25:18] != e.count ||
        rec[17:12] != 6'(i) || rec[11:0] != 0)
      error($sformatf("%s: entry record %h for log index %0d", what, rec, i));
    for (int c = 0; c < MAP_CHUNKS; c++) begin
      next_record(rec);
      if (rec[63:60] != REC_DIAG_MAP || rec[59:53] != 7'(m) || rec[52:51] != 2'(c) ||
          rec[50:48] != 0 || rec[47:0] != map[48*c+:48])
        error($sformatf("%s: map record %h chunk %0d of index %0d", what, rec, c, i));
    end
  end
  payload = diag_payload(m, 1);
  payload[51:44] = 8'(entries);
  if (code == RC_OK) expect_signature_records(m, payload, what);
  expect_completion(OP_DIAG, code, payload, what);
endtask

task automatic test_diag();
  int full_group = NUM_GROUPS - 1;
  int full_mem = full_group * CPG + 2;
  int mems[5] = '{1, 3, 6, 0, 5};
  $display("diag: entries of one memory in index order, full log, backpressure");
  ready_percent = 40;

  // Mixed collars in group 0, a full log of one collar in the last group
  for (int g = 0; g < NUM_GROUPS; g++) logs[g].delete();
  for (int i = 0; i < 20; i++) begin
    int m = (i % 3 == 0) ? 1 : (i % 3 == 1) ? 3 : 6;
    logs[0].push_back('{collar: m, entry: random_entry(m)});
  end
  for (int i = 0; i < LOG_DEPTH; i++)
    logs[full_group].push_back('{collar: 2, entry: random_entry(full_mem)});

  foreach (mems[i]) begin
    diag_requests = 0;
    push(diag_word(mems[i]));
    expect_diag(mems[i], RC_OK, $sformatf("DIAG of memory %0d", mems[i]));
  end
  diag_requests = 0;
  push(diag_word(full_mem));
  expect_diag(full_mem, RC_OK, "DIAG of a full log");
  if (diag_requests != LOG_DEPTH)
    error($sformatf("%0d requests for a full log of %0d entries", diag_requests, LOG_DEPTH));

  // A group lost while a request waits, and tried again at the next DIAG
  ready_percent = 100;
  broken[0] = 1;
  push(diag_word(3));
  begin
    expect_completion(OP_DIAG, RC_NOT_TESTED, diag_payload(3, 0), "DIAG of an unreachable group");
  end
  broken[0] = 0;
  push(diag_word(6));
  expect_diag(6, RC_OK, "DIAG after the group returns");

  // A group lost while the records of an entry wait for room
  ready_percent = 5;
  push(diag_word(1));
  wait_records(2);
  lose_req[0] = 1;
  begin
    logic [63:0] rec;
    int streamed = 0;
    do begin
      next_record(rec);
      if (rec[63:60] == REC_DIAG_ENTRY) streamed++;
    end while (rec[63:60] != REC_COMPLETION && rec != '0);
    if (rec[59:52] != {OP_DIAG, RC_NOT_TESTED} || int'(rec[51:44]) != streamed)
      error($sformatf("DIAG of a group lost during its records: %h after %0d entries", rec, streamed
            ));
  end
  ready_percent = 100;
  broken[0] = 0;
  push(diag_word(1));
  expect_diag(1, RC_OK, "DIAG after the second loss");

  // The fail count and overflow flag are the log's, gone once a later RUN clears it
  logs[0].delete();
  script[1] = '{make_answer(JR_FAIL, 77, 1, VD_REPAIRABLE)};
  run_and_check(run_word(1, 1, 0, 0, 0, 1, 0, 0, 0), "RUN that fails memory 1");
  push(diag_word(1));
  expect_diag(1, RC_OK, "DIAG right after the RUN");
  if (diag_payload(1, 1) [43:27] != {1'b1, 16'd77}) error("log stand-in lost the count");
  run_and_check(run_word(1, 2, 0, 0, 0, 1, 0, 0, 0), "RUN of another memory of the group");
  push(diag_word(1));
  expect_diag(1, RC_OK, "DIAG after the log was cleared");
  if (diag_payload(1, 1) [43:27] != 0) error("log stand-in kept a cleared count");
  read_expect('h204, {16'd77, 11'd0, 1'b1, 4'(MO_FAIL)});

  // After a job that ABORT stopped the log holds fails that the result table never saw, and
  // the log's own values are reported, with an entry and without one
  log_fails[1] = 5;
  log_overflow[1] = 1;
  logs[0].push_back('{collar: 1, entry: random_entry(1)});
  push(diag_word(1));
  expect_diag(1, RC_OK, "DIAG of the log's own count with an entry");
  logs[0].delete();
  log_fails[1] = 1234;
  log_overflow[1] = 0;
  push(diag_word(1));
  expect_diag(1, RC_OK, "DIAG of the log's own count with no entry");
  if (unreachable_drive[0]) error("link stand-in kept the group unreachable");
  wait_idle();
endtask

// STATUS

function automatic logic [51:0] status_payload(int cmd_level, bit busy, int opcode,
                                                bit infield = 0);
  status_word_t s = '0;
  logic [51:0] p = '0;
  s.cmd_level = 4'(cmd_level);
  s.res_level = res_level_drive;
  s.busy = busy;
  s.infield = infield;
  s.repair_ready = repair_ready;
  s.repair_error = repair_error;
  s.fault = fault;
  s.fault_code = fault_code;
  s.jtag_overflow = jtag_overflow_drive;
  s.opcode = 4'(opcode);
  s.unreachable = 8'(unreachable_drive);
  p[51:20] = s;
  return p;
endfunction

task automatic test_status();
  int first;
  logic [63:0] rec;
  int position;
  $display("status: record contents and bypass of a stalled command");
  ready_percent = 100;

  // Idle, then with every reported input changed
  status_count  = 1;
  expect_completion(OP_STATUS, RC_OK, status_payload(0, 0, 0), "STATUS when idle");
  res_level_drive = 6'd17;
  jtag_overflow_drive = 1'b1;
  fault = 1'b1;
  fault_code = 4'h3;
  repair_error = 1'b1;
  wait_cycles(2);
  status_count = 1;
  expect_completion(OP_STATUS, RC_OK, status_payload(0, 0, 0), "STATUS with every flag set");
  fault = 1'b0;
  fault_code = 4'h0;
  repair_error = 1'b0;
  jtag_overflow_drive = 1'b0;

  // Behind a stalled DIAG: at most the record already written goes first
  if (logs[0].size() == 0) begin
    for (int i = 0; i < 5; i++) logs[0].push_back('{collar: 1, entry: random_entry(1)});
  end
  ready_percent = 0;
  push(diag_word(1));
  while (!cmd.status.busy) @(posedge clk);
  wait_cycles(100);
  first = records.size();
  status_count = 3;
  wait_cycles(50);
  ready_percent = 100;
  wait_cycles(50);
  position = -1;
  for (int i = first; i < records.size(); i++) begin
    if (records[i][63:56] == {REC_COMPLETION, OP_STATUS}) begin
      position = i - first;
      break;
    end
  end
  if (position < 0 || position > 1) error($sformatf("STATUS record at position %0d", position));
  for (int k = 0; k < 3; k++) begin
    rec = records[first+position+k];
    if (rec != {REC_COMPLETION, OP_STATUS, RC_OK, status_payload(0, 1, OP_DIAG)})
      error($sformatf("STATUS record %0d behind DIAG: %h", k, rec));
  end
  for (int k = 0; k < 3; k++) records.delete(first + position);
  expect_diag(1, RC_OK, "DIAG around STATUS");
  res_level_drive = 6'd0;
  wait_idle();
endtask

// ABORT

task automatic test_abort();
  logic [63:0] w;
  logic [63:0] queued_words[$];
  int stops_before[NUM_GROUPS];
  int dispatched;
  $display("abort: running command, killed queue words, held weight, repeated aborts");
  ready_percent = 70;

  // When idle, only its own record
  foreach (stop_pulses[g]) stops_before[g] = stop_pulses[g];
  abort_count = 1;
  expect_completion(OP_ABORT, RC_OK, '0, "ABORT when idle");
  wait_cycles(4);
  foreach (stop_pulses[g]) begin
    if (stop_pulses[g] != stops_before[g] + 1) error($sformatf("group %0d stop pulses", g));
  end

  // During a RUN with three words queued behind it, jobs waiting on a slow link, and collars
  // that take a while to go functional after the stop
  job_min = 3000;
  job_max = 5000;
  ready_random = 90;
  foreach (idle_delay[g]) idle_delay[g] = 900;
  w = run_word(0, 0, 8'h01, 0, 0, 1, 0, 24, 0);
  dispatched = dispatches;
  begin_run(w);
  push(w);
  while (dispatches == dispatched) @(posedge clk);
  wait_cycles(200);
  queued_words = '{diag_word(0), config_word('h024, 99), run_word(1, 2, 0, 0, 0, 1, 0, 0, 0)};
  foreach (queued_words[i]) push(queued_words[i]);
  while (queue_words.size() != 3) @(posedge clk);
  abort_count = 1;
  finish_run("RUN stopped by ABORT");
  if (model.code() != RC_ABORTED) error("model RUN not aborted");
  expect_completion(OP_ABORT, RC_OK, '0, "ABORT after the RUN");
  foreach (queued_words[i]) begin
    expect_completion(queued_words[i][63:60], RC_ABORTED, '0, $sformatf("killed word %0d", i));
  end
  read_expect('h024, 24);
  check_results("after ABORT");
  for (int g = 0; g < NUM_GROUPS; g++) model.held[g] = 0;

  // The next RUN starts at once and keeps the held weight of group 0 in its budget, which the
  // weight alone exceeds
  job_min = 20;
  job_max = 200;
  ready_random = 0;
  run_and_check(run_word(0, 0, 8'hFF, 0, 0, 1, 0, 1, 0), "RUN right after ABORT");
  foreach (idle_delay[g]) idle_delay[g] = 5;

  // A job that waits for a slow link is withdrawn, never sent after the stop
  ready_random = 90;
  job_min = 3000;
  job_max = 5000;
  w = run_word(0, 0, 8'hFF, 0, 0, 1, 0, 0, 0);
  begin_run(w);
  push(w);
  do
    @(negedge clk);
  while (!(ring.dn_valid && ring.dn_kind == DN_JOB && !ring.dn_ready[ring.dn_group]));
  abort_count = 1;
  finish_run("RUN stopped while a job waits for the link");
  expect_completion(OP_ABORT, RC_OK, '0, "ABORT while a job waits");
  ready_random = 0;
  wait_cycles(300);
  for (int g = 0; g < NUM_GROUPS; g++) model.held[g] = 0;

  // Two aborts a few cycles apart
  job_min = 3000;
  job_max = 5000;
  w = run_word(0, 0, 8'hFF, 0, 0, 1, 0, 0, 0);
  dispatched = dispatches;
  begin_run(w);
  push(w);
  while (dispatches == dispatched) @(posedge clk);
  wait_cycles(50);
  abort_count = 2;
  finish_run("RUN stopped by two ABORTs");
  expect_completion(OP_ABORT, RC_OK, '0, "first ABORT");
  expect_completion(OP_ABORT, RC_OK, '0, "second ABORT");
  for (int g = 0; g < NUM_GROUPS; g++) model.held[g] = 0;

  // During DIAG streaming under backpressure
  logs[NUM_GROUPS-1].delete();
  for (int i = 0; i < LOG_DEPTH; i++) begin
    logs[NUM_GROUPS-1].push_back('{collar: 2, entry: random_entry(NUM_GROUPS * CPG - CPG + 2)});
  end
  ready_percent = 10;
  push(diag_word(NUM_GROUPS * CPG - CPG + 2));
  wait_records(2);
  abort_count = 1;
  begin
    logic [63:0] rec;
    int streamed = 0;
    do begin
      next_record(rec);
      if (rec[63:60] == REC_DIAG_ENTRY) streamed++;
    end while (rec[63:60] != REC_COMPLETION && rec != '0);
    if (rec[59:52] != {OP_DIAG, RC_ABORTED} || int'(rec[51:44]) != streamed)
      error($sformatf("DIAG stopped by ABORT: %h after %0d entries", rec, streamed));
  end
  ready_percent = 100;
  expect_completion(OP_ABORT, RC_OK, '0, "ABORT after DIAG");

  // Words pushed after ABORT run normally
  push(config_word('h02C, 1234));
  expect_completion(OP_CONFIG, RC_OK, '0, "CONFIG after ABORT");
  read_expect('h02C, 1234);
  job_min = 20;
  job_max = 200;
  wait_cycles(STOP_BOUND + 100);
  run_and_check(run_word(0, 0, 8'hFF, 0, 0, 1, 0, 0, 0), "RUN after the ABORTs");
endtask

// ABORT around a dispatch

// Push a word into the idle scheduler and return the cycle of its pop
task automatic push_and_pop(logic [63:0] w, output int popped);
  push(w);
  do @(negedge clk); while (!(cmd.cmd_valid && cmd.cmd_ready));
  popped = now;
endtask

// Let the stopped groups settle and forget the weights they held
task automatic settle_after_abort();
  block_from  = 0;
  block_until = 0;
  wait_cycles(200);
  for (int g = 0; g < NUM_GROUPS; g++) model.held[g] = 0;
endtask

task automatic test_abort_dispatch();
  logic [63:0] w;
  int popped;
  int loaded;
  int delay;
  int abort_at;
  int dispatched;
  string what;
  $display("abort_dispatch: ABORT from three cycles before to three after a dispatch");
  ready_percent = 100;
  ready_random = 0;
  port_busy_percent = 0;
  serial = 0;
  check_order = 0;
  job_min = 3000;
  job_max = 5000;
  for (int g = 0; g < NUM_GROUPS; g++) model.held[g] = 0;
  w = run_word(1, 3, '0, 0, 0, 1, 0, 0, 0);

  // Find the cycle of the dispatch, counted from the pop
  begin_run(w);
  push_and_pop(w, popped);
  loaded = -1;
  while (loaded < 0 && now < popped + 200) begin
    @(negedge clk);
    if (ring.dn_valid && ring.dn_kind == DN_JOB) loaded = now - 1;
  end
  if (loaded < 0) begin
    error("abort_dispatch: no job loaded");
    return;
  end
  delay = loaded - popped;
  $display("  job loaded %0d cycles after the pop", delay);
  abort_count = 1;
  finish_run("RUN aborted after its dispatch");
  expect_completion(OP_ABORT, RC_OK, '0, "ABORT after the dispatch");
  settle_after_abort();

  // Take the abort cycle from three before the dispatch to three after it. The link takes the
  // job in the cycle after the load, or holds it at the down port for ten cycles.
  for (int held = 0; held < 2; held++) begin
    for (int offset = -3; offset <= 3; offset++) begin
      what = $sformatf("ABORT %0d cycles from the dispatch, link %s", offset,
                       held ? "not ready" : "ready");
      dispatched = dispatches;
      begin_run(w);
      push_and_pop(w, popped);
      abort_at = popped + delay + offset;
      if (abort_at - 2 <= popped) error($sformatf("%s: pop too close to the abort", what));
      if (held) begin
        block_from  = popped + delay + 1;
        block_until = block_from + 10;
      end
      loaded = -1;
      while (now < abort_at + 3) begin
        @(negedge clk);
        if (now == abort_at - 2) abort_count = 1;
        if (loaded < 0 && ring.dn_valid && ring.dn_kind == DN_JOB) loaded = now - 1;
      end
      finish_run(what);
      expect_completion(OP_ABORT, RC_OK, '0, what);
      if (last_stop_at[0] != abort_at + 1)
        error($sformatf("%s: stop in cycle %0d, abort cycle %0d", what, last_stop_at[0], abort_at));
      if ((offset > 0) != (loaded >= 0) || (loaded >= 0 && loaded != popped + delay))
        error($sformatf("%s: job loaded in cycle %0d, dispatch due in %0d", what, loaded,
                        popped + delay));
      settle_after_abort();
      if (dispatches != dispatched + ((offset > 0 && !held) ? 1 : 0))
        error($sformatf("%s: %0d jobs reached the link", what, dispatches - dispatched));
      check_results(what);
    end
  end

  // A RUN pushed right behind ABORT waits for the quiet groups, and a safety fault inside the
  // quiet interval ends it with no job ever sent
  dispatched = dispatches;
  abort_count = 1;
  expect_completion(OP_ABORT, RC_OK, '0, "ABORT ahead of a waiting RUN");
  begin_run(w);
  push(w);
  wait_cycles(QUIET / 2);
  if (dispatches != dispatched) error("job sent during the quiet interval");
  @(posedge clk);
  fault_abort <= 1'b1;
  @(posedge clk);
  fault_abort <= 1'b0;
  model.abort_run();
  finish_run("RUN stopped by a fault in the quiet interval");
  settle_after_abort();
  if (dispatches != dispatched) error("job sent after a fault in the quiet interval");
  check_results("RUN stopped by a fault in the quiet interval");

  // The next RUN runs every memory
  job_min = 20;
  job_max = 200;
  run_and_check(run_word(0, 0, 8'hFF, 0, 0, 1, 0, 0, 0), "RUN after ABORTs around a dispatch");
endtask

// Words popped, queued and pushed around ABORT and a safety fault. The first word is popped in
// the cycle of the ABORT push or of the fault, the second enters the queue before the abort
// cycle and the third in it.
task automatic test_abort_queue();
  logic [31:0] value;
  logic [31:0] kept;
  bit err;
  $display("abort_queue: words around ABORT and a safety fault");
  ready_percent = 100;
  wait_idle();
  reg_read('h02C, kept, err);
  for (int fault_kind = 0; fault_kind < 2; fault_kind++) begin
    value = 32'(1000 * (fault_kind + 1));
    @(negedge clk);
    for (int i = 0; i < 4; i++) push(config_word('h02C, value + 32'(i)));
    if (fault_kind == 0) abort_count = 1;
    @(posedge clk);
    if (fault_kind == 1) fault_abort <= 1'b1;
    @(negedge clk);
    if (!(cmd.cmd_valid && cmd.cmd_ready)) error("abort_queue: first word not popped at once");
    @(posedge clk);
    fault_abort <= 1'b0;
    expect_completion(OP_CONFIG, RC_ABORTED, '0, "word popped in the push cycle");
    if (fault_kind == 0) expect_completion(OP_ABORT, RC_OK, '0, "ABORT after the popped word");
    expect_completion(OP_CONFIG, RC_ABORTED, '0, "word queued at the abort cycle");
    expect_completion(OP_CONFIG, RC_OK, '0, "word pushed in the abort cycle");
    expect_completion(OP_CONFIG, RC_OK, '0, "word pushed after the abort cycle");
    read_expect('h02C, value + 3);
    wait_idle();
  end
  write_ok('h02C, kept);
endtask

// Microcode copies that a stop drops on the link are sent again, so every job still finds the
// entries as written
task automatic test_ucode_stop();
  $display("ucode_stop: copies dropped by ABORT on the link are sent again");
  ready_percent = 100;
  ready_random = 0;
  job_min = 20;
  job_max = 200;
  ucode_ack_delay = 40;
  wait_idle();
  for (int round = 0; round < 2; round++) begin
    for (int e = 4; e <= 9; e++) begin
      ucode.write(e, element(e == 9, 1 + (e + round) % 4));
      write_ok('h400 + 4 * e, 32'(ucode.entry[e]));
    end
    wait_cycles(10 + 30 * round);
    abort_count = 1;
    expect_completion(OP_ABORT, RC_OK, '0, "ABORT while microcode copies are on the link");
    wait_cycles(100);
    run_and_check(run_word(0, 0, 8'hFF, 3, 4, 1, 0, 0, 0), "user algorithm after the stop");
  end
  ucode_ack_delay = 0;
endtask

// Unreachable groups

task automatic lose_group(int g);
  lose_req[g] = 1;
  @(posedge clk);
endtask

task automatic test_unreachable();
  logic [63:0] w;
  int lost_at;
  int dispatched;
  $display("unreachable: weight held until idle or the bound, memories not tested");
  ready_percent = 100;
  serial = 0;
  check_order = 0;
  for (int g = 0; g < NUM_GROUPS; g++) model.held[g] = 0;

  // Held until the idle line rises
  for (int m = 0; m < NUM_MEMS; m++) model.weight[m] = 3;
  for (int word = 0; word < NUM_MEMS / 8; word++) write_ok('h100 + 4 * word, weight_word(word));
  job_min = 400;
  job_max = 600;
  idle_delay[0] = 300;
  w = run_word(0, 0, 8'hFF, 0, 0, 1, 0, 3 * NUM_GROUPS - 1, 0);
  begin_run(w);
  push(w);
  while (model.busy_mem[0] < 0) @(posedge clk);
  wait_cycles(100);
  lose_group(0);
  finish_run("RUN with a group lost while its weight is held");
  wait_idle();
  broken[0] = 0;
  idle_delay[0] = 5;
  model.held[0] = 0;

  // The group is tried again at the next command
  job_min = 20;
  job_max = 100;
  run_and_check(run_word(0, 0, 8'h01, 0, 0, 1, 0, 0, 0), "RUN of the group that came back");
  if (unreachable_drive[0]) error("group still unreachable after a good RUN");

  // Held for the bound when the idle line never rises
  job_min = 300;
  job_max = 300;
  idle_never[1%NUM_GROUPS] = 1;
  w = run_word(0, 0, 8'hFF, 0, 0, 1, 0, 3, 0);
  begin_run(w);
  push(w);
  while (model.busy_mem[1%NUM_GROUPS] < 0) @(posedge clk);
  wait_cycles(10);
  lost_at = now;
  lose_group(1 % NUM_GROUPS);
  dispatched = dispatches;
  while (dispatches == dispatched) @(posedge clk);
  if (now - lost_at < STOP_BOUND || now - lost_at > STOP_BOUND + 32)
    error($sformatf("held weight released %0d cycles after the stop", now - lost_at));
  finish_run("RUN with a group lost and never idle");
  wait_idle();
  idle_never[1%NUM_GROUPS] = 0;
  broken[1%NUM_GROUPS] = 0;
  model.held[1%NUM_GROUPS] = 0;
  default_weights();
  run_and_check(run_word(0, 0, 8'hFF, 0, 0, 1, 0, 0, 0), "RUN after the lost groups");
  check_results("after unreachable groups");
endtask

// ANALYZE

// Fill the image with random entries, as fuses and earlier commands could leave it
// An entry loaded here stands for slots that RUNs took after every microcode write. The unit
// marks every slot's code stale at a write and clears a mark only when a RUN takes the slot,
// so the unit is reset first when the microcode was written since its last reset.
task automatic random_image();
  wait_idle();
  if (ucode.writes > 0) begin
    $display("  reset before the image is loaded, as the microcode was written");
    reset_dut();
  end
  for (int m = 0; m < NUM_MEMS; m++) begin
    ram[m] = random_entry_image(m);
    img[m] = ram[m];
    code_lost[m] = 0;
    code_stale[m] = '0;
  end
endtask

task automatic test_analyze();
  logic [63:0] w;
  int verdicts;
  $display("analyze: records of every selected memory, analysed flags, RUN updates of the image");
  ready_percent = 60;
  port_busy_percent = 30;
  clear_scripts();

  // Random entries, every group, then one group
  random_image();
  check_command(analyze_word(8'hFF), "ANALYZE of every group");
  random_image();
  check_command(analyze_word(8'(1 << (NUM_GROUPS - 1))), "ANALYZE of the last group");
  check_command(analyze_word(8'h01), "ANALYZE of group 0");

  // RUNs take the kept allocation, merge their results into the image and clear analysed
  job_min = 20;
  job_max = 200;
  for (int k = 0; k < 3; k++) begin
    random_script(40, 10);
    run_and_check(run_word(0, 0, 8'hFF, (k == 1) ? 1 : 0, 0, 0, 9'h1 << k, 0, 300 + k), $sformatf(
                  "RUN %0d into the image", k));
    check_image($sformatf("image after RUN %0d", k));
  end
  check_command(analyze_word(8'hFF), "ANALYZE after the RUNs");
  check_results("after the RUNs");

  // ABORT while records wait for room
  random_image();
  ready_percent = 3;
  push(analyze_word(8'hFF));
  wait_records(3);
  abort_count = 1;
  begin
    logic [63:0] rec;
    verdicts = 0;
    do begin
      next_record(rec);
      if (rec[63:60] == REC_VERDICT) verdicts++;
    end while (rec[63:60] != REC_COMPLETION && rec != '0);
    if (rec[59:52] != {OP_ANALYZE, RC_ABORTED} ||
        int'(rec[51:44]) + int'(rec[43:36]) + int'(rec[35:28]) + int'(rec[27:20]) != verdicts)
      error($sformatf("ANALYZE stopped by ABORT: %h after %0d VERDICT records", rec, verdicts));
  end
  ready_percent = 100;
  expect_completion(OP_ABORT, RC_OK, '0, "ABORT after ANALYZE");
  wait_idle();
  for (int m = 0; m < NUM_MEMS; m++) img[m] = ram[m];
  port_busy_percent = 0;
endtask

// Failing settings

// One memory's failing settings through failing RUNs: the March C and transparent flags, a slot
// per algorithm, start and pause, masks merged within a slot, and the lost flag
task automatic test_settings();
  int m = 1;
  logic [7:0] group = 8'(1 << (m / CPG));
  answer_t failing;
  $display("settings: failing settings kept per setting in two slots, lost flag, re-tests");
  ready_percent = 80;
  job_min = 20;
  job_max = 60;
  clear_scripts();
  quiet_image();
  ram[m].tested = 0;
  ram[m].verdict = VD_CLEAN;
  ram[m].failing = '0;
  img[m] = ram[m];
  failing = make_answer(JR_FAIL, 3, 0, VD_REPAIRABLE);

  // A user algorithm from entries 4 to 6
  for (int e = 4; e <= 6; e++) begin
    ucode.write(e, element(e == 6, 2));
    write_ok('h400 + 4 * e, 32'(ucode.entry[e]));
  end

  // Slot 0 keeps its start and pause through a March C fail, and merges a mask of its own key
  script[m] = '{failing};
  check_command(run_word(1, m, 0, 3, 6, 0, 9'h1, 0, 100), "RUN alg 3 start 6 failing");
  script[m] = '{failing};
  check_command(run_word(1, m, 0, 0, 0, 0, 9'h2, 0, 0), "RUN alg 0 failing");
  check_image("slot 0 after a March C fail");
  script[m] = '{failing};
  check_command(run_word(1, m, 0, 3, 6, 0, 9'h4, 0, 100), "RUN alg 3 start 6 failing again");
  check_image("slot 0 with two masks");

  // Slot 1 keeps its pause through a failing March C with another pause
  script[m] = '{failing};
  check_command(run_word(1, m, 0, 1, 0, 0, 9'h1, 0, 12), "RUN alg 1 pause 12 failing");
  script[m] = '{failing};
  check_command(run_word(1, m, 0, 0, 0, 0, 9'h1, 0, 5), "RUN alg 0 pause 5 failing");
  check_image("slot 1 after a March C fail");

  // A third key is lost, a transparent fail sets its flag, and a passing RUN adds nothing
  script[m] = '{failing};
  check_command(run_word(1, m, 0, 3, 6, 0, 9'h1, 0, 200), "RUN alg 3 start 6 pause 200 failing");
  script[m] = '{failing};
  check_command(run_word(1, m, 0, 2, 0, 1, 0, 0, 0), "RUN alg 2 failing");
  check_command(run_word(1, m, 0, 1, 0, 0, 9'h8, 0, 12), "RUN alg 1 pause 12 passing");
  check_image("settings after a lost key");
  if (!img[m].failing.lost || !img[m].failing.transparent || !img[m].failing.march_c)
    error("settings model: lost, transparent or March C flag not set");

  // ANALYZE shows every algorithm, every background and the lost flag. REPAIR SOFT re-tests
  // the three settings, and the memory is not run because of the lost flag.
  check_command(analyze_word(group), "ANALYZE of the failing settings");
  check_command({OP_REPAIR_SOFT, 60'h0}, "REPAIR SOFT of a memory with a lost setting");

  // Without the lost flag the same re-tests repair it and clear the settings
  make_repairable(m, 4'b1011);
  check_command({OP_REPAIR_SOFT, 60'h0}, "REPAIR SOFT of three settings");
  if (img[m].failing != '0) error("settings model: settings kept after a repair");
  clear_scripts();
  ready_percent = 100;
endtask

// A microcode write after a failing RUN of alg 3

task automatic write_code(int e, logic [17:0] value);
  ucode.write(e, value);
  write_ok('h400 + 4 * e, 32'(value));
endtask

// Memory 15 fails up(w1), up(r1) on a cell of its spare row. The code is then changed to
// up(w0), up(r0), which the spare row passes, so REPAIR SOFT must count the memory as not run
// rather than repaired, and must not re-test the stale slot. A slot of alg 3 taken after the
// write is re-tested as usual.
function automatic int compare_mem_below(int from);
  for (int k = from - 1; k >= 0; k--) if (GEOM[k].compare) return k;
  return -1;
endfunction

task automatic test_ucode_lost();
  int m = 15;
  int march_mem = compare_mem_below(m);
  int both_mem = compare_mem_below(march_mem);
  int fresh_mem = compare_mem_below(both_mem);
  logic [7:0] group = 8'(1 << (m / CPG));
  answer_t failing;
  $display("ucode_lost: a microcode write makes the slots of alg 3 stale");
  $display("  memories %0d, %0d, %0d and %0d", m, march_mem, both_mem, fresh_mem);
  if (!GEOM[m].compare || fresh_mem / CPG != m / CPG) error("ucode_lost: memories of the group");
  ready_percent = 100;
  job_min = 20;
  job_max = 60;
  clear_scripts();
  default_weights();
  quiet_image();
  foreach (ram[k]) begin
    if (k / CPG != m / CPG) continue;
    ram[k] = '0;
    img[k] = '0;
  end

  // Fail the RUN on spare row 0 at line 0x014
  write_code(0, 18'h00003);
  write_code(1, 18'h20001);
  write_code(4, 18'h00003);
  write_code(5, 18'h20001);
  failing = make_answer(JR_FAIL, 1, 0, VD_REPAIRABLE);
  failing.has_repair = 1;
  failing.repair = '0;
  failing.repair.rows[0].used = 1;
  failing.repair.rows[0].row = RADDR_W'('h014);
  script[m] = '{failing};
  check_command(run_word(1, m, 0, 3, 0, 0, 9'h1, 0, 9), "RUN of up(w1), up(r1) that fails");

  // Fail March C and a user algorithm on one memory, and the user algorithm alone on another
  failing.repair.rows[0].row = RADDR_W'('h021);
  script[march_mem] = '{failing, failing};
  check_command(run_word(1, march_mem, 0, 0, 0, 0, 9'h3, 0, 0), "RUN of March C that fails");
  check_command(run_word(1, march_mem, 0, 3, 4, 0, 9'h1, 0, 9), "RUN from entry 4 that fails");
  failing.repair.rows[0].row = RADDR_W'('h032);
  script[both_mem] = '{failing};
  check_command(run_word(1, both_mem, 0, 3, 0, 0, 9'h2, 0, 9), "RUN from entry 0 that fails");
  check_command(analyze_word(group), "ANALYZE of the failing RUNs");
  if (img[m].failing.lost) error("ucode_lost: lost flag set before the microcode write");

  // Change the code, so that the re-test would pass, and leave entry 5 without its last flag
  write_code(0, 18'h00002);
  write_code(1, 18'h20000);
  write_code(5, 18'h00001);
  foreach (img[k]) begin
    if (k != m && k != march_mem && k != both_mem) continue;
    if (!img[k].failing.lost) error($sformatf("ucode_lost: memory %0d not lost by the write", k));
  end

  // Take slot 1 of one memory after the write, which is re-tested while slot 0 is not
  write_code(2, 18'h00003);
  write_code(3, 18'h20001);
  script[both_mem] = '{failing};
  check_command(run_word(1, both_mem, 0, 3, 2, 0, 9'h4, 0, 9), "RUN from entry 2 that fails");
  check_command(analyze_word(group), "ANALYZE after the microcode write");
  if (code_stale[both_mem] != 2'b01) error("ucode_lost: stale slots of the model");

  // REPAIR SOFT re-tests March C and the fresh slot only, and no memory is repaired
  check_command({OP_REPAIR_SOFT, 60'h0}, "REPAIR SOFT after the microcode write");
  foreach (img[k]) begin
    if (k != m && k != march_mem && k != both_mem) continue;
    if (img[k].verdict != VD_REPAIRABLE) error($sformatf("ucode_lost: memory %0d repaired", k));
  end
  check_command(analyze_word(group), "ANALYZE after REPAIR SOFT");

  // Write the first code back and fail the same setting again, which joins the stale slot
  write_code(0, 18'h00003);
  write_code(1, 18'h20001);
  failing.repair.rows[0].row = RADDR_W'('h014);
  script[m] = '{failing};
  check_command(run_word(1, m, 0, 3, 0, 0, 9'h2, 0, 9), "RUN of the same setting that fails");
  check_command(analyze_word(group), "ANALYZE after the same setting failed");
  if (img[m].failing.slots[0].bg_mask != 9'h3 || img[m].failing.slots[1].used)
    error("ucode_lost: mask of the same setting not merged into the stale slot");
  check_command({OP_REPAIR_SOFT, 60'h0}, "REPAIR SOFT of the same setting");

  // A slot taken after the write keeps no lost flag
  failing.repair.rows[0].row = RADDR_W'('h003);
  script[fresh_mem] = '{failing};
  check_command(run_word(1, fresh_mem, 0, 3, 0, 0, 9'h1, 0, 9), "RUN of a memory after the write");
  check_command(analyze_word(group), "ANALYZE of a slot taken after the write");
  if (img[fresh_mem].failing.lost) error("ucode_lost: lost flag of a slot taken after the write");
  check_command({OP_REPAIR_SOFT, 60'h0}, "REPAIR SOFT of a slot taken after the write");
  if (img[fresh_mem].verdict != VD_CLEAN) error("ucode_lost: fresh slot not repaired");
  check_image("image after the microcode writes");
  clear_scripts();
endtask

// REPAIR SOFT

// Make memory m analysed and repairable, failing with the given algorithms. Algorithms 1 and 3
// take a slot each, in either order.
task automatic make_repairable(int m, logic [3:0] algs, bit lost = 0);
  image_t e = random_entry_image(m);
  slot_t slots[$];
  if (ucode.writes > 0) begin
    $display("  reset before memory %0d is loaded, as the microcode was written", m);
    reset_dut();
  end
  e.tested = 1;
  e.analysed = 1;
  e.verdict = VD_REPAIRABLE;
  e.failing = '0;
  e.failing.march_c = algs[0];
  if (algs[0]) e.failing.march_c_bg = NUM_BG'($urandom_range((1 << NUM_BG) - 1, 1));
  e.failing.transparent = algs[2];
  for (int a = 1; a <= 3; a += 2) begin
    slot_t slot = random_slot();
    if (!algs[a]) continue;
    slot.key.user = (a == 3);
    slot.key.start = (a == 3) ? UCODE_AW'(4) : '0;
    if ($urandom_range(1)) slots.push_back(slot);
    else slots.push_front(slot);
  end
  foreach (slots[s]) e.failing.slots[s] = slots[s];
  e.failing.lost = lost;
  ram[m] = e;
  img[m] = e;
  code_lost[m] = 0;
  code_stale[m] = '0;
endtask

// Random image with no memory waiting for REPAIR SOFT
task automatic quiet_image();
  random_image();
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (ram[m].verdict == VD_REPAIRABLE) begin
      ram[m].analysed = 0;
      img[m].analysed = 0;
    end
  end
endtask

task automatic test_repair();
  answer_t failing;
  answer_t pass;
  int m0 = 1;
  int m1 = CPG + 2;
  int m2 = 3;
  int m3 = NUM_MEMS - 1;
  $display("repair: shift, re-tests per algorithm, rounds, records and payload");
  ready_percent = 70;
  port_busy_percent = 20;
  job_min = 20;
  job_max = 200;
  clear_scripts();
  default_weights();
  quiet_image();
  pass = make_answer(JR_PASS);
  failing = make_answer(JR_FAIL, 4, 0, VD_REPAIRABLE);

  // Nothing to repair
  check_command({OP_REPAIR_SOFT, 60'h0}, "REPAIR SOFT with nothing analysed");

  // One memory passes both re-tests, one fails once then passes, one turns unrepairable,
  // one fails in every round
  make_repairable(m0, 4'b0011);
  make_repairable(m1, 4'b0001);
  make_repairable(m2, 4'b1001);
  make_repairable(m3, 4'b0010);
  make_repairable(m3 - 1, 4'b0100);
  failing.has_repair = 1;
  failing.repair = random_repair(m1, allocation(img[m1]));
  script[m1] = '{failing, pass};
  script[m2] = '{make_answer(JR_FAIL, 9, 1, VD_UNREPAIRABLE)};
  script[m3] = '{failing, failing, failing};
  check_command({OP_REPAIR_SOFT, 60'h0}, "REPAIR SOFT over three rounds");
  check_command(analyze_word(8'hFF), "ANALYZE after REPAIR SOFT");

  // One pass per slot: slot 0 runs alg 3 on one memory and alg 1 on another. A memory with the
  // lost flag is not run when its re-tests pass, and not repaired when one fails.
  quiet_image();
  make_repairable(m0, 4'b1011);
  make_repairable(m1, 4'b1000);
  make_repairable(m2, 4'b0010);
  make_repairable(m3, 4'b1010, 1);
  make_repairable(m3 - 1, 4'b1011, 1);
  script[m3-1] = '{pass, make_answer(JR_FAIL, 2, 0, VD_UNREPAIRABLE)};
  check_command({OP_REPAIR_SOFT, 60'h0}, "REPAIR SOFT with a pass per slot and lost settings");

  // A round whose only memory has no setting to re-test still shifts
  quiet_image();
  make_repairable(m1, 4'b0100);
  check_command({OP_REPAIR_SOFT, 60'h0}, "REPAIR SOFT of a memory with a transparent setting only");
  quiet_image();
  make_repairable(m2, 4'b0000);
  check_command({OP_REPAIR_SOFT, 60'h0}, "REPAIR SOFT of a memory with no failing setting");

  // Random participants and answers
  for (int k = 0; k < 2; k++) begin
    random_image();
    for (int m = 0; m < NUM_MEMS; m++) begin
      logic [3:0] algs = 4'($urandom_range(15));
      if ($urandom_range(3) == 0) make_repairable(m, algs, algs[1] && algs[3] && $urandom_range(1));
    end
    random_script(30, 15);
    check_command({OP_REPAIR_SOFT, 60'h0}, $sformatf("random REPAIR SOFT %0d", k));
  end

  // A participant whose weight exceeds the budget is not re-tested
  random_image();
  make_repairable(m0, 4'b0001);
  make_repairable(m1, 4'b0001);
  model.weight[m0] = 15;
  write_ok('h100 + 4 * (m0 / 8), weight_word(m0 / 8));
  write_ok('h024, 10);
  budget_reg = 10;
  check_command({OP_REPAIR_SOFT, 60'h0}, "REPAIR SOFT with a memory over budget");
  write_ok('h024, 24);
  budget_reg = 24;
  default_weights();

  // A chain that reads back wrong ends the command before any re-test
  random_image();
  make_repairable(m0, 4'b0001);
  op_code_next = RC_CHAIN_ERROR;
  check_command({OP_REPAIR_SOFT, 60'h0}, "REPAIR SOFT with a chain error");
  op_code_next = RC_OK;

  // ABORT in a re-test pass, and in the shift
  quiet_image();
  make_repairable(m0, 4'b0011);
  make_repairable(m1, 4'b0011);
  job_min   = 2000;
  job_max   = 3000;
  in_repair = 1;
  for (int m = 0; m < NUM_MEMS; m++) retests[m].delete();
  begin
    int dispatched = dispatches;
    retest_t t;
    foreach (retests[m]) begin
      t.fields = retest_job(img[m], 0);
      t.alg = t.fields.alg;
      if (m == m0 || m == m1) retests[m].push_back(t);
    end
    push({OP_REPAIR_SOFT, 60'h0});
    while (dispatches == dispatched) @(posedge clk);
    wait_cycles(100);
    abort_count = 1;
    expect_completion(OP_REPAIR_SOFT, RC_ABORTED, '0, "REPAIR SOFT stopped in a re-test");
    expect_completion(OP_ABORT, RC_OK, '0, "ABORT in a re-test");
  end
  wait_idle();
  in_repair = 0;
  foreach (retests[m]) retests[m].delete();
  model.set_outcome(m0, MO_ABORTED);
  model.set_outcome(m1, MO_ABORTED);
  for (int m = 0; m < NUM_MEMS; m++) begin
    img[m] = shifted(img[m], model.sig_fail[m]);
    model.held[m/CPG] = 0;
  end
  check_image("after ABORT in a re-test");
  wait_cycles(STOP_BOUND + 100);
  op_min = 400;
  op_max = 400;
  push({OP_REPAIR_SOFT, 60'h0});
  while (!op_busy) @(posedge clk);
  wait_cycles(50);
  abort_count = 1;
  expect_completion(OP_REPAIR_SOFT, RC_ABORTED, '0, "REPAIR SOFT stopped in the shift");
  expect_completion(OP_ABORT, RC_OK, '0, "ABORT in the shift");
  if (aborts_seen != 0) error("ABORT passed to a shift");
  wait_idle();
  op_min = 5;
  op_max = 40;
  for (int m = 0; m < NUM_MEMS; m++) img[m] = shifted(img[m], model.sig_fail[m]);
  check_image("after ABORT in the shift");

  // ABORT while the VERDICT records wait for room: only the memory whose record was written
  // takes its final state
  quiet_image();
  make_repairable(m0, 4'b0001);
  make_repairable(m1, 4'b0001);
  make_repairable(m2, 4'b0001);
  begin
    image_t image_before[NUM_MEMS];
    rcode_e code;
    logic [51:0] payload;
    logic [63:0] recs[$];
    logic [63:0] rec;
    int first;
    image_before = img;
    plan_repair(0, code, payload, recs);
    first = int'(recs[0][59:53]);
    in_repair = 1;
    ready_percent = 0;
    push({OP_REPAIR_SOFT, 60'h0});
    while (!cmd.res_valid) @(posedge clk);
    wait_cycles(20);
    abort_count = 1;
    wait_cycles(20);
    ready_percent = 100;
    next_record(rec);
    if (rec != recs[0]) error($sformatf("first VERDICT record %h, expected %h", rec, recs[0]));
    expect_completion(OP_REPAIR_SOFT, RC_ABORTED, '0, "REPAIR SOFT stopped in its records");
    expect_completion(OP_ABORT, RC_OK, '0, "ABORT in the records");
    wait_idle();
    in_repair = 0;
    for (int m = 0; m < NUM_MEMS; m++)
      if (m != first) img[m] = shifted(image_before[m], model.sig_fail[m]);
    check_image("after ABORT in the records");
    check_results("after ABORT in the records");
  end
  job_min = 20;
  job_max = 200;
  port_busy_percent = 0;
  clear_scripts();
endtask

// FUSE PROGRAM and FUSE LOAD

task automatic test_fuse();
  $display(
      "fuse: operations, codes and payloads, ABORT, commands held while the unit is not ready");
  ready_percent = 100;

  // Codes and payloads as the repair unit gives them
  op_info_next  = 32'hA5C3_0F01;
  check_command({OP_FUSE_PROGRAM, 60'h0}, "FUSE PROGRAM");
  op_code_next = RC_FUSE_ERROR;
  op_info_next = 32'h0000_8000;
  check_command({OP_FUSE_PROGRAM, 60'h0}, "FUSE PROGRAM that fails");
  op_code_next = RC_OK;
  op_info_next = 32'h0302_C1E0;
  for (int m = 0; m < NUM_MEMS; m++) ram[m] = random_entry_image(m);
  check_command({OP_FUSE_LOAD, 60'h0}, "FUSE LOAD");
  check_image("after FUSE LOAD");
  op_code_next = RC_FUSE_ERROR;
  check_command({OP_FUSE_LOAD, 60'h0}, "FUSE LOAD that fails");
  op_code_next = RC_OK;

  // ABORT reaches a fuse program, and a load runs to its end
  op_min = 300;
  op_max = 300;
  aborts_seen = 0;
  push({OP_FUSE_PROGRAM, 60'h0});
  while (!op_busy) @(posedge clk);
  wait_cycles(20);
  abort_count = 1;
  expect_completion(OP_FUSE_PROGRAM, RC_ABORTED, {op_info_next, 20'h0}, "FUSE PROGRAM stopped");
  expect_completion(OP_ABORT, RC_OK, '0, "ABORT in FUSE PROGRAM");
  if (aborts_seen != 1) error($sformatf("%0d aborts passed to the fuse program", aborts_seen));
  push({OP_FUSE_LOAD, 60'h0});
  while (!op_busy) @(posedge clk);
  wait_cycles(20);
  abort_count = 1;
  expect_completion(OP_FUSE_LOAD, RC_ABORTED, {op_info_next, 20'h0}, "FUSE LOAD under ABORT");
  expect_completion(OP_ABORT, RC_OK, '0, "ABORT in FUSE LOAD");
  if (aborts_seen != 1) error("ABORT passed to a fuse load");
  op_min = 5;
  op_max = 40;
  wait_idle();

  // No command leaves the queue while the repair unit is not ready, STATUS and ABORT still work.
  // The watchdog limit is set here, as an earlier test may have reset the unit.
  write_ok('h02C, 1234);
  image_ready = 0;
  push(run_word(0, 0, 8'hFF, 0, 0, 1, 0, 0, 0));
  push(config_word('h02C, 4321));
  wait_cycles(300);
  if (queue_words.size() != 2 || cmd.status.busy)
    error("command taken while the unit is not ready");
  status_count = 1;
  expect_completion(OP_STATUS, RC_OK, status_payload(2, 0, 0), "STATUS while not ready");
  abort_count = 1;
  expect_completion(OP_ABORT, RC_OK, '0, "ABORT while not ready");
  wait_cycles(100);
  if (records.size() != 0) error("record of a queued word while the unit is not ready");
  image_ready = 1;
  expect_completion(OP_RUN, RC_ABORTED, '0, "RUN killed while not ready");
  expect_completion(OP_CONFIG, RC_ABORTED, '0, "CONFIG killed while not ready");
  read_expect('h02C, 1234);
  wait_idle();
endtask

// Unreachable groups are tried again at ANALYZE and REPAIR SOFT

task automatic test_retry();
  logic [63:0] words[2];
  $display("retry: ANALYZE and REPAIR SOFT stop a group left unreachable");
  ready_percent = 100;
  words[0] = analyze_word(8'(1 << (NUM_GROUPS - 1)));
  words[1] = {OP_REPAIR_SOFT, 60'h0};
  foreach (words[i]) begin
    int stops_seen = stop_pulses[0];
    lose_group(0);
    wait_cycles(50);
    if (!unreachable_drive[0]) error("link stand-in did not mark the group");
    check_command(words[i], "command after a group was lost");
    if (stop_pulses[0] != stops_seen + 1 || unreachable_drive[0])
      error($sformatf("%s did not stop the unreachable group", (i == 0) ? "ANALYZE" : "REPAIR SOFT"
            ));
    broken[0] = 0;
  end
endtask

// In-field mode

function automatic logic [63:0] infield_word(int alg, int start, int window, logic [7:0] groups,
                                             int period);
  logic [63:0] w = '0;
  w[63:60] = OP_INFIELD;
  w[58:57] = 2'(alg);
  w[56:52] = 5'(start);
  w[51:42] = 10'(window);
  w[41:34] = groups;
  w[25:2]  = 24'(period);
  return w;
endfunction

// Smallest period whose slice holds the window bound
function automatic int least_period(int window);
  return window_bound(window) << $clog2(NUM_GROUPS);
endfunction

function automatic logic [17:0] march_element(bit last, bit pause, int count, logic [7:0] ops);
  logic [17:0] e = '0;
  e[17] = last;
  e[16] = pause;
  e[9:8] = 2'(count - 1);
  e[7:0] = ops;
  return e;
endfunction

// Start INFIELD, check its completion, its frames and the first window time of every group
task automatic start_infield(logic [63:0] w, rcode_e code, string what);
  logic [63:0] rec;
  logic [NUM_GROUPS-1:0] selected;
  logic [NUM_GROUPS-1:0] framed = '0;
  logic [TIME_W-1:0] decoded;
  int slice;
  int done_at;
  int waited = 0;
  int word_ops;
  selected = (w[41:34] == 8'hFF) ? '1 : w[34+:NUM_GROUPS];
  slice = int'(w[25:2]) >> $clog2(NUM_GROUPS);
  word_ops = (w[58:57] == 2) ? 9 : ucode.word_ops(int'(w[56:52]));
  infield_frames.delete();
  push(w);
  while (records.size() == 0 && waited++ < TIMEOUT) @(posedge clk);
  done_at = now;
  next_record(rec);
  if (rec != {REC_COMPLETION, OP_INFIELD, code, 52'h0})
    error($sformatf("%s: record %h, expected code %s", what, rec, code.name()));
  decoded = pop_time + TIME_W'(2);
  foreach (infield_frames[i]) begin
    automatic int g = infield_frames[i].group;
    automatic infield_t f = infield_frames[i].frame;
    automatic logic [TIME_W-1:0] first = decoded + TIME_W'(INFIELD_START_DELAY) +
        TIME_W'(g * slice);
    if (!selected[g] || framed[g]) error($sformatf("%s: frame to group %0d", what, g));
    framed[g] = 1'b1;
    if (f.first != first || f.alg != alg_e'(w[58:57]) || f.start != w[56:52] ||
        f.window != w[51:42] || f.period != w[25:2] || int'(f.word_ops) != word_ops)
      error($sformatf("%s: frame to group %0d %p, expected first %0d word_ops %0d", what, g, f,
                      first, word_ops));
    if (code == RC_OK && done_at <= ack_at[g])
      error($sformatf("%s: completion at %0d before the acknowledgement of group %0d at %0d",
                      what, done_at, g, ack_at[g]));
  end
  if (code == RC_OK && framed != selected)
    error($sformatf("%s: frames to groups %b, expected %b", what, framed, selected));
  if (!cmd.status.infield) error($sformatf("%s: infield bit low", what));
endtask

// End the mode with ABORT
task automatic end_infield(string what);
  abort_count = 1;
  expect_completion(OP_ABORT, RC_OK, '0, {what, ", ABORT"});
  wait_cycles(2);
  if (cmd.status.infield) error($sformatf("%s: infield bit high after ABORT", what));
  wait_idle();
endtask

task automatic expect_refused(logic [63:0] w, rcode_e code, string what);
  push(w);
  expect_completion(w[63:60], code, '0, what);
endtask

task automatic test_infield();
  logic [63:0] accepted[$];
  logic [63:0] refused[$];
  logic [63:0] w;
  bit err;
  int period;
  $display("infield: checks, frames and first window times, BUSY while running, ABORT");
  ready_percent = 100;
  ready_random = 0;
  ack_min = 5;
  ack_max = 300;

  // User algorithms: transparent from 0 (4 operations) and from 9 (reads only, 3 operations),
  // a write first from 2, a pause from 4, a last write of polarity 1 from 7, none from 31
  ucode.write(0, march_element(0, 0, 2, 8'b0000_1100));
  ucode.write(1, march_element(1, 0, 2, 8'b0000_1001));
  ucode.write(2, march_element(0, 0, 1, 8'b0000_0010));
  ucode.write(3, march_element(1, 0, 1, 8'b0000_0000));
  ucode.write(4, march_element(0, 0, 2, 8'b0000_1100));
  ucode.write(5, march_element(0, 1, 1, 8'b0000_0000));
  ucode.write(6, march_element(1, 0, 2, 8'b0000_1001));
  ucode.write(7, march_element(0, 0, 2, 8'b0000_1000));
  ucode.write(8, march_element(1, 0, 2, 8'b0000_1100));
  ucode.write(9, march_element(1, 0, 3, 8'b0001_0100));
  ucode.write(31, march_element(0, 0, 1, 8'b0000_0000));
  for (int e = 0; e < 10; e++) write_ok('h400 + 4 * e, 32'(ucode.entry[e]));
  write_ok('h400 + 4 * 31, 32'(ucode.entry[31]));

  // Accepted: the bound met exactly, a slice with a remainder, one word, user algorithms
  accepted.push_back(infield_word(2, 0, 64, 8'hFF, least_period(64)));
  accepted.push_back(infield_word(2, 0, 64, 8'h01, least_period(64) + NUM_GROUPS - 1));
  accepted.push_back(infield_word(2, 0, 9, 8'hFF, 50000));
  accepted.push_back(infield_word(2, 0, 1023, 8'(1 << (NUM_GROUPS - 1)), 24'hFFFFFF));
  accepted.push_back(infield_word(3, 0, 4, 8'hFF, least_period(4)));
  accepted.push_back(infield_word(3, 9, 3, 8'hFF, least_period(3)));
  accepted.push_back(infield_word(3, 0, 100, 8'(1 << NUM_GROUPS) - 8'd1, 50000));
  foreach (accepted[i]) begin
    if (!infield_valid(accepted[i], ucode)) error($sformatf("model refuses case %0d", i));
    start_infield(accepted[i], RC_OK, $sformatf("accepted INFIELD %0d", i));
    end_infield($sformatf("accepted INFIELD %0d", i));
  end
  $display("  %0d accepted INFIELD words, frames and first window times checked", accepted.size());

  // Refused: one below the bound, a window under one word, other algorithms, bad groups,
  // algorithms that cannot run transparently, stray bits
  refused.push_back(infield_word(2, 0, 64, 8'hFF, least_period(64) - 1));
  refused.push_back(infield_word(2, 0, 8, 8'hFF, 50000));
  refused.push_back(infield_word(3, 0, 3, 8'hFF, 50000));
  refused.push_back(infield_word(3, 9, 2, 8'hFF, 50000));
  refused.push_back(infield_word(0, 0, 64, 8'hFF, 50000));
  refused.push_back(infield_word(1, 0, 64, 8'hFF, 50000));
  refused.push_back(infield_word(2, 1, 64, 8'hFF, 50000));
  refused.push_back(infield_word(2, 0, 64, 8'h00, 50000));
  if (NUM_GROUPS < 8) refused.push_back(infield_word(2, 0, 64, 8'(1 << NUM_GROUPS), 50000));
  refused.push_back(infield_word(3, 2, 64, 8'hFF, 50000));
  refused.push_back(infield_word(3, 4, 64, 8'hFF, 50000));
  refused.push_back(infield_word(3, 7, 64, 8'hFF, 50000));
  refused.push_back(infield_word(3, 31, 64, 8'hFF, 50000));
  refused.push_back(infield_word(2, 0, 64, 8'hFF, 50000) | (64'h1 << 59));
  refused.push_back(infield_word(2, 0, 64, 8'hFF, 50000) | (64'h1 << 26));
  refused.push_back(infield_word(2, 0, 64, 8'hFF, 50000) | 64'h1);
  foreach (refused[i]) begin
    if (infield_valid(refused[i], ucode)) error($sformatf("model accepts refused case %0d", i));
    expect_refused(refused[i], RC_INVALID, $sformatf("refused INFIELD %0d", i));
  end
  $display("  %0d refused INFIELD words", refused.size());

  // While the mode runs: the refused commands complete with BUSY, an invalid word with
  // INVALID, STATUS, DIAG and other CONFIG writes work, APB microcode writes are refused
  period = least_period(200);
  start_infield(infield_word(2, 0, 200, 8'hFF, period), RC_OK, "INFIELD before BUSY");
  expect_refused(run_word(0, 0, 8'hFF, 0, 0, 1, 0, 0, 0), RC_BUSY, "RUN during INFIELD");
  expect_refused(run_word(1, 1, 0, 2, 0, 1, 0, 0, 0), RC_BUSY, "RUN alg 2 during INFIELD");
  expect_refused(analyze_word(8'hFF), RC_BUSY, "ANALYZE during INFIELD");
  expect_refused({OP_REPAIR_SOFT, 60'h0}, RC_BUSY, "REPAIR SOFT during INFIELD");
  expect_refused({OP_FUSE_PROGRAM, 60'h0}, RC_BUSY, "FUSE PROGRAM during INFIELD");
  expect_refused({OP_FUSE_LOAD, 60'h0}, RC_BUSY, "FUSE LOAD during INFIELD");
  expect_refused(infield_word(2, 0, 64, 8'hFF, 50000), RC_BUSY, "INFIELD during INFIELD");
  expect_refused(config_word('h400 + 4 * 20, 32'(march_element(1, 0, 1, 8'h0))), RC_BUSY,
                 "microcode CONFIG during INFIELD");
  expect_refused(run_word(0, 0, 8'h00, 0, 0, 1, 0, 0, 0), RC_INVALID,
                 "invalid RUN during INFIELD");
  expect_refused(infield_word(2, 0, 8, 8'hFF, 50000), RC_INVALID,
                 "invalid INFIELD during INFIELD");
  status_count = 1;
  expect_completion(OP_STATUS, RC_OK, status_payload(0, 0, 0, 1), "STATUS during INFIELD");
  push(diag_word(1));
  expect_diag(1, RC_OK, "DIAG during INFIELD");
  push(config_word('h024, 20));
  expect_completion(OP_CONFIG, RC_OK, '0, "CONFIG of BUDGET during INFIELD");
  budget_reg = 20;
  reg_write('h400 + 4 * 20, 32'h1_0000, err);
  if (!err) error("microcode write by APB accepted during INFIELD");
  read_expect('h400 + 4 * 20, ucode.written[20] ? {1'b1, 13'd0, ucode.entry[20]} : 0);
  write_ok('h024, 24);
  budget_reg = 24;
  if (infield_frames.size() != NUM_GROUPS) error("frames sent by refused commands");
  end_infield("INFIELD before BUSY");
  run_and_check(run_word(0, 0, 8'hFF, 0, 0, 1, 0, 0, 0), "RUN after INFIELD");

  // ABORT while frames wait for their acknowledgements
  ack_min = 2000;
  ack_max = 2000;
  push(infield_word(2, 0, 64, 8'hFF, 50000));
  while (infield_frames.size() == 0) @(posedge clk);
  wait_cycles(20);
  abort_count = 1;
  expect_completion(OP_INFIELD, RC_ABORTED, '0, "INFIELD stopped while sending");
  expect_completion(OP_ABORT, RC_OK, '0, "ABORT while sending");
  wait_cycles(2);
  if (cmd.status.infield) error("infield bit high after ABORT while sending");
  wait_idle();
  ack_min = 5;
  ack_max = 300;

  // A safety fault ends the mode without a record of its own
  start_infield(infield_word(2, 0, 64, 8'hFF, 50000), RC_OK, "INFIELD before a fault");
  @(posedge clk);
  fault_abort <= 1'b1;
  @(posedge clk);
  fault_abort <= 1'b0;
  wait_cycles(4);
  if (cmd.status.infield) error("infield bit high after a safety fault");
  run_and_check(run_word(0, 0, 8'hFF, 0, 0, 1, 0, 0, 0), "RUN after a safety fault");

  // A group lost before its acknowledgement gives NOT_TESTED, and the mode runs on until ABORT
  broken[NUM_GROUPS-1] = 1;
  start_infield(infield_word(2, 0, 64, 8'hFF, 50000), RC_NOT_TESTED, "INFIELD with a lost group");
  end_infield("INFIELD with a lost group");
  broken[NUM_GROUPS-1] = 0;
  start_infield(infield_word(2, 0, 64, 8'hFF, 50000), RC_OK, "INFIELD after the group came back");
  end_infield("INFIELD after the group came back");
  for (int g = 0; g < NUM_GROUPS; g++) model.held[g] = 0;
endtask

// In-field events

typedef struct {
  bit held;
  event_t first;
  int count;
} pending_event_t;

pending_event_t pending_events[NUM_MEMS];
int pending_order[$];
event_t frames_of[NUM_MEMS][$];
int frame_counts_of[NUM_MEMS][$];

function automatic void event_taken(int g, event_t e);
  int m = g * CPG + int'(e.collar);
  events_taken++;
  frames_of[m].push_back(e);
  frame_counts_of[m].push_back(int'(e.count));
  if (pending_events[m].held) begin
    pending_events[m].count = pending_events[m].count + int'(e.count);
    if (pending_events[m].count > 255) pending_events[m].count = 255;
  end else begin
    pending_events[m].held = 1;
    pending_events[m].first = e;
    pending_events[m].count = int'(e.count);
    pending_order.push_back(m);
  end
endfunction

function automatic logic [63:0] event_record(int m, event_t e, int count);
  logic [63:0] r = '0;
  r[63:60] = REC_EVENT;
  r[59:53] = 7'(m);
  r[52:51] = 2'(e.addr.bank);
  r[50:39] = 12'(e.addr.row);
  r[38:35] = 4'(e.addr.col);
  r[34:30] = e.element;
  r[29:26] = e.bg;
  r[25:18] = 8'(count);
  return r;
endfunction

function automatic void send_event(int m, int count);
  up_msg_t msg;
  event_t e = '0;
  e.collar = COLLAR_W'(m % CPG);
  e.addr = maddr_t'($urandom);
  e.element = ELEM_W'($urandom_range(8));
  e.bg = BG_W'($urandom_range(NUM_BG - 1));
  e.count = LOG_COUNT_W'(count);
  msg.group = m / CPG;
  msg.kind = UP_EVENT;
  msg.payload = UP_W'(e);
  msg.ready_at = now;
  msg.is_result = 0;
  up_queue.push_back(msg);
endfunction

task automatic wait_events_taken();
  int waited = 0;
  while (up_queue.size() > 0 && waited++ < TIMEOUT) @(posedge clk);
  if (up_queue.size() > 0) error("event frames not taken");
endtask

// Every pending event in order, each merged as the model merged it
task automatic expect_pending_events(string what);
  int waited = 0;
  int checked = 0;
  while (pending_order.size() > 0) begin
    logic [63:0] rec;
    int m;
    while (event_records.size() == 0 && waited++ < TIMEOUT) @(posedge clk);
    if (event_records.size() == 0) begin
      error($sformatf("%s: no EVENT record, %0d pending", what, pending_order.size()));
      return;
    end
    rec = event_records.pop_front();
    m = pending_order.pop_front();
    if (rec != event_record(m, pending_events[m].first, pending_events[m].count))
      error($sformatf("%s: record %h, expected memory %0d count %0d", what, rec, m,
                      pending_events[m].count));
    pending_events[m].held = 0;
    frames_of[m].delete();
    frame_counts_of[m].delete();
    checked++;
  end
  $display("  %s: %0d EVENT records as the model merged them", what, checked);
endtask

// Under traffic, each record covers the next frames of its memory exactly
task automatic check_event_traffic(string what);
  int checked = 0;
  while (event_records.size() > 0) begin
    logic [63:0] rec = event_records.pop_front();
    int m = int'(rec[59:53]);
    int count = int'(rec[25:18]);
    int covered = 0;
    if (frames_of[m].size() == 0) begin
      error($sformatf("%s: record %h for memory %0d with no frame", what, rec, m));
      continue;
    end
    if (rec != event_record(m, frames_of[m][0], count))
      error($sformatf("%s: record %h, first frame of memory %0d %p", what, rec, m,
                      frames_of[m][0]));
    while (covered < count && frame_counts_of[m].size() > 0) begin
      covered += frame_counts_of[m].pop_front();
      void'(frames_of[m].pop_front());
    end
    if (covered != count)
      error($sformatf("%s: record of memory %0d counts %0d, frames %0d", what, m, count, covered));
    checked++;
  end
  $display("  %s: %0d EVENT records, each covering its next frames", what, checked);
endtask

task automatic test_events();
  int mems[$];
  $display("events: merged per memory, kept while the FIFO is full, written in order");
  ready_percent = 100;
  ack_min = 5;
  ack_max = 40;
  for (int m = 0; m < NUM_MEMS; m++) pending_events[m].held = 0;
  pending_order.delete();
  start_infield(infield_word(2, 0, 64, 8'hFF, 50000), RC_OK, "INFIELD for events");

  // The FIFO full for a long time: frames keep being taken and merged, counts saturate
  ready_percent = 0;
  for (int i = 0; i < 12; i++) mems.push_back($urandom_range(NUM_MEMS - 1));
  for (int i = 0; i < 120; i++) begin
    send_event(mems[$urandom_range(mems.size() - 1)], $urandom_range(i % 3 == 0 ? 255 : 3, 1));
    wait_cycles($urandom_range(40));
  end
  wait_events_taken();
  wait_cycles(3000);
  if (event_records.size() != 0) error("EVENT record written while the FIFO was full");
  ready_percent = 100;
  expect_pending_events("FIFO full for a long time");

  // Every memory pending at once, the order of the first frames kept
  ready_percent = 0;
  mems.delete();
  for (int m = 0; m < NUM_MEMS; m++) mems.push_back(m);
  mems.shuffle();
  foreach (mems[i]) send_event(mems[i], 1);
  foreach (mems[i]) send_event(mems[i], 2);
  wait_events_taken();
  wait_cycles(50);
  ready_percent = 100;
  expect_pending_events("every memory pending");

  // Pending events survive the end of the mode, and wait behind the ABORT record
  ready_percent = 0;
  for (int i = 0; i < 20; i++) send_event($urandom_range(NUM_MEMS - 1), $urandom_range(9, 1));
  wait_events_taken();
  abort_count = 1;
  wait_cycles(200);
  ready_percent = 100;
  expect_completion(OP_ABORT, RC_OK, '0, "ABORT with events pending");
  expect_pending_events("after the end of the mode");
  if (cmd.status.infield) error("infield bit high after ABORT");

  // Frames under traffic: a slow FIFO, STATUS and DIAG records between them
  ready_percent = 30;
  for (int i = 0; i < 150; i++) begin
    send_event($urandom_range(NUM_MEMS - 1), $urandom_range(3, 1));
    if (i % 25 == 0) status_count = 1;
    if (i % 50 == 10) push(diag_word($urandom_range(NUM_MEMS - 1)));
    wait_cycles($urandom_range(12));
  end
  wait_events_taken();
  ready_percent = 100;
  wait_idle();
  wait_cycles(400);
  while (records.size() > 0) begin
    logic [63:0] rec;
    next_record(rec);
    if (rec[63:60] != REC_COMPLETION && rec[63:60] != REC_DIAG_ENTRY &&
        rec[63:60] != REC_DIAG_MAP && rec[63:60] != REC_SIGNATURE)
      error($sformatf("unexpected record %h", rec));
  end
  check_event_traffic("under traffic");
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (frames_of[m].size() != 0) error($sformatf("frames of memory %0d never reported", m));
    pending_events[m].held = 0;
  end
  pending_order.delete();
  $display("  %0d event frames taken in all", events_taken);
  wait_idle();
endtask

// DIAG of a group lost before its next request

task automatic next_record_by(int deadline, output logic [63:0] rec, output bit got);
  while (records.size() == 0 && now < deadline) @(posedge clk);
  got = records.size() > 0;
  rec = got ? records.pop_front() : '0;
endtask

// Take the records of a DIAG that the loss of its group cut short: whole entries of the memory
// in index order, then NOT_TESTED with the entries streamed and the log's last answer
task automatic expect_diag_cut(int m, int bound, string what);
  int g = m / CPG;
  int deadline = now + bound;
  int index[$];
  int streamed = 0;
  bit got;
  logic [63:0] rec;
  logic [51:0] payload;
  for (int i = 0; i < logs[g].size(); i++) if (logs[g][i].collar == m % CPG) index.push_back(i);
  forever begin
    next_record_by(deadline, rec, got);
    if (!got) begin
      error($sformatf("%s: no completion within %0d cycles", what, bound));
      return;
    end
    if (rec[63:60] == REC_COMPLETION) break;
    if (streamed >= index.size()) begin
      error($sformatf("%s: record %h after the last entry", what, rec));
      return;
    end
    begin
      int i = index[streamed];
      log_entry_t e = logs[g][i].entry;
      logic [MAP_CHUNKS*48-1:0] map = (MAP_CHUNKS * 48)'(e.map);
      if (rec != {REC_DIAG_ENTRY, 7'(m), 2'(e.addr.bank), 12'(e.addr.row), 4'(e.addr.col),
                  5'(e.element), 4'(e.bg), 8'(e.count), 6'(i), 12'd0})
        error($sformatf("%s: entry record %h for log index %0d", what, rec, i));
      for (int c = 0; c < MAP_CHUNKS; c++) begin
        next_record_by(deadline, rec, got);
        if (!got || rec != {REC_DIAG_MAP, 7'(m), 2'(c), 3'd0, map[48*c+:48]})
          error($sformatf("%s: map record %h, chunk %0d of index %0d", what, rec, c, i));
      end
      streamed++;
    end
  end
  if (streamed == index.size())
    error($sformatf("%s: all %0d entries streamed from a lost group", what, streamed));
  payload = diag_payload(m, streamed > 0);
  payload[51:44] = 8'(streamed);
  if (rec != {REC_COMPLETION, OP_DIAG, RC_NOT_TESTED, payload})
    error($sformatf("%s: completion %h after %0d entries, expected payload %h", what, rec,
                    streamed, payload));
  $display("  %s: NOT_TESTED after %0d of %0d entries", what, streamed, index.size());
endtask

// Bring the lost group back with the next DIAG, which must stream every entry
task automatic diag_after_loss(int m, string what);
  broken[m/CPG] = 0;
  ready_every = 0;
  ready_percent = 100;
  push(diag_word(m));
  expect_diag(m, RC_OK, what);
endtask

task automatic test_diag_lost();
  int m = 2;
  int g = 0;
  int hits = 0;
  $display("diag_lost: DIAG of a group lost while its request waits and between entries");
  ready_percent = 100;
  ready_random = 0;
  ucode_ack_delay = 0;
  wait_idle();
  for (int h = 0; h < NUM_GROUPS; h++) logs[h].delete();
  for (int i = 0; i < 12; i++) begin
    int c = (i % 2 == 0) ? m : 5;
    logs[g].push_back('{collar: c, entry: random_entry(c)});
  end

  // Hold the request behind copies waiting at the port, for the lost group and for another
  for (int round = 0; round < 2; round++) begin
    int stuck_group = (round == 0) ? g : 1;
    int requests;
    int deadline;
    bit seen = 0;
    bit was_valid = 0;
    ready_every = 48;
    for (int e = 24; e <= 27; e++) begin
      ucode.write(e, element(e == 27, 1 + (e + round) % 4));
      mark_copies(e);
      write_ok('h400 + 4 * e, 32'(ucode.entry[e]));
    end

    // Push the DIAG as a copy for the chosen group is loaded, and lose the group while it waits
    deadline = now + 64 * ready_every;
    while (!seen && now < deadline) begin
      @(posedge clk);
      seen = ring.dn_valid && !was_valid && ring.dn_kind == DN_UCODE &&
          int'(ring.dn_group) == stuck_group && !ring.dn_ready[ring.dn_group];
      was_valid = ring.dn_valid;
    end
    if (!seen) error($sformatf("no copy for group %0d waited at the port", stuck_group));
    requests = diag_requests;
    push(diag_word(m));
    while (push_words.size() > 0 || queue_words.size() > 0) @(posedge clk);
    wait_cycles(6);
    if (!ring.dn_valid || ring.dn_kind != DN_UCODE)
      $display("  the copy for group %0d left before the loss", stuck_group);
    lose_group(g);
    expect_diag_cut(m, 3000, $sformatf("DIAG lost behind a copy for group %0d", stuck_group));
    if (diag_requests == requests) hits++;
    diag_after_loss(m, "DIAG after the group returns");
  end
  if (hits == 0) error("the link took the request before every loss");

  // Let k records pass, then lose the group while the next ones wait for room
  for (int k = 0; k < 2 * (1 + MAP_CHUNKS); k++) begin
    ready_percent = 0;
    wait_cycles(4);
    push(diag_word(m));
    while (records.size() < k) begin
      ready_percent = 100;
      @(posedge clk);
    end
    ready_percent = 0;
    wait_cycles(80);
    lose_group(g);
    wait_cycles(20);
    ready_percent = 100;
    expect_diag_cut(m, 3000, $sformatf("DIAG lost after %0d records", k));
    diag_after_loss(m, "DIAG after the group returns");
  end

  // Check that every group holds every copy again
  wait_idle();
  wait_cycles(100);
  for (int h = 0; h < NUM_GROUPS; h++) begin
    for (int e = 0; e < 32; e++) begin
      if (ucode.written[e] && (!ucode_seen_valid[h][e] || ucode_seen[h][e] != ucode.entry[e]))
        error($sformatf("group %0d lacks microcode entry %0d after the losses", h, e));
    end
  end
  if (unreachable_drive[g]) error("link stand-in kept the group unreachable");
endtask

// Jobs beside a microcode copy still to send

task automatic test_ucode_pending();
  logic [63:0] w = run_word(0, 0, 8'h03, 0, 0, 1, 0, 0, 0);
  int late;
  int m;
  $display("ucode_pending: no job for a group with a copy to send, the other group served");
  serial = 1;
  check_order = 1;
  ready_percent = 100;
  ready_random = 0;
  ready_every = 0;
  ucode_ack_delay = 0;
  job_min = 40;
  job_max = 200;
  clear_scripts();
  default_weights();
  wait_idle();

  // Find the group that the RUN would serve first, whose copies are held back
  wait_cycles(50);
  for (int h = 0; h < NUM_GROUPS; h++)
    if (model.copying[h]) error($sformatf("group %0d still has a copy to send", h));
  begin_run(w);
  if (!model.pick(late, m)) error("model picks no group for the RUN");
  model.active = 0;

  // Write one entry by APB, then three by CONFIG
  for (int round = 0; round < 2; round++) begin
    int entries = (round == 0) ? 1 : 3;
    int dispatched;
    int deadline;
    ready_hold_until[late] = now + 4000;
    for (int e = 28; e < 28 + entries; e++) begin
      ucode.write(e, element(e == 28 + entries - 1, 2 + round));
      mark_copies(e);
      if (round == 0) begin
        write_ok('h400 + 4 * e, 32'(ucode.entry[e]));
      end else begin
        push(config_word('h400 + 4 * e, 32'(ucode.entry[e])));
        expect_completion(OP_CONFIG, RC_OK, '0, "CONFIG of a microcode entry");
      end
    end

    // Wait for the other groups to take their copies
    deadline = now + 1000;
    for (int h = 0; h < NUM_GROUPS; h++) begin
      while (h != late && model.copying[h] && now < deadline) @(posedge clk);
      if (h != late && model.copying[h]) error($sformatf("group %0d never took its copy", h));
    end

    // Expect the first job in a free group while the held group's copy waits
    dispatched = dispatches;
    begin_run(w);
    push(w);
    while (dispatches == dispatched && now < ready_hold_until[late]) @(posedge clk);
    if (dispatches == dispatched)
      error($sformatf("no job while group %0d waited for its copy", late));
    else if (!model.copying[late])
      error($sformatf("copy for group %0d taken while its link was not ready", late));
    else
      $display("  round %0d: memory %0d dispatched while group %0d waits for its copy", round,
               dispatch_log[$], late);
    ready_hold_until[late] = 0;
    finish_run($sformatf("RUN with a copy to send, round %0d", round));
    wait_idle();
    for (int h = 0; h < NUM_GROUPS; h++) begin
      for (int e = 0; e < 32; e++) begin
        if (ucode.written[e] && (!ucode_seen_valid[h][e] || ucode_seen[h][e] != ucode.entry[e]))
          error($sformatf("group %0d lacks microcode entry %0d", h, e));
      end
    end
  end
  serial = 0;
  check_order = 0;
endtask

// ABORT and a safety fault around the take of a job result. The push of ABORT, or the rise of
// the fault, comes from one cycle before to two after the cycle in which the scheduler takes the
// result at its up port, so its abort cycle runs from the take to three cycles after it. A job
// of the other group stays open, so the RUN always ends by the stop.
task automatic test_abort_result();
  logic [63:0] w;
  int victim;
  int take;
  int pushed;
  int base;
  string what;
  $display("abort_result: ABORT and a fault from one cycle before to two after a result take");
  ready_percent = 100;
  ready_random = 0;
  port_busy_percent = 0;
  serial = 0;
  check_order = 0;
  job_min = 100;
  job_max = 100;
  for (int g = 0; g < NUM_GROUPS; g++) model.held[g] = 0;

  // Budget 2, weight 1 for one memory of groups 0 and 1, every other memory over budget
  victim = CPG + 2;
  for (int m = 0; m < NUM_MEMS; m++) model.weight[m] = (m == 2 || m == victim) ? 1 : 3;
  for (int i = 0; i < NUM_MEMS / 8; i++) write_ok('h100 + 4 * i, weight_word(i));
  w = run_word(0, 0, 8'h03, 0, 0, 1, 0, 2, 0);

  for (int fault = 0; fault < 2; fault++) begin
    for (int offset = -1; offset <= 2; offset++) begin
      what = $sformatf("%s %0d cycles from the result take", fault ? "fault" : "ABORT", offset);
      script[victim].push_back(make_answer(JR_FAIL, 3));

      // Keep the job of group 0 running and hold back the result of group 1
      hold_results = 1;
      begin_run(w);
      push(w);
      while (!(job_mem[0] >= 0 && job_mem[1] >= 0)) @(negedge clk);
      job_end[0] = now + 100_000;
      wait_cycles(job_max + 100);
      if (up_queue.size() != 1 || up_queue[0].mem != victim)
        error($sformatf("%s: %0d messages waiting", what, up_queue.size()));

      // Release the result, so that it is offered and taken two cycles on, and aim the stop
      @(negedge clk);
      base = now;
      take = -1;
      pushed = -1;
      while (now < base + 8) begin
        if (now == base + 1) hold_results = 0;
        if (!fault && now == base + 1 + offset) abort_count = 1;
        if (fault && now == base + 2 + offset) fault_abort = 1'b1;
        if (fault && now == base + 3 + offset) begin
          fault_abort = 1'b0;
          model.abort_run();
        end
        if (ring.up_valid && ring.up_ready && take < 0) take = now;
        if ((fault ? fault_abort : cmd.abort) && pushed < 0) pushed = now;
        @(negedge clk);
      end
      if (take != base + 2 || pushed != take + offset)
        error($sformatf("%s: result taken in cycle %0d, stop pushed in %0d", what, take, pushed));
      finish_run(what);
      if (!fault) expect_completion(OP_ABORT, RC_OK, '0, what);
      settle_after_abort();
      check_results(what);
    end
  end

  // The next RUN runs every memory
  default_weights();
  job_min = 20;
  job_max = 200;
  run_and_check(run_word(0, 0, 8'hFF, 0, 0, 1, 0, 0, 0), "RUN after stops around a result");
endtask
