// Scheduler testbench scenarios of signature mode

// Command words

function automatic logic [63:0] sig_word(int mem, int chunk, logic [47:0] data);
  logic [63:0] w = '0;
  w[63:60] = OP_SIGNATURE;
  w[56:55] = 2'(chunk);
  w[54:48] = 7'(mem);
  w[47:0]  = data;
  return w;
endfunction

function automatic logic [63:0] key_word(int mem, int alg, int start, logic [8:0] bg);
  return sig_word(mem, 3, {32'h0, 2'(alg), 5'(start), bg});
endfunction

// The first memory without compare data from memory first on, or -1
function automatic int no_compare_mem(int first);
  for (int m = first; m < NUM_MEMS; m++) if (!GEOM[m].compare) return m;
  return -1;
endfunction

// Shared checks

// The frame of a SIGNATURE just completed carries the word's memory, chunk and data
task automatic check_sig_write(logic [63:0] w, int writes, string what);
  int m = int'(w[54:48]);
  sig_write_t x;
  if (sig_writes.size() != writes + 1) begin
    error($sformatf("%s: %0d SIGNATURE frames, expected one", what, sig_writes.size() - writes));
    return;
  end
  x = sig_writes[writes];
  if (x.group != m / CPG || int'(x.wr.collar) != m % CPG || x.wr.chunk != w[56:55] ||
      x.wr.data != w[47:0])
    error($sformatf("%s: frame to group %0d %h for word %h", what, x.group, x.wr, w));
endtask

// SIGNATURE records of a memory whose last signature is valid, chunk 0 first, and the payload
// bits that tell so
task automatic expect_signature_records(int m, inout logic [51:0] payload, input string what);
  logic [63:0] rec;
  if (!last_valid[m]) return;
  for (int c = 0; c < SIG_CHUNKS; c++) begin
    next_record(rec);
    if (rec != {REC_SIGNATURE, 7'(m), 2'(c), 3'd0, last_sig[m][SIG_CHUNK_W*c+:SIG_CHUNK_W]})
      error($sformatf("%s: SIGNATURE record %h for chunk %0d, signature %h", what, rec, c,
                      last_sig[m]));
  end
  payload[22] = 1'b1;
  payload[21] = last_matched[m];
endtask

// Take the DIAG_ENTRY and DIAG_MAP records of a memory until the completion, and return it
task automatic take_diag_records(int m, string what, output int entries, output int signatures,
                                 output logic [63:0] completion);
  logic [63:0] rec;
  entries = 0;
  signatures = 0;
  forever begin
    next_record(rec);
    if (rec[63:60] == REC_COMPLETION || rec == '0) break;
    if (rec[59:53] != 7'(m)) error($sformatf("%s: record %h of another memory", what, rec));
    if (rec[63:60] == REC_DIAG_ENTRY) entries++;
    else if (rec[63:60] == REC_SIGNATURE) signatures++;
    else if (rec[63:60] != REC_DIAG_MAP) error($sformatf("%s: record %h", what, rec));
  end
  completion = rec;
endtask

// Put every model of the testbench back to the state that rst_n leaves, and reset the unit
task automatic reset_dut();
  wait_idle();
  rst_n <= 1'b0;
  wait_cycles(3);
  model = new();
  ucode = new();
  ucode_writes_seen = 0;
  budget_reg = DEFAULT_BUDGET;
  pause_reg = DEFAULT_PAUSE;
  for (int g = 0; g < NUM_GROUPS; g++) begin
    logs[g].delete();
    model.copying[g] = 0;
    for (int e = 0; e < 32; e++) begin
      copy_unsent[g][e] = 0;
      ucode_seen_valid[g][e] = 0;
    end
  end
  for (int m = 0; m < NUM_MEMS; m++) begin
    key_written[m] = 0;
    last_valid[m] = 0;
    code_stale[m] = '0;
    log_fails[m] = 0;
    log_overflow[m] = 0;
  end
  rst_n <= 1'b1;
  wait_cycles(4);
endtask

// SIGNATURE: checks, frames, acknowledgement and completion codes

task automatic test_signature();
  logic [63:0] cases[$];
  int g = NUM_GROUPS - 1;
  int m = g * CPG + 3;
  int writes;
  $display("signature: SIGNATURE checks, frames, acknowledgement and completion codes");
  ready_percent = 100;
  ready_random = 0;
  ready_every = 0;
  ack_min = 5;
  ack_max = 60;
  job_min = 20;
  job_max = 60;
  clear_scripts();
  wait_idle();

  // Directed words, each against the model's reading of the rules
  cases.push_back(sig_word(0, 0, 48'h1));
  cases.push_back(sig_word(NUM_MEMS - 1, SIG_CHUNKS - 1, 48'h1));
  cases.push_back(sig_word(NUM_MEMS - 1, 0, '1));
  cases.push_back(sig_word(1, 1, 48'h8000_0000_0001));
  cases.push_back(sig_word(1, 2, 48'h1));
  cases.push_back(sig_word(2, SIG_CHUNKS - 1, 48'h1 << ((MAX_WIDTH - 1) % 48)));
  cases.push_back(sig_word(2, SIG_CHUNKS - 1, 48'h1 << (MAX_WIDTH % 48)));
  cases.push_back(sig_word(127, 0, 48'h5));
  cases.push_back(sig_word(NUM_MEMS, 0, 48'h5));
  cases.push_back(sig_word(0, 0, 48'h0) | (64'h1 << 57));
  cases.push_back(sig_word(0, 0, 48'h0) | (64'h1 << 59));
  cases.push_back(key_word(2, 0, 0, 9'h001));
  cases.push_back(key_word(3, 1, 0, 9'((1 << NUM_BG) - 1)));
  cases.push_back(key_word(4, 3, 7, 9'h010));
  cases.push_back(key_word(4, 3, 0, 9'h0FF));
  cases.push_back(key_word(5, 2, 0, 9'h001));
  cases.push_back(key_word(5, 0, 1, 9'h001));
  cases.push_back(key_word(5, 1, 31, 9'h001));
  cases.push_back(key_word(5, 0, 0, 9'h000));
  cases.push_back(key_word(5, 0, 0, 9'h100));
  cases.push_back(key_word(5, 0, 0, 9'h001) | (64'h1 << 16));
  cases.push_back(key_word(5, 3, 2, 9'h001) | (64'h1 << 47));
  cases.push_back(run_word(0, 0, 8'h01, 2, 0, 1, 0, 0, 0) | 64'h2);
  cases.push_back(run_word(1, 1, 0, 2, 0, 1, 0, 0, 0) | 64'h2);
  cases.push_back(run_word(0, 0, 8'h01, 0, 0, 1, 0, 0, 0) | 64'h2);
  cases.push_back(run_word(1, 2, 0, 1, 0, 0, 3, 0, 0) | 64'h2);
  cases.push_back(config_word('h600, 32'h1_0001));
  foreach (cases[i]) check_command(cases[i], $sformatf("signature case %0d", i));
  check_sig("after the directed words");

  // The completion waits for the group's acknowledgement
  ack_min = 300;
  ack_max = 300;
  writes = sig_writes.size();
  push(sig_word(m, 0, 48'h1234_5678));
  while (records.size() == 0) @(posedge clk);
  if (sig_writes.size() != writes + 1) error("SIGNATURE completed without its frame");
  else if (now - sig_writes[writes].at < 300)
    error($sformatf("SIGNATURE completed %0d cycles after its frame, before the acknowledgement",
                    now - sig_writes[writes].at));
  expect_completion(OP_SIGNATURE, RC_OK, '0, "SIGNATURE with a slow acknowledgement");
  ack_min = 5;
  ack_max = 60;

  // A SIGNATURE is carried out while INFIELD runs
  start_infield(infield_word(2, 0, 64, 8'hFF, least_period(64)), RC_OK, "INFIELD for a SIGNATURE");
  check_command(key_word(m, 0, 0, 9'h003), "SIGNATURE during INFIELD");
  check_command(sig_word(m, 0, 48'h1) | (64'h1 << 58), "invalid SIGNATURE during INFIELD");
  end_infield("INFIELD for a SIGNATURE");

  // A group unreachable at the start gets no frame, and the next DIAG tries it again
  broken[g] = 1;
  lose_group(g);
  wait_cycles(10);
  writes = sig_writes.size();
  push(sig_word(m, 0, 48'h55));
  expect_completion(OP_SIGNATURE, RC_NOT_TESTED, '0, "SIGNATURE to an unreachable group");
  if (sig_writes.size() != writes) error("SIGNATURE frame to an unreachable group");
  broken[g] = 0;
  push(diag_word(m));
  expect_diag(m, RC_OK, "DIAG that tries the group again");

  // A group lost before it acknowledges
  broken[g] = 1;
  writes = sig_writes.size();
  push(key_word(m, 1, 0, 9'h001));
  expect_completion(OP_SIGNATURE, RC_NOT_TESTED, '0, "SIGNATURE to a group lost before its answer");
  if (sig_writes.size() != writes + 1) error("no frame before the loss");
  broken[g] = 0;
  push(diag_word(m));
  expect_diag(m, RC_OK, "DIAG after the loss");

  // ABORT before the acknowledgement, and while the frame waits at the port
  ack_min = 400;
  ack_max = 400;
  writes = sig_writes.size();
  push(sig_word(m, 0, 48'h99));
  while (sig_writes.size() == writes) @(posedge clk);
  wait_cycles(20);
  abort_count = 1;
  expect_completion(OP_SIGNATURE, RC_ABORTED, '0, "SIGNATURE stopped before its acknowledgement");
  expect_completion(OP_ABORT, RC_OK, '0, "ABORT of a SIGNATURE");
  wait_idle();
  ack_min = 5;
  ack_max = 60;
  wait_cycles(QUIET + 10);
  ready_every = 600;
  writes = sig_writes.size();
  push(sig_word(m, 0, 48'hAA));
  while (!(ring.dn_valid && ring.dn_kind == DN_SIGNATURE) && sig_writes.size() == writes)
    @(posedge clk);
  wait_cycles(2);
  abort_count = 1;
  expect_completion(OP_SIGNATURE, RC_ABORTED, '0, "SIGNATURE stopped at the port");
  expect_completion(OP_ABORT, RC_OK, '0, "ABORT of a waiting SIGNATURE");
  ready_every = 0;
  wait_idle();
  wait_cycles(QUIET + 10);
  if (sig_writes.size() != writes) error("withdrawn SIGNATURE frame left");

  // Random words with the chunk fields mostly in range
  for (int i = 0; i < 40; i++) begin
    logic [63:0] w = sig_word($urandom_range(NUM_MEMS - 1), $urandom_range(3), {$urandom, $urandom});
    if ($urandom_range(1)) w[47:16] = 0;
    if (w[56:55] == 3 && $urandom_range(1)) w[13:9] = 0;
    check_command(w, $sformatf("random SIGNATURE %0d", i));
  end
endtask

// Outcomes of signature jobs

task automatic sig_script(int m, jres_code_e code);
  answer_t a = make_answer(code, $urandom_range(65535, 1), $urandom_range(1), VD_UNREPAIRABLE);
  script[m] = '{a};
endtask

task automatic test_sig_results();
  int a = 1;
  int b = no_compare_mem(CPG);
  int dispatched;
  jres_code_e codes[4] = '{JR_PASS, JR_FAIL, JR_NO_SIGNATURE, JR_REFUSED};
  $display("sig_results: outcomes, counts, RESULT and SIG of signature jobs, the image untouched");
  ready_percent = 100;
  serial = 0;
  check_order = 0;
  ready_random = 0;
  job_min = 20;
  job_max = 100;
  port_busy_percent = 20;
  clear_scripts();
  default_weights();
  quiet_image();

  // Every job of a RUN with the misr bit runs in signature mode
  for (int k = 0; k < 3; k++) begin
    for (int m = 0; m < NUM_MEMS; m++) begin
      script[m].delete();
      for (int j = 0; j < 3; j++) begin
        answer_t x = make_answer(codes[$urandom_range(3)], $urandom_range(65535), $urandom_range(1),
                                 VD_UNREPAIRABLE);
        x.has_repair = 1;
        x.repair = random_repair(m, allocation(img[m]));
        script[m].push_back(x);
      end
    end
    run_and_check(run_word(0, 0, 8'hFF, k % 2, 0, k != 1, 9'h3 << k, 0, 0) | 64'h2, $sformatf(
                  "RUN %0d in signature mode", k));
    check_results($sformatf("RESULT after signature RUN %0d", k));
    check_sig($sformatf("SIG after signature RUN %0d", k));
    check_image($sformatf("image after signature RUN %0d", k));
  end

  // Compare RUNs clear the flags whose settings they cover
  for (int k = 0; k < 3; k++) begin
    random_script(40, 10);
    run_and_check(run_word(0, 0, 8'hFF, k % 2, 0, k == 2, 9'h7 << k, 0, 0), $sformatf(
                  "compare RUN %0d", k));
    check_results($sformatf("RESULT after compare RUN %0d", k));
    check_sig($sformatf("SIG after compare RUN %0d", k));
    check_image($sformatf("image after compare RUN %0d", k));
  end

  // One memory with compare data and one without: a failing setting, then RUNs around it
  clear_scripts();
  sig_script(a, JR_FAIL);
  run_and_check(run_word(1, a, 0, 1, 0, 0, 9'h6, 0, 0) | 64'h2, "failing signature of alg 1");
  sig_script(b, JR_FAIL);
  run_and_check(run_word(1, b, 0, 0, 0, 0, 9'h5, 0, 0), "failing signature without compare data");
  check_sig("two failing settings");
  run_and_check(run_word(1, a, 0, 1, 0, 0, 9'h2, 0, 0), "compare RUN with a smaller mask");
  run_and_check(run_word(1, a, 0, 0, 0, 0, 9'h6, 0, 0), "compare RUN of another algorithm");
  script[a] = '{make_answer(JR_REFUSED), make_answer(JR_REFUSED), make_answer(JR_REFUSED)};
  run_and_check(run_word(1, a, 0, 1, 0, 1, 0, 0, 0), "covering compare RUN, refused");
  check_sig("flags kept");
  sig_script(a, JR_FAIL);
  run_and_check(run_word(1, a, 0, 1, 0, 0, 9'h7, 0, 0), "covering compare RUN that fails");
  check_sig("flag cleared by a covering compare RUN");
  sig_script(b, JR_NO_SIGNATURE);
  run_and_check(run_word(1, b, 0, 0, 0, 0, 9'h5, 0, 0), "signature job with no expected one");
  sig_script(b, JR_PASS);
  run_and_check(run_word(0, 0, 8'h1 << (b / CPG), 1, 0, 1, 0, 0, 0),
                "compare RUN of the group, which passes the signature");
  check_sig("flag cleared by a passing signature of another setting");
  check_results("RESULT of the single memories");
  check_image("image of the single memories");

  // A transparent RUN leaves out every memory without compare data
  dispatched = dispatches;
  run_and_check(run_word(1, b, 0, 2, 0, 1, 0, 0, 0), "transparent RUN of a memory without compare");
  if (dispatches != dispatched) error("job for a memory without compare data in a transparent RUN");
  random_script(20, 10);
  run_and_check(run_word(0, 0, 8'hFF, 2, 0, 1, 0, 0, 0), "transparent RUN of every group");
  write_ok('h100 + 4 * (b / 8), 32'hFFFF_FFFF);
  for (int j = 0; j < 8; j++) model.weight[8*(b/8)+j] = 15;
  run_and_check(run_word(0, 0, 8'hFF, 2, 0, 1, 0, 10, 0), "transparent RUN over budget");
  default_weights();
  check_results("RESULT after transparent RUNs");
  check_sig("SIG after transparent RUNs");

  // rst_n clears every flag
  sig_script(a, JR_FAIL);
  run_and_check(run_word(1, a, 0, 0, 0, 1, 0, 0, 0) | 64'h2, "failing signature before rst_n");
  check_sig("flag before rst_n");
  reset_dut();
  check_sig("after rst_n");
  check_results("RESULT after rst_n");
  port_busy_percent = 0;
  clear_scripts();
endtask

// A failing signature setting of alg 3 and a microcode write

task automatic test_sig_code();
  int a = 1;
  $display("sig_code: a microcode write keeps a compare job from covering a setting of alg 3");
  ready_percent = 100;
  serial = 0;
  check_order = 0;
  job_min = 20;
  job_max = 60;
  clear_scripts();
  default_weights();
  quiet_image();
  write_code(2, 18'h00003);
  write_code(3, 18'h20001);

  // A covering compare RUN after a rewrite of the same code leaves the flag set
  sig_script(a, JR_FAIL);
  run_and_check(run_word(1, a, 0, 3, 2, 0, 9'h1, 0, 0) | 64'h2, "failing signature of alg 3");
  write_code(3, 18'h20001);
  run_and_check(run_word(1, a, 0, 3, 2, 0, 9'h3, 0, 0), "covering compare RUN after the write");
  check_sig("flag kept after the microcode write");
  if (!model.sig_fail[a]) error("sig_code: flag cleared by a compare job after the write");

  // A failing signature that finds the flag set replaces the setting but keeps the mark
  sig_script(a, JR_FAIL);
  run_and_check(run_word(1, a, 0, 3, 2, 0, 9'h2, 0, 0) | 64'h2, "failing signature, flag set");
  run_and_check(run_word(1, a, 0, 3, 2, 0, 9'h2, 0, 0), "compare RUN covering the new setting");
  check_sig("flag kept with the new setting");
  if (!model.sig_fail[a]) error("sig_code: flag cleared by a compare job after a second fail");

  // A passing signature clears the flag, and a failing one then sets it with the current code
  sig_script(a, JR_PASS);
  run_and_check(run_word(1, a, 0, 0, 0, 0, 9'h1, 0, 0) | 64'h2, "passing signature");
  check_sig("flag cleared by a passing signature");
  sig_script(a, JR_FAIL);
  run_and_check(run_word(1, a, 0, 3, 2, 0, 9'h1, 0, 0) | 64'h2, "failing signature, flag clear");
  run_and_check(run_word(1, a, 0, 3, 2, 0, 9'h1, 0, 0), "covering compare RUN");
  check_sig("flag cleared by the covering compare RUN");
  if (model.sig_fail[a]) error("sig_code: flag set with the current code not cleared");

  // A setting of alg 1 stays covered across a write
  sig_script(a, JR_FAIL);
  run_and_check(run_word(1, a, 0, 1, 0, 0, 9'h2, 0, 0) | 64'h2, "failing signature of alg 1");
  write_code(2, 18'h00002);
  run_and_check(run_word(1, a, 0, 1, 0, 0, 9'h2, 0, 0), "covering compare RUN of alg 1");
  check_sig("flag of alg 1 cleared after the write");
  check_results("RESULT after sig_code");
  check_image("image after sig_code");
  clear_scripts();
endtask

// ANALYZE and REPAIR SOFT with signature-fail flags

task automatic test_sig_repair();
  int a = 1;
  int b = CPG + 2;
  int c = 3;
  int n = no_compare_mem(0);
  answer_t failing;
  $display("sig_repair: ANALYZE and REPAIR SOFT with signature-fail flags");
  ready_percent = 70;
  port_busy_percent = 20;
  job_min = 20;
  job_max = 200;
  serial = 0;
  check_order = 0;
  clear_scripts();
  default_weights();
  quiet_image();

  // Fail the signatures of a repairable memory and of one without compare data
  make_repairable(a, 4'b0001);
  make_repairable(b, 4'b0011);
  make_repairable(c, 4'b0001);
  sig_script(a, JR_FAIL);
  run_and_check(run_word(1, a, 0, 0, 0, 1, 0, 0, 0) | 64'h2, "failing signature of a");
  sig_script(n, JR_FAIL);
  run_and_check(run_word(1, n, 0, 1, 0, 0, 9'h3, 0, 0), "failing signature without compare data");
  check_image("image after the failing signatures");
  check_sig("flags before ANALYZE");

  // ANALYZE reports both unrepairable, REPAIR SOFT leaves both out and counts them not repaired
  check_command(analyze_word(8'hFF), "ANALYZE with failed signatures");
  check_command({OP_REPAIR_SOFT, 60'h0}, "REPAIR SOFT with failed signatures");
  check_command(analyze_word(8'h01), "ANALYZE of group 0 after REPAIR SOFT");

  // Failed signatures among random participants
  quiet_image();
  check_command(analyze_word(8'hFF), "ANALYZE of a random image with failed signatures");
  check_command({OP_REPAIR_SOFT, 60'h0}, "REPAIR SOFT of a random image with failed signatures");

  // A covering compare RUN clears the flag and its fails reach the image
  make_repairable(a, 4'b0001);
  failing = make_answer(JR_FAIL, 3, 0, VD_REPAIRABLE);
  failing.has_repair = 1;
  failing.repair = random_repair(a, allocation(img[a]));
  script[a] = '{failing};
  run_and_check(run_word(1, a, 0, 0, 0, 1, 0, 0, 0), "covering compare RUN of a");
  check_sig("flag of a cleared");
  check_image("image after the covering compare RUN");
  check_command(analyze_word(8'hFF), "ANALYZE after the flag cleared");
  check_command({OP_REPAIR_SOFT, 60'h0}, "REPAIR SOFT after the flag cleared");
  check_results("RESULT after sig_repair");
  port_busy_percent = 0;
  clear_scripts();
endtask

// DIAG of a signature

task automatic test_sig_diag();
  int g = 0;
  int a = 1;
  int n = no_compare_mem(0);
  int quiet_mem = 2;
  int fetches;
  int entries;
  int signatures;
  logic [63:0] rec;
  logic [51:0] payload;
  jres_code_e codes[3] = '{JR_PASS, JR_FAIL, JR_NO_SIGNATURE};
  $display("sig_diag: SIGNATURE records after the log entries");
  ready_percent = 100;
  ready_random = 0;
  job_min = 20;
  job_max = 60;
  clear_scripts();
  wait_idle();
  for (int h = 0; h < NUM_GROUPS; h++) logs[h].delete();
  for (int i = 0; i < 6; i++) begin
    int c = (i % 2 == 0) ? n % CPG : a;
    logs[g].push_back('{collar: c, entry: random_entry(g * CPG + c)});
  end

  // Each outcome leaves a valid signature, matched only when it passed
  foreach (codes[i]) begin
    sig_script(n, codes[i]);
    run_and_check(run_word(1, n, 0, 0, 0, 1, 0, 0, 0), $sformatf("signature job %s", codes[i].name()));
    fetches = sig_fetches;
    push(diag_word(n));
    expect_diag(n, RC_OK, $sformatf("DIAG after %s", codes[i].name()));
    if (sig_fetches - fetches != SIG_CHUNKS)
      error($sformatf("%0d fetches for a valid signature", sig_fetches - fetches));
  end
  sig_script(a, JR_PASS);
  run_and_check(run_word(1, a, 0, 1, 0, 1, 0, 0, 0) | 64'h2, "signature job with compare data");
  ready_percent = 10;
  push(diag_word(a));
  expect_diag(a, RC_OK, "DIAG of a signature under backpressure");
  ready_percent = 100;

  // No signature job, and an aborted one, stream no SIGNATURE record
  if (last_valid[quiet_mem]) error("test set-up: memory 2 ran a signature job");
  fetches = sig_fetches;
  push(diag_word(quiet_mem));
  expect_diag(quiet_mem, RC_OK, "DIAG of a memory with no signature job");
  if (sig_fetches - fetches != 1) error($sformatf("%0d fetches for no signature", sig_fetches - fetches));
  script[n] = '{make_answer(JR_ABORTED)};
  run_and_check(run_word(1, n, 0, 0, 0, 1, 0, 0, 0), "aborted signature job");
  push(diag_word(n));
  expect_diag(n, RC_OK, "DIAG after an aborted signature job");

  // The group lost while a fetch waits for its answer
  sig_script(n, JR_FAIL);
  run_and_check(run_word(1, n, 0, 0, 0, 1, 0, 0, 0), "signature job before the loss");
  fetch_silent = 1;
  fetches = sig_fetches;
  push(diag_word(n));
  while (sig_fetches == fetches) @(posedge clk);
  wait_cycles(30);
  broken[g] = 1;
  lose_group(g);
  take_diag_records(n, "DIAG lost in its fetch", entries, signatures, rec);
  payload = diag_payload(n, 1);
  payload[51:44] = 8'(entries);
  if (rec != {REC_COMPLETION, OP_DIAG, RC_NOT_TESTED, payload} || signatures != 0)
    error($sformatf("DIAG lost in its fetch: %h after %0d SIGNATURE records", rec, signatures));
  fetch_silent = 0;
  broken[g] = 0;
  push(diag_word(n));
  expect_diag(n, RC_OK, "DIAG after the loss in the fetch");

  // ABORT while the SIGNATURE records wait for room
  logs[g].delete();
  ready_percent = 0;
  fetches = sig_fetches;
  push(diag_word(n));
  while (sig_fetches == fetches) @(posedge clk);
  wait_cycles(60);
  abort_count = 1;
  wait_cycles(20);
  ready_percent = 100;
  take_diag_records(n, "DIAG stopped in its SIGNATURE records", entries, signatures, rec);
  if (rec[59:52] != {OP_DIAG, RC_ABORTED} || int'(rec[51:44]) != entries ||
      rec[22] != (signatures > 0) || (rec[21] && !rec[22]))
    error($sformatf("DIAG stopped in its SIGNATURE records: %h after %0d entries and %0d records",
                    rec, entries, signatures));
  expect_completion(OP_ABORT, RC_OK, '0, "ABORT in the SIGNATURE records");
  wait_idle();
  for (int h = 0; h < NUM_GROUPS; h++) logs[h].delete();
endtask

// A SIGNATURE after a microcode write, with the copy held back by the group's link

task automatic test_sig_ucode();
  $display("sig_ucode: a SIGNATURE after a microcode write reaches its group after the copy");
  ready_percent = 100;
  ready_random = 0;
  ready_every = 0;
  wait_idle();
  for (int round = 0; round < 6; round++) begin
    int g = round % NUM_GROUPS;
    int m = g * CPG + 1 + round % (CPG - 1);
    int e = 26 + round % 4;
    ucode_ack_delay = (round < 3) ? 0 : 40;
    ready_hold_until[g] = now + 100 + 50 * round;
    ucode.write(e, element(1, 1 + round % 4));
    mark_copies(e);
    if (round % 2 == 0) begin
      write_ok('h400 + 4 * e, 32'(ucode.entry[e]));
    end else begin
      push(config_word('h400 + 4 * e, 32'(ucode.entry[e])));
      expect_completion(OP_CONFIG, RC_OK, '0, "CONFIG of a microcode entry");
    end
    push(key_word(m, 3, e, 9'h001));
    expect_completion(OP_SIGNATURE, RC_OK, '0, $sformatf("SIGNATURE after copy %0d", round));
    ready_hold_until[g] = 0;
    wait_idle();
    wait_cycles(100);
    if (!key_written[m])
      error($sformatf("round %0d: key of memory %0d cleared by the copy written before it", round,
                      m));
  end
  ucode_ack_delay = 0;
endtask
