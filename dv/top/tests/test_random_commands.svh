// Random command mix through APB

// Counts of the random stream
typedef struct {
  int unsigned pushed;
  int unsigned runs;
  int unsigned diags;
  int unsigned analyzes;
  int unsigned configs;
  int unsigned signatures;
  int unsigned misr_runs;
  int unsigned invalids;
  int unsigned statuses;
  int unsigned aborts;
  int unsigned refused;
  int unsigned status_reads;
  int unsigned reader_pauses;
  int unsigned full_fifo;
} mix_counts_t;

mix_counts_t mix;
longint unsigned mix_last_abort = 0;
int unsigned mix_user_starts[$];
int unsigned mix_user_lengths[$];

// RUN pops at the scheduler's command port. A RUN pushed behind another RUN
// of the same memories takes its pop edge as the start of its own link view,
// so that the hand-overs of the RUN before it are not taken for its own.
bit mix_watch = 0;
bit mix_trace = 0;
bit mix_popped[int];

sched_status_t mix_status_seen = '0;

function automatic void mix_monitor();
  word64_t word;
  if (mix_trace && dut.cmd_bus.status !== mix_status_seen) begin
    tb_note($sformatf("random: scheduler status busy %b opcode 0x%0h", dut.cmd_bus.status.busy,
                      dut.cmd_bus.status.opcode));
    mix_status_seen = dut.cmd_bus.status;
  end
  if (!mix_watch || dut.cmd_bus.cmd_valid !== 1'b1 || dut.cmd_bus.cmd_ready !== 1'b1) return;
  if (mix_trace)
    tb_note($sformatf("random: pop of 0x%016h%s", dut.cmd_bus.cmd,
                      dut.cmd_bus.cmd_killed === 1'b1 ? ", killed" : ""));
  if (dut.cmd_bus.cmd_killed === 1'b1) return;
  word = dut.cmd_bus.cmd;
  if (word[63:60] != OP_RUN) return;
  foreach (env.cmd_q[i]) begin
    run_rec run;
    run = env.cmd_q[i].run;
    if (run == null || mix_popped.exists(run.id) || env.cmd_q[i].word != word) continue;
    if (run.aborted && run.abort_edge != 0 && run.abort_edge <= cycle) continue;
    mix_popped[run.id] = 1;
    run.push_cycle = cycle;
    return;
  end
endfunction

// Commands outstanding in the model, ABORT left out
function automatic int unsigned mix_outstanding();
  int unsigned count = 0;
  foreach (env.cmd_q[i]) if (!env.cmd_q[i].is_abort) count++;
  return count;
endfunction

// A CONFIG pushed before the last ABORT may still be undone, so commands
// whose prediction depends on the registers wait for it
function automatic bit mix_settled();
  foreach (env.cmd_q[i])
    if (env.cmd_q[i].config_pushed && env.cmd_q[i].push_cycle <= mix_last_abort) return 0;
  return 1;
endfunction

function automatic bit mix_pending(int unsigned opcode);
  foreach (env.cmd_q[i]) if (!env.cmd_q[i].is_abort && env.cmd_q[i].opcode == opcode) return 1;
  return 0;
endfunction

function automatic int unsigned mix_pick(int unsigned weights[$]);
  int unsigned total = 0;
  int unsigned draw;
  foreach (weights[i]) total += weights[i];
  draw = $urandom_range(total - 1);
  foreach (weights[i]) begin
    if (draw < weights[i]) return i;
    draw -= weights[i];
  end
  return 0;
endfunction

// Wait until one more command fits in the queue for sure, reading results
task automatic mix_room();
  longint unsigned start = cycle;
  bit was_on = env.collector_on;
  if (mix_outstanding() < CMD_DEPTH) return;
  env.collector_on = 1;
  while (mix_outstanding() >= CMD_DEPTH) begin
    @(posedge clk);
    if (cycle - start > 2_000_000) begin
      tb_error($sformatf("queue still holds %0d commands after 2000000 cycles", mix_outstanding()));
      break;
    end
  end
  env.collector_on = was_on;
endtask

task automatic mix_push(word64_t word, input bit via_jtag = 0);
  cmd_rec cmd;
  mix_room();
  env.issue(word, cmd, via_jtag);
  if (mix_trace) tb_note($sformatf("random: push of 0x%016h%s", word, via_jtag ? " by JTAG" : ""));
  mix.pushed++;
endtask

// ABORT through APB, with the abort cycle given to the link view
task automatic mix_abort(string why);
  cmd_rec cmd;
  longint unsigned pushed;
  env.issue(op_word(OP_ABORT), cmd);
  #0.1;
  pushed = mon_apb_pushes.size() > 0 ? mon_apb_pushes[$] : cycle;
  env.abort_edge_seen(pushed + 1);
  mix_last_abort = cycle;
  mix.aborts++;
  mix.pushed++;

  // Faulty memories of a stopped RUN, and memories whose stopped job already
  // failed, have fail log entries that the test does not predict
  foreach (env.runs[i]) begin
    if (env.runs[i].done) continue;
    foreach (env.runs[i].selected[m])
      if (env.runs[i].selected[m] && !env.runs[i].complete[m] &&
          (!env.agents[m].fault_free() || (env.agents[m].run == env.runs[i] && env.agents[m].job_failed)))
        env.log_uncertain[m] = 1;
  end
  tb_note($sformatf("random: ABORT %s at cycle %0d, %0d commands outstanding, the oldest %s", why,
                    pushed, mix_outstanding(),
                    mix_outstanding() == 0 ? "none" : $sformatf("opcode 0x%0h", env.cmd_q[0].opcode)));
endtask

// User program in the style of a March test: one write element, then
// elements whose reads expect the polarity left by the last write
function automatic program_t mix_program(bit with_pause);
  program_t prog;
  int unsigned count = 2 + $urandom_range(3);
  pattern_e pattern = pattern_e'($urandom_range(3));
  bit level = 1'($urandom_range(1));
  prog.push_back(element(order_e'($urandom_range(2)), '{level ? W1 : W0}, 1'($urandom_range(1)),
                         1'($urandom_range(1)), pattern));
  for (int unsigned i = 1; i < count; i++) begin
    int unsigned ops[$];
    ops.delete();
    if (with_pause && i < count - 1 && $urandom_range(3) == 0) begin
      prog.push_back(pause_element());
      continue;
    end
    repeat (1 + $urandom_range(3)) begin
      if ($urandom_range(1) == 0) ops.push_back(level ? R1 : R0);
      else begin
        level = 1'($urandom_range(1));
        ops.push_back(level ? W1 : W0);
      end
    end
    prog.push_back(element(order_e'($urandom_range(2)), ops, 1'($urandom_range(1)),
                           1'($urandom_range(1)), pattern));
  end
  prog[prog.size()-1].last = 1'b1;
  return prog;
endfunction

// Load a user program by CONFIG words
task automatic mix_load_program();
  program_t prog = mix_program($urandom_range(2) == 0);
  int unsigned start = $urandom_range(UCODE_DEPTH - prog.size());
  foreach (prog[i]) begin
    mix_push(config_word(REG_UCODE_BASE + 12'(4 * (start + i)), {14'h0, 18'(prog[i])}));
    mix.configs++;
  end

  // Forget the programs that the new one overwrites
  for (int i = mix_user_starts.size() - 1; i >= 0; i--) begin
    if (mix_user_starts[i] + mix_user_lengths[i] > start && mix_user_starts[i] < start + prog.size()) begin
      mix_user_starts.delete(i);
      mix_user_lengths.delete(i);
    end
  end
  mix_user_starts.push_back(start);
  mix_user_lengths.push_back(prog.size());
  tb_note($sformatf("random: user program of %0d elements loaded at entry %0d", prog.size(), start));
endtask

// Cycles of a RUN at one operation per cycle, the longest group counted
function automatic longint unsigned mix_run_cycles(run_args_t args, program_t prog);
  longint unsigned longest = 0;
  int unsigned bgs = 0;
  longint unsigned sum;
  int unsigned m;
  bit chosen;
  for (int unsigned b = 0; b < NUM_BG; b++) if (args.bg_all || args.bg_mask[b]) bgs++;
  for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
    sum = 0;
    for (int unsigned c = 0; c < COLLARS_PER_GROUP; c++) begin
      m = g * COLLARS_PER_GROUP + c;
      chosen = args.by_mem ? (m == args.mem) : (args.groups == 8'hFF || args.groups[g]);
      if (chosen) sum += longint'(mem_words(m)) * program_ops(prog) * bgs;
    end
    if (sum > longest) longest = sum;
  end
  return longest;
endfunction

// A random setting that a SIGNATURE key accepts
function automatic setting_t mix_setting();
  int unsigned alg = ($urandom_range(2) == 0) ? 1 : 0;
  int unsigned start = 0;
  int unsigned mask = 1 << $urandom_range(NUM_BG - 1);
  if (mix_user_starts.size() > 0 && $urandom_range(3) == 0) begin
    alg   = ALG_USER;
    start = mix_user_starts[$urandom_range(mix_user_starts.size() - 1)];
  end
  if ($urandom_range(4) == 0) mask = every_background();
  else if ($urandom_range(2) == 0) mask |= 1 << $urandom_range(NUM_BG - 1);
  return setting_of(alg, start, mask);
endfunction

// Chunk bits that a SIGNATURE accepts, zero at and above MAX_WIDTH
function automatic logic [47:0] mix_chunk_bits(int unsigned chunk);
  logic [191:0] wide = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  signature_t   value = wide[SIGNATURE_W-1:0];
  return signature_chunk(value, chunk);
endfunction

// Write again every chunk and key of a memory that a stop left open, with
// the value last pushed. A signature job may only start on a known store.
task automatic mix_sign_again(int unsigned mem);
  if (env.sig_pushed.uncertain[mem] != 0)
    tb_note($sformatf("random: SIGNATURE of mem %0d written again after a stop, open chunks 0x%0h", mem,
                      env.sig_pushed.uncertain[mem]));
  for (int unsigned c = 0; c < SIGNATURE_CHUNKS; c++) begin
    if (!env.sig_pushed.uncertain[mem][c]) continue;
    mix_push(signature_word(mem, c, env.sig_pushed.chunk[mem][c]));
    mix.signatures++;
  end
  if (env.sig_pushed.uncertain[mem][KEY_CHUNK]) begin
    mix_push(key_word(mem, env.sig_pushed.key[mem]));
    mix.signatures++;
  end
endtask

// Expected signatures for the memories that a RUN puts in signature mode:
// the model's signature of the memory as it stands, the fault-free one, a
// wrong one, one chunk left out or the key of another setting, or none
task automatic mix_sign(run_args_t args);
  setting_t setting = env.run_setting(args);
  bit       write_any = ($urandom_range(3) != 0);
  for (int unsigned m = 0; m < NUM_MEMS; m++) begin
    signature_t value;
    int unsigned kind;
    if (!env.runs_in_signature(args, m)) continue;
    mix_sign_again(m);
    if (!write_any || $urandom_range(4) == 0) continue;
    kind = $urandom_range(19);
    if (kind < 10) value = env.predict_signature(m, setting);
    else if (kind < 15) value = env.predict_signature(m, setting, 1);
    else value = env.predict_signature(m, setting) ^ (signature_t'(1) << $urandom_range(mem_width(m) - 1));
    for (int unsigned c = 0; c < SIGNATURE_CHUNKS; c++) begin
      if (kind == 18 && c == SIGNATURE_CHUNKS - 1) continue;
      mix_push(signature_word(m, c, signature_chunk(value, c)));
      mix.signatures++;
    end
    mix_push(key_word(m, (kind == 19) ? mix_setting() : setting));
    mix.signatures++;
  end
endtask

// One SIGNATURE word on its own: a chunk of random bits or a key
task automatic mix_signature();
  int unsigned mem = $urandom_range(NUM_MEMS - 1);
  int unsigned chunk = $urandom_range(SIGNATURE_CHUNKS);
  word64_t     word;
  if (chunk == SIGNATURE_CHUNKS) word = key_word(mem, mix_setting());
  else word = signature_word(mem, chunk, mix_chunk_bits(chunk));
  if (env.classify(word) != RC_OK)
    tb_error($sformatf("testbench: SIGNATURE 0x%016h is not valid for the model", word));
  mix_push(word, $urandom_range(7) == 0);
  mix.signatures++;
endtask

// Take the SIG register of every memory whose flag a stop left open. The
// centre may or may not have taken the result of a job that a stop met on
// the link, so once every command has ended the register gives the flag.
task automatic mix_settle_signatures();
  for (int unsigned m = 0; m < NUM_MEMS; m++) begin
    logic [31:0] bits;
    if (env.sig_reg_known[m]) continue;
    env.apb.read_ok(REG_SIG_BASE + 12'(4 * m), bits);
    env.signature_register_taken(m, bits);
    tb_note($sformatf("random: SIG of mem %0d left open by a stop reads 0x%08h", m, bits));
  end
endtask

// A RUN by group mask or by memory, March C, the 9N March or a user program
task automatic mix_run(output longint unsigned length);
  run_args_t args;
  program_t prog;
  int unsigned choices[$];
  int unsigned alg;
  int unsigned start = 0;
  choices.push_back(5);
  choices.push_back(3);
  choices.push_back(mix_user_starts.size() > 0 ? 3 : 0);
  alg = mix_pick(choices);
  if (alg == 2) begin
    alg   = ALG_USER;
    start = mix_user_starts[$urandom_range(mix_user_starts.size() - 1)];
    if (!env.algorithm_valid(ALG_USER, start)) begin
      alg   = ALG_MARCH_C;
      start = 0;
    end
  end
  if ($urandom_range(9) < 6) args = run_mem($urandom_range(NUM_MEMS - 1), alg);
  else args = run_groups(($urandom_range(3) == 0) ? 8'hFF : 8'(1 << $urandom_range(NUM_GROUPS - 1)), alg);
  args.start   = start;
  args.bg_all  = ($urandom_range(7) == 0);
  args.bg_mask = args.bg_all ? 0 : (1 << $urandom_range(NUM_BG - 1));
  if (!args.bg_all && $urandom_range(2) == 0) args.bg_mask |= 1 << $urandom_range(NUM_BG - 1);
  if ($urandom_range(3) == 0) args.budget = 1 + $urandom_range(29);
  if ($urandom_range(2) != 0) args.pause = 2 + $urandom_range(300);
  args.misr = ($urandom_range(3) == 0);
  prog = (alg == ALG_USER) ? env.user_program(start) : rom_program(alg);

  // Keep the longest runs short enough to end or to meet an ABORT
  if (mix_run_cycles(args, prog) > 120_000) begin
    args.bg_all  = 0;
    args.bg_mask = 1 << $urandom_range(NUM_BG - 1);
  end
  length = mix_run_cycles(args, prog);
  if (env.classify(run_word(args)) != RC_OK)
    tb_error($sformatf("testbench: RUN 0x%016h is not valid for the model", run_word(args)));
  mix_sign(args);
  mix_push(run_word(args));
  mix.runs++;
  if (args.misr) mix.misr_runs++;
  tb_note($sformatf("random: RUN %s alg %0d bg %s budget %0d pause %0d%s, about %0d cycles",
                    args.by_mem ? $sformatf("mem=%0d", args.mem) : $sformatf("groups=0x%02h", args.groups),
                    alg, args.bg_all ? "ALL" : $sformatf("0x%0h", args.bg_mask), args.budget,
                    args.pause, args.misr ? " misr" : "", length));
endtask

// A DIAG of a memory whose log the model predicts
task automatic mix_diag(bit via_jtag = 0);
  int unsigned choices[$];
  foreach (env.log_uncertain[m]) if (!env.log_uncertain[m]) choices.push_back(m);
  if (choices.size() == 0) return;
  mix_push(diag_word(choices[$urandom_range(choices.size() - 1)]), via_jtag);
  mix.diags++;
endtask

// CONFIG writes of weights, budget, pause and watchdog, some refused
task automatic mix_config();
  logic [31:0] data;
  int unsigned choices[$];
  int unsigned index;
  int unsigned top;
  choices.push_back(4);
  choices.push_back(2);
  choices.push_back(2);
  choices.push_back(3);
  choices.push_back(1);
  case (mix_pick(choices))
    0: begin
      index = $urandom_range(NUM_MEMS / 8 - 1);
      top   = ($urandom_range(1) == 0) ? 3 : 15;
      for (int j = 0; j < 8; j++) data[4*j+:4] = 4'(1 + $urandom_range(top - 1));
      if ($urandom_range(7) == 0) data[4*$urandom_range(7)+:4] = 4'h0;
      mix_push(config_word(REG_WEIGHT_BASE + 12'(4 * index), data));
    end
    1: mix_push(config_word(REG_BUDGET, ($urandom_range(9) == 0) ? 32'(0) : 32'(2 + $urandom_range(30))));
    2: mix_push(config_word(REG_PAUSE, 32'($urandom_range(400))));
    3: begin
      case ($urandom_range(3))
        0: data = 32'd64;
        1: data = 32'(64 + $urandom_range(70_000));
        2: data = 32'($urandom_range(63));
        default: data = {8'($urandom_range(1, 255)), 24'($urandom_range(63))};
      endcase
      mix_push(config_word(REG_WATCHDOG, data));
    end
    default: mix_push(config_word(REG_FAULT, 32'h1));
  endcase
  mix.configs++;
endtask

// One INVALID word of a kind that the command checks list
function automatic word64_t mix_invalid_word(output string kind);
  word64_t word;
  int unsigned op;
  opcode_e ops[$];
  opcode_e chosen;
  bit by_mem;
  word64_t spare_bits;
  int unsigned bit_index;
  int unsigned groups;
  logic [11:0] targets[$];
  word = '0;
  case ($urandom_range(11))
    0: begin
      kind = "unlisted opcode";
      op   = ($urandom_range(5) == 0) ? 0 : 12 + $urandom_range(3);
      word = {4'(op), 60'($urandom) << $urandom_range(40)};
    end
    1: begin
      ops = '{OP_RUN, OP_DIAG, OP_ANALYZE, OP_REPAIR_SOFT, OP_FUSE_PROGRAM, OP_FUSE_LOAD,
              OP_INFIELD, OP_STATUS, OP_ABORT, OP_CONFIG, OP_SIGNATURE};
      chosen = ops[$urandom_range(ops.size() - 1)];
      by_mem = 0;
      kind = $sformatf("unused bit of opcode 0x%0h", chosen);
      case (chosen)
        OP_RUN: begin
          by_mem = 1'($urandom_range(1));
          word = by_mem ? run_word(run_mem(5, 0, 0, 1)) : run_word(run_groups(1, 0, 0, 1));
        end
        OP_DIAG:    word = diag_word(3);
        OP_ANALYZE: word = analyze_word(1);
        OP_INFIELD: word = infield_word(1, 64, 50000);
        OP_CONFIG:  word = config_word(REG_BUDGET, 32'd24);
        OP_SIGNATURE: word = signature_word(7, 0, 48'h1);
        default:    word = op_word(chosen);
      endcase
      spare_bits = ~field_mask(chosen, by_mem);
      do bit_index = $urandom_range(59); while (!spare_bits[bit_index]);
      word[bit_index] = 1'b1;
    end
    2: begin
      groups = ($urandom_range(1) == 0) ? 0 : (1 << (NUM_GROUPS + $urandom_range(7 - NUM_GROUPS - 1)));
      if (NUM_GROUPS >= 8) groups = 0;
      kind = "group mask";
      case ($urandom_range(2))
        0: word = run_word(run_groups(groups, 0, 1));
        1: word = analyze_word(groups);
        default: word = infield_word(groups, 64, 50000);
      endcase
    end
    3: begin
      kind = "memory number";
      op   = NUM_MEMS + $urandom_range(127 - NUM_MEMS);
      word = ($urandom_range(1) == 0) ? diag_word(op) : run_word(run_mem(op, 0, 1));
    end
    4: begin
      kind = "background mask";
      case ($urandom_range(2))
        0: word = run_word(run_mem($urandom_range(NUM_MEMS - 1), $urandom_range(1), 0, 0));
        1: word = run_word(run_mem($urandom_range(NUM_MEMS - 1), 0, 0, 1 << (NUM_BG + $urandom_range(8 - NUM_BG))));
        default: word = run_word(run_groups(1, 1, 1, 1 << (NUM_BG + $urandom_range(8 - NUM_BG))));
      endcase
    end
    5: begin
      kind = "transparent RUN without bg_all or with misr";
      if ($urandom_range(2) == 0)
        word = run_word(run_mem($urandom_range(NUM_MEMS - 1), ALG_TRANSPARENT, 1, 0, 0, 0, 0, 1));
      else
        word = run_word(run_mem($urandom_range(NUM_MEMS - 1), ALG_TRANSPARENT, 0, 1 + $urandom_range(3)));
    end
    6: begin
      kind = "user start";
      word = run_word(run_mem($urandom_range(NUM_MEMS - 1), ALG_USER, 0, 1, 0, 0, $urandom_range(31)));
    end
    7: begin
      kind = "start without user algorithm";
      if ($urandom_range(1) == 0)
        word = run_word(run_mem(2, $urandom_range(2), 1, 0, 0, 0, 1 + $urandom_range(30)));
      else
        word = infield_word(1, 64, 50000, 2, 1 + $urandom_range(30));
    end
    8: begin
      targets = '{REG_ID, REG_BUILD, REG_CMD_LO, REG_CMD_HI, REG_RES_LO, REG_STATUS,
                  REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_FUSE_STATUS, 12'h044, REG_RESULT_BASE,
                  REG_BUDGET + 12'h1, REG_WEIGHT_BASE + 12'(4 * (NUM_MEMS / 8)), 12'h480};
      kind = "CONFIG target";
      word = config_word(targets[$urandom_range(targets.size() - 1)], $urandom);
    end
    9: begin
      kind = "CONFIG zero weight or short watchdog";
      if ($urandom_range(1) == 0) word = config_word(REG_WEIGHT_BASE, 32'h1111_1110 << (4 * $urandom_range(7)));
      else word = config_word(REG_WATCHDOG, {8'($urandom), 24'($urandom_range(63))});
    end
    11: begin
      kind = "SIGNATURE rule";
      op   = $urandom_range(NUM_MEMS - 1);
      case ($urandom_range(5))
        0: word = signature_word(NUM_MEMS + $urandom_range(127 - NUM_MEMS), 0, 48'($urandom));
        1: begin
          word = signature_word(op, SIGNATURE_CHUNKS - 1, 48'($urandom));
          if (48 * SIGNATURE_CHUNKS > MAX_WIDTH)
            word[MAX_WIDTH - 48 * (SIGNATURE_CHUNKS - 1) + $urandom_range(48 * SIGNATURE_CHUNKS - MAX_WIDTH - 1)] = 1'b1;
        end
        2: word = key_word(op, setting_of(2, 0, 1 + $urandom_range(every_background() - 1)));
        3: word = key_word(op, setting_of($urandom_range(1), 1 + $urandom_range(30), 1));
        4: word = key_word(op, setting_of($urandom_range(1), 0, ($urandom_range(1) == 0) ? 0 : 1 << NUM_BG));
        default: begin
          word = key_word(op, mix_setting());
          word[16 + $urandom_range(31)] = 1'b1;
        end
      endcase
      if (SIGNATURE_CHUNKS < 3 && $urandom_range(3) == 0) word = signature_word(op, 2, 48'($urandom));
    end
    default: begin
      kind = "INFIELD setting";
      case ($urandom_range(2))
        0: word = infield_word(1, 64, 50000, $urandom_range(1));
        1: word = infield_word(1, $urandom_range(8), 50000);
        default: word = infield_word(1, 64, 64 + $urandom_range(300));
      endcase
    end
  endcase
  return word;
endfunction

task automatic mix_invalid();
  string kind;
  word64_t word;
  int tries = 0;
  do begin
    word = mix_invalid_word(kind);
    tries++;
  end while (env.classify(word) != RC_INVALID && tries < 20);
  if (env.classify(word) != RC_INVALID) return;
  mix_push(word, $urandom_range(9) == 0);
  mix.invalids++;
endtask

// STATUS register through APB or JTAG, checked against the model
task automatic mix_status_read();
  logic [31:0] bits;
  if ($urandom_range(3) == 0) env.jtag.read_status(bits);
  else env.apb.read_ok(REG_STATUS, bits);
  env.check_status_word(bits, "STATUS register in the random stream");
  mix.status_reads++;
endtask

// Fill the command queue behind a long command and push into it: the push
// must be refused only when the queue held eight words before it
task automatic mix_fill_queue();
  status_word_t status;
  int unsigned tries = 0;
  bit error;
  logic [31:0] high;
  logic [31:0] after;
  word64_t word;
  env.collector_on = 0;
  while (tries < 12) begin
    word = config_word(REG_PAUSE, 32'($urandom_range(400)));
    tries++;
    read_status(status);
    if (status.cmd_level < CMD_DEPTH && mix_outstanding() < CMD_DEPTH) begin
      mix_push(word);
      mix.configs++;
      continue;
    end
    env.apb.read_ok(REG_CMD_HI, high);
    env.push_apb(word, error);
    if (error) begin
      if (status.cmd_level != CMD_DEPTH)
        tb_error($sformatf("push refused with %0d words in the queue", status.cmd_level));
      env.apb.read_ok(REG_CMD_HI, after);
      if (after !== high) tb_error($sformatf("refused push changed CMD_HI from 0x%08h to 0x%08h", high, after));
      mix.refused++;
      tb_note($sformatf("random: push into the full queue refused, %0d outstanding", mix_outstanding()));
      break;
    end
    void'(env.expect_command(word));
    mix.pushed++;
    mix.configs++;
  end
endtask

// Drain, then check the result table and the configuration registers
task automatic mix_checkpoint(string where);
  env.drain(3_000_000, where);
  env.check_results();
  for (int w = 0; w < NUM_MEMS / 8; w++)
    env.apb.expect_read(REG_WEIGHT_BASE + 12'(4 * w), env.weight_word(w));
  env.apb.expect_read(REG_BUDGET, 32'(env.budget_reg), 0, 32'hFF);
  env.apb.expect_read(REG_PAUSE, 32'(env.pause_reg), 0, 32'hFF_FFFF);
  env.apb.expect_read(REG_WATCHDOG, 32'(env.watchdog_reg), 0, 32'hFF_FFFF);
  for (int e = 0; e < UCODE_DEPTH; e++)
    env.apb.expect_read(REG_UCODE_BASE + 12'(4 * e), {env.ucode_written[e], 13'h0, env.ucode[e]});
  tb_note($sformatf("random: checkpoint %s: %0d commands pushed, %0d records checked, cycle %0d",
                    where, mix.pushed, env.records, cycle));
endtask

// A single fault in a few memories that are not under test
task automatic mix_faults(fault_generator faults, int unsigned count, int unsigned round);
  int unsigned m;
  fault_t fault;
  repeat (count) begin
    m     = $urandom_range(NUM_MEMS - 1);
    fault = faults.draw(cfg_geom(m), m, round * NUM_MEMS + m);
    inject(m, fault);
    tb_note($sformatf("random: fault %s injected in mem %0d", fault.kind.name(), m));
  end
endtask

task automatic test_random_commands();
  fault_generator faults;
  longint unsigned run_end = 0;
  longint unsigned abort_due = 0;
  longint unsigned reader_due = 0;
  longint unsigned cycle_limit = 500_000;
  int unsigned steps = 0;
  int unsigned fault_rounds = 0;

  void'($value$plusargs("mix_cycles=%d", cycle_limit));
  mix_trace = $test$plusargs("mix_trace");
  faults = new({$urandom, $urandom});
  env.collector_on    = 1;
  env.repair_built    = 1;
  env.infield_built   = 1;
  env.link_view       = 1;
  env.config_at_push  = 1;
  env.image_at_result = 1;
  mix_watch           = 1;
  traffic(10 + $urandom_range(20));

  tb_note("random: short default pause, faults in a few memories");
  mix_push(config_word(REG_PAUSE, 32'(2 + $urandom_range(200))));
  mix_faults(faults, 3 + $urandom_range(3), fault_rounds++);

  while (cycle < cycle_limit) begin
    int unsigned action;
    int unsigned choices[$];
    int unsigned burst;
    int unsigned groups;
    bit paused;
    longint unsigned length;
    run_args_t args;
    steps++;

    // Planned ABORT in a running command, sometimes a second one close behind
    if (abort_due != 0 && cycle >= abort_due) begin
      abort_due = 0;
      if (!mix_pending(OP_ANALYZE)) begin
        mix_abort("in a running command");
        if ($urandom_range(3) == 0) begin
          wait_cycles($urandom_range(20));
          mix_abort("close behind the first");
        end
        if ($urandom_range(1) == 0 && mix_settled()) mix_run(length);
      end
    end

    // Result reader paused at random, so that the FIFO fills
    if (env.collector_on && $urandom_range(9) == 0) begin
      env.collector_on = 0;
      reader_due = cycle + 500 + $urandom_range(12_000);
      mix.reader_pauses++;
    end else if (!env.collector_on && cycle >= reader_due) begin
      status_word_t status;
      read_status(status);
      if (status.res_level == RES_DEPTH) mix.full_fifo++;
      env.collector_on = 1;
    end

    // Weights of the actions, in the order of the case below
    choices.delete();
    choices.push_back((mix_settled() && !mix_pending(OP_ANALYZE)) ? 6 : 0);
    choices.push_back(4);
    choices.push_back(4);
    choices.push_back(mix_settled() ? 4 : 0);
    choices.push_back(mix_settled() ? 1 : 0);
    choices.push_back(5);
    choices.push_back(mix_pending(OP_ANALYZE) ? 0 : 2);
    choices.push_back(3);
    choices.push_back((env.cmd_q.size() == 0) ? 2 : 0);
    choices.push_back((env.cmd_q.size() == 0) ? 1 : 0);
    choices.push_back((run_end > cycle && mix_settled()) ? 1 : 0);
    choices.push_back(3);
    choices.push_back(2);
    action = mix_pick(choices);
    case (action)
      0: begin
        mix_run(length);
        run_end = cycle + length;
        if (abort_due == 0 && $urandom_range(2) == 0)
          abort_due = cycle + 100 + $urandom_range(int'(length < 200_000 ? length : 200_000));
      end
      1: begin
        paused = !env.collector_on;
        mix_diag($urandom_range(5) == 0);
        if (paused && abort_due == 0 && $urandom_range(2) == 0) abort_due = cycle + $urandom_range(3000);
      end
      2: begin
        // A burst fills the FIFO while the reader is paused
        burst = env.collector_on ? 1 : 8 + $urandom_range(32);
        repeat (burst) begin
          mix_push(op_word(OP_STATUS), burst == 1 && $urandom_range(3) == 0);
          mix.statuses++;
        end
      end
      3: mix_config();
      4: begin
        mix_load_program();

        // The RUN right behind the last microcode write sees every entry
        if ($urandom_range(1) == 0) begin
          args = run_mem($urandom_range(NUM_MEMS - 1), ALG_USER, 0, 1 << $urandom_range(NUM_BG - 1));
          args.start = mix_user_starts[$];
          args.pause = 2 + $urandom_range(100);
          mix_sign(args);
          mix_push(run_word(args));
          mix.runs++;
          run_end = cycle + mix_run_cycles(args, env.user_program(args.start));
        end
      end
      5: mix_invalid();
      6: mix_abort(env.cmd_q.size() == 0 ? "between commands" : "at random");
      7: mix_status_read();
      8: begin
        groups = ($urandom_range(1) == 0) ? 8'hFF : 1 << $urandom_range(NUM_GROUPS - 1);
        mix_settle_signatures();
        mix_push(analyze_word(groups));
        mix.analyzes++;
      end
      9: begin
        mix_checkpoint($sformatf("step %0d", steps));
        if (fault_rounds < 3 && $urandom_range(2) == 0) begin
          traffic($urandom_range(30));
          mix_faults(faults, 1 + $urandom_range(1), fault_rounds++);
        end
      end
      10: mix_fill_queue();
      12: mix_signature();
      default: wait_cycles($urandom_range(4000));
    endcase
    wait_cycles($urandom_range(300));

    if (steps % 25 == 0)
      tb_note($sformatf("random: step %0d, %0d commands pushed (%0d RUN, %0d of them misr, %0d DIAG, %0d ANALYZE, %0d CONFIG, %0d SIGNATURE, %0d INVALID, %0d STATUS, %0d ABORT, %0d refused), %0d records checked, cycle %0d",
                        steps, mix.pushed, mix.runs, mix.misr_runs, mix.diags, mix.analyzes,
                        mix.configs, mix.signatures, mix.invalids, mix.statuses, mix.aborts,
                        mix.refused, env.records, cycle));
  end

  tb_note("random: end of the stream, draining");
  env.collector_on = 1;
  mix_checkpoint("end");
  env.collector_on = 1;
  if (!mix_pending(OP_ANALYZE)) begin
    mix_settle_signatures();
    mix_push(analyze_word(8'hFF));
    mix.analyzes++;
  end
  mix_checkpoint("after the last ANALYZE");
  traffic(0);
  wait_cycles(100);
  expect_idle_status("after the random stream");
  tb_note($sformatf("random: %0d steps, %0d commands pushed (%0d RUN, %0d of them misr, %0d DIAG, %0d ANALYZE, %0d CONFIG, %0d SIGNATURE, %0d INVALID, %0d STATUS, %0d ABORT), %0d pushes refused, %0d STATUS reads, %0d reader pauses, %0d with the FIFO full",
                    steps, mix.pushed, mix.runs, mix.misr_runs, mix.diags, mix.analyzes, mix.configs,
                    mix.signatures, mix.invalids, mix.statuses, mix.aborts, mix.refused,
                    mix.status_reads, mix.reader_pauses, mix.full_fifo));
  finish("random_commands");
endtask
