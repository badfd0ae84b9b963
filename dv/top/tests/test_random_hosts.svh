// Random APB and JTAG hosts at once

localparam realtime HostsClk = 2 * ClkHalf;

// A record taken from the result FIFO, with the time it left the FIFO
typedef struct {
  realtime at;
  word64_t rec;
  bit      by_jtag;
} hosts_take_t;

// Last JTAG push as the next capture of CMD reports it
typedef enum int {
  PUSH_NONE,
  PUSH_ACCEPTED,
  PUSH_REFUSED,
  PUSH_OPEN
} hosts_push_e;

bit              hosts_on;
bit              hosts_apb_busy;
bit              hosts_jtag_busy;
longint unsigned hosts_stop_cycle;

// Records read, in take order once no earlier take can still show up
hosts_take_t     hosts_taken[$];
realtime         hosts_open_takes[$];
bit              hosts_after_trst;
longint unsigned hosts_apb_records;
longint unsigned hosts_jtag_records;
longint unsigned hosts_jtag_empty;
int unsigned     hosts_status_optional;

// TAP view
logic [IR_W-1:0] hosts_ir;
logic [63:0]     hosts_dr;
int unsigned     hosts_dr_bits;
realtime         hosts_rises[$];
longint unsigned hosts_tcks;
int unsigned     hosts_idle_after_push;
longint unsigned hosts_push_tck;
realtime         hosts_capture_due;
realtime         hosts_last_capture;
realtime         hosts_push_due;
realtime         hosts_last_push;
word64_t         hosts_push_word;
bit              hosts_push_optional;
real             hosts_mhz;

// Push flags and jtag_overflow
hosts_push_e     hosts_push_state;
cmd_rec          hosts_open_cmd;
realtime         hosts_open_at;
bit              hosts_unresolved;
bit              hosts_ovf;
realtime         hosts_ovf_change;
bit              hosts_ovf_cleared;
int unsigned     hosts_cap_idle;
realtime         hosts_cap_at;
realtime         hosts_cap_rise12;
hosts_push_e     hosts_cap_push;
bit              hosts_cap_cleared;

// APB view
logic [31:0]     hosts_cmd_lo;
logic [31:0]     hosts_cmd_hi;
logic [4:0]      hosts_enable;
realtime         hosts_enable_change;
bit              hosts_irq_seen[$];
bit              hosts_mid_phase;
bit              hosts_tracing;
int unsigned     hosts_read_share;
longint unsigned hosts_share_until;

// Counts
longint unsigned hosts_apb_pushes;
longint unsigned hosts_apb_refused;
longint unsigned hosts_jtag_pushes;
longint unsigned hosts_jtag_refused;
longint unsigned hosts_either;
longint unsigned hosts_copies;
longint unsigned hosts_irq_checks;
longint unsigned hosts_tap_resets;
longint unsigned hosts_signatures;
longint unsigned hosts_misr_runs;

// Signature mode: words queued behind the expected signature of a RUN, the
// expected signatures before a JTAG SIGNATURE push whose acceptance is still
// open, and a signature RUN that the JTAG host is shifting in
word64_t         hosts_queued[$];
signature_store  hosts_sig_saved;
bit              hosts_scan_signature;

// ---------------------------------------------------------------------------
// Command words
// ---------------------------------------------------------------------------

// A RUN by memory that puts it in signature mode
function automatic bit hosts_signature_run(word64_t word);
  int unsigned mem = int'(word[CF_MEM_LSB+:7]);
  if (word[63:60] != OP_RUN || !word[CF_BY_MEM] || word[CF_ALG_LSB+:2] == ALG_TRANSPARENT) return 0;
  return mem < NUM_MEMS && (word[1] || !mem_compare(mem));
endfunction

// The first chunk or key of a memory that a stop left open, as last pushed.
// A signature job may only start on a known store.
function automatic bit hosts_sign_again(int unsigned mem, output word64_t word);
  for (int unsigned c = 0; c < SIGNATURE_CHUNKS; c++) begin
    if (!env.sig_pushed.uncertain[mem][c]) continue;
    word = signature_word(mem, c, env.sig_pushed.chunk[mem][c]);
    return 1;
  end
  word = key_word(mem, env.sig_pushed.key[mem]);
  return env.sig_pushed.uncertain[mem][KEY_CHUNK];
endfunction

// A RUN by memory, behind its expected signature now and then: the model's
// signature of the memory as it stands, the fault-free one or a wrong one
function automatic word64_t hosts_run(run_args_t args);
  setting_t    setting = env.run_setting(args);
  signature_t  value;
  int unsigned kind = $urandom_range(9);
  word64_t     word;
  if (!env.runs_in_signature(args, args.mem)) return run_word(args);
  if (hosts_sign_again(args.mem, word)) return word;
  if ($urandom_range(2) == 0) return run_word(args);
  if (kind < 5) value = env.predict_signature(args.mem, setting);
  else if (kind < 8) value = env.predict_signature(args.mem, setting, 1);
  else value = env.predict_signature(args.mem, setting) ^ (signature_t'(1) << $urandom_range(mem_width(args.mem) - 1));
  for (int unsigned c = 0; c < SIGNATURE_CHUNKS; c++)
    hosts_queued.push_back(signature_word(args.mem, c, signature_chunk(value, c)));
  hosts_queued.push_back(key_word(args.mem, setting));
  hosts_queued.push_back(run_word(args));
  return hosts_queued.pop_front();
endfunction

// One SIGNATURE word on its own: random chunk bits or a key
function automatic word64_t hosts_signature_word();
  int unsigned  mem = $urandom_range(NUM_MEMS - 1);
  int unsigned  chunk = $urandom_range(SIGNATURE_CHUNKS);
  logic [191:0] wide = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  if (chunk < SIGNATURE_CHUNKS)
    return signature_word(mem, chunk, signature_chunk(wide[SIGNATURE_W-1:0], chunk));
  return key_word(mem, setting_of($urandom_range(1), 0, 1 + $urandom_range(every_background() - 1)));
endfunction

function automatic word64_t hosts_word(bit allow_abort);
  int unsigned pick;
  word64_t word;
  word64_t again;

  // Words queued behind an expected signature go first, and a stop since
  // then has its chunks written again ahead of the RUN
  if (hosts_queued.size() > 0) begin
    word = hosts_queued.pop_front();
    if (hosts_signature_run(word) && hosts_sign_again(int'(word[CF_MEM_LSB+:7]), again)) begin
      hosts_queued.push_front(word);
      word = again;
    end
    if (word[63:60] == OP_SIGNATURE) hosts_signatures++;
    else if (word[1]) hosts_misr_runs++;
    return word;
  end

  // No ABORT while the JTAG host shifts in a signature RUN drawn on the
  // expected signatures as they stand
  if (hosts_scan_signature) allow_abort = 0;
  pick = $urandom_range(99);
  if (pick < 36) begin
    int unsigned mem = $urandom_range(NUM_MEMS - 1);
    int unsigned alg = ($urandom_range(3) == 0) ? 1 : 0;
    int unsigned bg = $urandom_range(NUM_BG - 1);
    int unsigned wait_length = (alg == 1) ? 50 + $urandom_range(1500) : 0;
    run_args_t   args;

    // Keep the two largest memories short
    if (mem_words(mem) > 2048 && $urandom_range(2) != 0) mem = 5 + $urandom_range(1) * 9;
    args = run_mem(mem, alg, 0, 1 << bg, 0, wait_length);
    args.misr = ($urandom_range(3) == 0);
    word = hosts_run(args);
    if (word[63:60] == OP_SIGNATURE) hosts_signatures++;
    else if (word[1]) hosts_misr_runs++;
    return word;
  end
  if (pick < 40) begin
    hosts_signatures++;
    return hosts_signature_word();
  end
  if (pick < 60) return op_word(OP_STATUS);
  if (pick < 75) return diag_word($urandom_range(NUM_MEMS - 1));
  if (pick < 99 || !allow_abort) begin
    // Words that complete with INVALID, some of them queued as STATUS or ABORT with a stray bit
    case ($urandom_range(6))
      0: word = {4'h0, 60'($urandom()) << $urandom_range(40)};
      1: word = {4'($urandom_range(11, 15)), 28'($urandom()), 32'($urandom())};
      2: begin
        word = op_word(OP_STATUS);
        word[$urandom_range(59)] = 1'b1;
      end
      3: begin
        word = op_word(OP_ABORT);
        word[$urandom_range(59)] = 1'b1;
      end
      4: word = diag_word(NUM_MEMS + $urandom_range(127 - NUM_MEMS));
      5: begin
        // A SIGNATURE key of alg 2, or a chunk index above the chunks of the build
        word = key_word($urandom_range(NUM_MEMS - 1), setting_of(2, 0, 1));
        if (SIGNATURE_CHUNKS < 3 && $urandom_range(1) == 0)
          word = signature_word($urandom_range(NUM_MEMS - 1), 2, 48'($urandom()));
      end
      default: begin
        word = run_word(run_mem($urandom_range(NUM_MEMS - 1), 0, 0, 1));
        word[0] = 1'b1;
        word[1] = 1'($urandom_range(1));
      end
    endcase
    return word;
  end
  return op_word(OP_ABORT);
endfunction

function automatic bit hosts_bypass(word64_t word);
  return word == op_word(OP_STATUS) || word == op_word(OP_ABORT);
endfunction

// ---------------------------------------------------------------------------
// Queue level bounds
// ---------------------------------------------------------------------------

// Upper bound: every command whose completion is not yet read. Lower bound:
// the commands behind a RUN whose memory is in test mode, which cannot have
// left the queue, counting only those pushed before the given cycle.
function automatic void hosts_level(cmd_rec self, longint unsigned limit, output int unsigned lo,
                                    output int unsigned hi, output int running);
  lo = 0;
  hi = 0;
  running = -1;
  foreach (env.cmd_q[i]) begin
    if (env.cmd_q[i] == self || env.cmd_q[i].is_abort) continue;
    hi++;
  end
  foreach (env.cmd_q[i]) begin
    run_rec run = env.cmd_q[i].run;
    if (run == null || run.aborted || env.cmd_q[i].killed || !run.args.by_mem) continue;
    if (env.agents[run.args.mem].busy && env.agents[run.args.mem].run == run) begin
      running = i;
      break;
    end
  end
  if (running < 0) return;
  for (int i = running + 1; i < env.cmd_q.size(); i++) begin
    if (env.cmd_q[i] == self || env.cmd_q[i].is_abort) continue;
    if (env.cmd_q[i].push_cycle < limit) lo++;
  end
endfunction

// Forget a command that the DUT refused. A refused SIGNATURE is the last
// word pushed, so the expected signatures go back to where they stood.
function automatic void hosts_drop(cmd_rec cmd);
  if (cmd.opcode == OP_SIGNATURE && hosts_sig_saved != null) env.sig_pushed = hosts_sig_saved;
  foreach (env.cmd_q[i]) if (env.cmd_q[i] == cmd) begin
    env.cmd_q.delete(i);
    break;
  end
  if (cmd.run != null) foreach (env.runs[i]) if (env.runs[i] == cmd.run) begin
    env.runs.delete(i);
    break;
  end
endfunction

function automatic void hosts_overflow_set(realtime at);
  hosts_ovf         = 1;
  hosts_ovf_change  = at;
  hosts_ovf_cleared = 0;
endfunction

function automatic void hosts_overflow_clear();
  hosts_ovf         = 0;
  hosts_ovf_change  = $realtime;
  hosts_ovf_cleared = 1;
endfunction

// The clk side value is settled 40 ns after its last change
function automatic bit hosts_ovf_known(realtime at);
  return !hosts_unresolved && at > hosts_ovf_change + 40.0;
endfunction

// ---------------------------------------------------------------------------
// Records
// ---------------------------------------------------------------------------

function automatic void hosts_take(word64_t rec, realtime at, bit by_jtag);
  hosts_take_t entry;
  int index;
  entry.at      = at;
  entry.rec     = rec;
  entry.by_jtag = by_jtag;
  index = hosts_taken.size();
  while (index > 0 && hosts_taken[index-1].at > at) index--;
  hosts_taken.insert(index, entry);
  if (by_jtag) hosts_jtag_records++;
  else hosts_apb_records++;
endfunction

function automatic void hosts_consume(word64_t rec);
  if (rec_kind(rec) == REC_COMPLETION && rec_opcode(rec) == OP_STATUS && rec_code(rec) == RC_OK &&
      env.status_pending == 0 && hosts_status_optional > 0) begin
    hosts_status_optional--;
    env.records++;
    env.check_status_word(rec[51:20], "STATUS record of a push cut by trst_n");
    tb_note("random_hosts: the STATUS push cut by trst_n was taken");
    return;
  end
  env.consume(rec);
endfunction

// Hand records to the model in FIFO order, up to the oldest capture whose
// record has not been shifted out yet
task automatic hosts_release();
  forever begin
    @(negedge clk);
    if (hosts_unresolved) continue;
    while (hosts_taken.size() > 0 &&
           (hosts_open_takes.size() == 0 || hosts_taken[0].at < hosts_open_takes[0])) begin
      hosts_consume(hosts_taken[0].rec);
      void'(hosts_taken.pop_front());
    end
  end
endtask

// ---------------------------------------------------------------------------
// TAP
// ---------------------------------------------------------------------------

function automatic realtime hosts_half();
  return env.jtag.half_period;
endfunction

// One TCK cycle. The TAP monitor below keeps the books, so that this task
// stays small: Verilator inlines it at every call.
task automatic hosts_tick(bit tms, bit tdi, output logic tdo);
  env.jtag.tick(tms, tdi, tdo);
endtask

// TAP monitor: captures, pushes and resets at every rising TCK edge, and the
// next edge announced when it captures RESULT or pushes
tap_state_e      hosts_tap = TAP_RESET;
logic [IR_W-1:0] hosts_ir_shift;
bit              hosts_watch = 0;

always @(posedge jtag.tck) if (hosts_watch) hosts_edge();

task automatic hosts_edge();
  tap_state_e from = hosts_tap;
  tap_state_e to;
  realtime    rise = $realtime;
  realtime    period = 2 * env.jtag.half_period;
  hosts_tcks++;
  hosts_rises.push_back(rise);
  if (hosts_rises.size() > 16) void'(hosts_rises.pop_front());
  if (jtag.trst_n === 1'b0) begin
    hosts_tap = TAP_RESET;
    hosts_tap_reset(1);
    return;
  end
  to = tap_next(from, jtag.tms);
  if (from == TAP_IDLE) hosts_idle_after_push++;

  // Capture-DR is left at this edge
  if (from == TAP_CAPTURE_DR) begin
    hosts_dr      = '0;
    hosts_dr_bits = 0;
    if (hosts_ir == IR_RESULT) begin
      hosts_open_takes.push_back(rise);
      hosts_last_capture = rise;
      hosts_capture_due  = 0;
    end
    if (hosts_ir == IR_CMD) begin
      hosts_cap_idle    = hosts_idle_after_push;
      hosts_cap_at      = rise;
      hosts_cap_rise12  = hosts_rises.size() > 12 ? hosts_rises[$-12] : 0;
      hosts_cap_push    = hosts_push_state;
      hosts_cap_cleared = hosts_ovf_cleared;
    end
  end
  if (from == TAP_SHIFT_DR) begin
    hosts_dr = {1'(jtag.tdi), hosts_dr[63:1]};
    hosts_dr_bits++;
  end
  if (from == TAP_CAPTURE_IR) hosts_ir_shift = 4'b0101;
  if (from == TAP_SHIFT_IR) hosts_ir_shift = {1'(jtag.tdi), hosts_ir_shift[IR_W-1:1]};
  if (to == TAP_UPDATE_IR) hosts_ir = hosts_ir_shift;

  // Update-DR of CMD is left at this edge: the push
  if (from == TAP_UPDATE_DR && hosts_ir == IR_CMD) begin
    if (hosts_dr_bits != 64) tb_error($sformatf("testbench pushed a scan of %0d bits", hosts_dr_bits));
    hosts_push_due = 0;
    hosts_jtag_push(hosts_dr, rise);
  end
  if (to == TAP_RESET && from != TAP_RESET) hosts_tap_reset(0);

  // Announce the next edge
  if (to == TAP_CAPTURE_DR && hosts_ir == IR_RESULT) hosts_capture_due = rise + period;
  if (to == TAP_UPDATE_DR && hosts_ir == IR_CMD) begin
    hosts_push_due  = rise + period;
    hosts_push_word = hosts_dr;
  end
  hosts_tap = to;
endtask

task automatic hosts_tap_reset(bit by_trst);
  if (!(by_trst && hosts_after_trst && hosts_ir == IR_IDCODE)) hosts_tap_resets++;
  hosts_ir         = IR_IDCODE;
  hosts_push_state = PUSH_NONE;
  hosts_overflow_clear();
  if (by_trst) begin
    // The slot and a record still crossing are lost
    if (hosts_open_takes.size() != 0)
      tb_note($sformatf("random_hosts: %0d JTAG captures dropped by trst_n", hosts_open_takes.size()));
    hosts_open_takes.delete();
    hosts_after_trst = 1;
  end
endtask

// The push at the edge that leaves Update-DR
task automatic hosts_jtag_push(word64_t word, realtime at);
  cmd_rec      cmd;
  int unsigned lo;
  int unsigned hi;
  int          running;
  run_rec      held_run;
  longint unsigned push_edge = cycle;
  hosts_jtag_pushes++;
  hosts_last_push       = at;
  hosts_push_word       = word;
  hosts_push_tck        = hosts_tcks;
  hosts_idle_after_push = 0;
  if (hosts_push_optional) begin
    hosts_push_optional = 0;
    hosts_status_optional++;
    hosts_push_state = PUSH_ACCEPTED;
    return;
  end
  if (hosts_bypass(word)) begin
    void'(env.expect_command(word));
    hosts_push_state = PUSH_ACCEPTED;
    return;
  end
  if (word[63:60] == OP_SIGNATURE) hosts_sig_saved = env.sig_pushed.copy();
  hosts_level(null, push_edge, lo, hi, running);
  held_run = (running >= 0) ? env.cmd_q[running].run : null;
  cmd = env.expect_command(word);
  if (hi < CMD_DEPTH) begin
    hosts_push_state = PUSH_ACCEPTED;
    return;
  end

  // Near a full queue: decide once the push has crossed
  hosts_push_state = PUSH_OPEN;
  hosts_open_cmd   = cmd;
  hosts_open_at    = at;
  hosts_unresolved = 1;
  fork
    begin
      int unsigned lo_late;
      int unsigned hi_late;
      int          running_late;
      cmd_rec      held = cmd;
      run_rec      earlier = held_run;
      wait_cycles(20);
      hosts_level(held, push_edge - 2, lo_late, hi_late, running_late);
      if (earlier != null && running_late >= 0 && env.cmd_q[running_late].run == earlier &&
          lo_late >= CMD_DEPTH && hosts_open_cmd == held)
        hosts_resolve(0);
    end
  join_none
endtask

// Settle the open push: accepted or refused
function automatic void hosts_resolve(bit accepted);
  if (hosts_open_cmd == null) return;
  if (accepted) begin
    hosts_push_state = PUSH_ACCEPTED;
  end else begin
    hosts_push_state = PUSH_REFUSED;
    hosts_jtag_refused++;
    hosts_drop(hosts_open_cmd);
    hosts_overflow_set(hosts_open_at);
  end
  hosts_open_cmd   = null;
  hosts_unresolved = 0;
endfunction

// Go to Select-DR-Scan from wherever the host stands between scans
task automatic hosts_to_select();
  logic tdo;
  case (env.jtag.state)
    TAP_SELECT_DR: ;
    TAP_RESET: begin
      hosts_tick(1'b0, 1'b0, tdo);
      hosts_tick(1'b1, 1'b0, tdo);
    end
    default: hosts_tick(1'b1, 1'b0, tdo);
  endcase
  if (env.jtag.state != TAP_SELECT_DR) tb_error("testbench lost the TAP state");
endtask

// Leave Update-DR or Update-IR: to Run-Test/Idle for a while, or straight on
task automatic hosts_leave(int unsigned idle);
  logic tdo;
  if (idle == 0) return;
  repeat (idle) hosts_tick(1'b0, 1'b0, tdo);
endtask

// Shift n bits from the Shift state, with random trips through Pause
task automatic hosts_shift(int unsigned bits, logic [127:0] data, output logic [127:0] out);
  logic tdo;
  out = '0;
  for (int unsigned i = 0; i < bits; i++) begin
    bit last = (i == bits - 1);
    bit detour = !last && $urandom_range(40) == 0;
    hosts_tick(last || detour, data[i], tdo);
    out[i] = tdo;
    if ($isunknown(tdo)) tb_error($sformatf("TDO unknown at bit %0d of a scan", i));
    if (detour) begin
      repeat ($urandom_range(5)) hosts_tick(1'b0, 1'b0, tdo);
      hosts_tick(1'b0, 1'b0, tdo);
      hosts_tick(1'b1, 1'b0, tdo);
      hosts_tick(1'b0, 1'b0, tdo);
    end
  end

  // Exit1 to Update, sometimes through Pause
  if ($urandom_range(5) == 0) begin
    hosts_tick(1'b0, 1'b0, tdo);
    repeat ($urandom_range(3)) hosts_tick(1'b0, 1'b0, tdo);
    hosts_tick(1'b1, 1'b0, tdo);
  end
  hosts_tick(1'b1, 1'b0, tdo);
endtask

// IR scan of n bits whose last four load the code
task automatic hosts_ir_scan(logic [IR_W-1:0] code);
  logic        tdo;
  int unsigned bits = IR_W + (($urandom_range(3) == 0) ? $urandom_range(4) : 0);
  logic [127:0] data = 128'($urandom());
  logic [127:0] out;
  data[bits-IR_W+:IR_W] = code;
  hosts_to_select();
  hosts_tick(1'b1, 1'b0, tdo);
  hosts_tick(1'b0, 1'b0, tdo);
  hosts_tick(1'b0, 1'b0, tdo);
  hosts_shift(bits, data, out);
  if (out[3:0] !== 4'b0101) tb_error($sformatf("IR capture 0b%04b, expected 0b0101", out[3:0]));
  for (int unsigned i = IR_W; i < bits; i++)
    if (out[i] !== data[i-IR_W]) tb_error($sformatf("IR scan bit %0d out %b, expected %b", i, out[i], data[i-IR_W]));
  if (hosts_ir != code) tb_error("testbench lost the instruction");
endtask

// DR scan of the selected register, ending in Update-DR
task automatic hosts_dr_scan(int unsigned bits, logic [127:0] data, output logic [127:0] out);
  logic tdo;
  hosts_to_select();
  hosts_tick(1'b0, 1'b0, tdo);
  hosts_tick(1'b0, 1'b0, tdo);
  hosts_shift(bits, data, out);
endtask

function automatic int unsigned hosts_dr_length(logic [IR_W-1:0] code);
  case (code)
    IR_IDCODE: return 32;
    IR_CMD, IR_RESULT, IR_STATUS: return 64;
    default: return 1;
  endcase
endfunction

// Bits past the register come out as they went in, delayed by its length
task automatic hosts_check_through(logic [127:0] data, logic [127:0] out, int unsigned bits,
                                   int unsigned length, string what);
  for (int unsigned i = length; i < bits; i++)
    if (out[i] !== data[i-length]) begin
      tb_error($sformatf("%s: bit %0d shifted out %b, expected %b", what, i, out[i], data[i-length]));
      break;
    end
endtask

// ---------------------------------------------------------------------------
// JTAG operations
// ---------------------------------------------------------------------------

task automatic hosts_select(logic [IR_W-1:0] code);
  if (hosts_ir != code || $urandom_range(15) == 0) begin
    hosts_ir_scan(code);
    hosts_leave($urandom_range(3));
  end
endtask

// Check the push flags captured with a scan of CMD
task automatic hosts_check_flags(logic [2:0] flags);
  bit settled = hosts_cap_idle >= 2;
  bit ovf_known = hosts_cap_rise12 != 0 && hosts_cap_rise12 > hosts_ovf_change + 40.0;
  case (hosts_cap_push)
    PUSH_OPEN: begin
      if (flags[2]) begin
        if (settled) tb_error($sformatf("push flags %b after two TCK cycles in Run-Test/Idle", flags));
        if (flags[0]) tb_error($sformatf("push flags %b: accepted while still crossing", flags));
      end else begin
        hosts_resolve(flags[0]);
        hosts_either++;
        hosts_cap_push = hosts_push_state;
        ovf_known = 0;
      end
    end
    PUSH_ACCEPTED, PUSH_REFUSED: begin
      bit accepted = (hosts_cap_push == PUSH_ACCEPTED);
      if (settled && flags[2]) tb_error($sformatf("push flags %b after two TCK cycles in Run-Test/Idle", flags));
      if (flags[2] && flags[0]) tb_error($sformatf("push flags %b: accepted while still crossing", flags));
      if (!flags[2] && flags[0] != accepted)
        tb_error($sformatf("push flags %b, the last push was %s", flags, accepted ? "accepted" : "refused"));
    end
    default: ;
  endcase
  if (ovf_known && flags[1] != hosts_ovf)
    tb_error($sformatf("push flags %b: jtag_overflow %0d expected", flags, hosts_ovf));
  if (hosts_cap_push == PUSH_REFUSED && !hosts_cap_cleared && !flags[2] && !flags[1])
    tb_error($sformatf("push flags %b report a refusal without jtag_overflow", flags));
endtask

// Push one word, reading the flags of the previous push
task automatic hosts_jtag_command(word64_t word, int unsigned idle);
  logic [127:0] out;
  logic tdo;
  if (env.jtag.state == TAP_UPDATE_DR && hosts_ir == IR_CMD) hosts_leave(1);
  hosts_select(IR_CMD);
  hosts_leave(idle);

  // Two TCK cycles in Run-Test/Idle settle the flags of an open push
  if (hosts_unresolved && env.jtag.state != TAP_SELECT_DR)
    while (hosts_idle_after_push < 2) hosts_tick(1'b0, 1'b0, tdo);
  hosts_dr_scan(64, 128'(word), out);
  hosts_check_flags(out[2:0]);
  if (out[63:3] !== '0) tb_error($sformatf("CMD captured 0x%016h", out[63:0]));
endtask

task automatic hosts_jtag_result();
  logic [127:0] out;
  int unsigned bits = 64 + (($urandom_range(7) == 0) ? $urandom_range(8) : 0);
  logic [127:0] data = {$urandom(), $urandom(), $urandom(), $urandom()};
  realtime taken_at;
  hosts_select(IR_RESULT);
  hosts_leave($urandom_range(4));
  taken_at = hosts_open_takes.size() > 0 ? hosts_open_takes[0] : 0;
  hosts_dr_scan(bits, data, out);
  hosts_check_through(data, out, bits, 64, "RESULT scan");
  if (hosts_open_takes.size() == 0) tb_error("testbench lost a capture of RESULT");
  if (hosts_open_takes.size() >= 2) begin
    void'(hosts_open_takes.pop_front());
    if (out[63:0] == '0) hosts_jtag_empty++;
    else hosts_take(out[63:0], taken_at, 1);
  end else begin
    // First capture since trst_n: nothing was in the slot
    if (out[63:0] !== '0)
      tb_error($sformatf("first RESULT capture after trst_n returned %s", rec_text(out[63:0])));
    hosts_after_trst = 0;
  end
endtask

task automatic hosts_jtag_status();
  logic [127:0] out;
  int unsigned bits = ($urandom_range(3) == 0) ? 1 + $urandom_range(80) : 64;
  logic [127:0] data = {$urandom(), $urandom(), $urandom(), $urandom()};
  hosts_select(IR_STATUS);
  hosts_leave($urandom_range(4));
  hosts_dr_scan(bits, data, out);
  hosts_check_through(data, out, bits, 64, "STATUS scan");
  if (bits >= 32) begin
    status_word_t status = status_of(out[31:0]);
    env.check_status_word(out[31:0], "JTAG status register");
    if (status.cmd_level > CMD_DEPTH) tb_error($sformatf("JTAG status: cmd_level %0d", status.cmd_level));
  end
  hosts_leave($urandom_range(3));
endtask

task automatic hosts_jtag_other();
  logic [127:0] out;
  logic [127:0] data = {$urandom(), $urandom(), $urandom(), $urandom()};
  logic [IR_W-1:0] code;
  int unsigned length;
  int unsigned bits;
  case ($urandom_range(3))
    0: code = IR_IDCODE;
    1: code = IR_BYPASS;
    default: begin
      code = 4'($urandom_range(15));
      if (code inside {IR_CMD, IR_RESULT}) code = IR_STATUS;
    end
  endcase
  length = hosts_dr_length(code);
  bits = 1 + $urandom_range(length + 8);
  hosts_select(code);
  hosts_leave($urandom_range(4));
  hosts_dr_scan(bits, data, out);
  if (code == IR_IDCODE) begin
    for (int unsigned i = 0; i < 32 && i < bits; i++)
      if (out[i] !== IDCODE_VALUE[i]) begin
        tb_error($sformatf("IDCODE bit %0d is %b", i, out[i]));
        break;
      end
  end else if (length == 1 && out[0] !== 1'b0) begin
    tb_error($sformatf("instruction 0x%0h captured %b, BYPASS captures 0", code, out[0]));
  end
  hosts_check_through(data, out, bits, length, $sformatf("DR scan of instruction 0x%0h", code));
  hosts_leave($urandom_range(5));
endtask

// Five or more TCKs with TMS high, from Run-Test/Idle or from inside an IR scan
task automatic hosts_tms_reset();
  logic tdo;
  if (env.jtag.state == TAP_UPDATE_DR && hosts_ir == IR_CMD) hosts_leave(1);
  if (hosts_tcks - hosts_push_tck < 12) hosts_leave(12);
  if (hosts_unresolved) return;
  if ($urandom_range(1) == 0 && env.jtag.state inside {TAP_IDLE, TAP_UPDATE_DR, TAP_UPDATE_IR}) begin
    hosts_to_select();
    hosts_tick(1'b1, 1'b0, tdo);
    hosts_tick(1'b0, 1'b0, tdo);
    hosts_tick(1'b0, 1'b0, tdo);
    repeat ($urandom_range(3)) hosts_tick(1'b0, 1'($urandom_range(1)), tdo);
  end
  repeat (5 + $urandom_range(3)) hosts_tick(1'b1, 1'b0, tdo);
  if (env.jtag.state != TAP_RESET) tb_error("testbench did not reach Test-Logic-Reset");
  hosts_leave(1 + $urandom_range(3));
endtask

task automatic hosts_set_tck();
  real choices[8] = '{50.0, 47.0, 40.0, 33.3, 25.0, 16.0, 10.0, 5.0};
  hosts_mhz = choices[$urandom_range(7)];
  if ($urandom_range(1) == 0) hosts_mhz = 50.0;
  env.jtag.set_mhz(hosts_mhz);
endtask

// One JTAG access after trst_n rises, with no TCK cycle between
task automatic hosts_after_reset();
  logic [127:0] out;
  logic [31:0] code;
  case ($urandom_range(3))
    0: begin
      hosts_dr_scan(32, 128'(0), out);
      if (out[31:0] !== IDCODE_VALUE) tb_error($sformatf("IDCODE 0x%08h right after trst_n", out[31:0]));
    end
    1: hosts_jtag_result();
    2: hosts_jtag_status();
    default: hosts_jtag_command(op_word(OP_STATUS), 2);
  endcase
endtask

// Pulse trst_n for two to four TCKs, then start an access
task automatic hosts_trst(string where);
  logic tdo;
  int unsigned low = 2 + $urandom_range(2);
  tb_note($sformatf("random_hosts: trst_n for %0d TCK cycles %s", low, where));
  jtag.trst_n = 1'b0;
  repeat (low) hosts_tick(1'($urandom_range(1)), 1'b0, tdo);
  jtag.trst_n = 1'b1;
  hosts_after_reset();
endtask

// No record can be in the slot once every record due before the RUN in test
// mode at the head of the queue has been seen
function automatic bit hosts_slot_clear();
  run_rec run;
  if (env.cmd_q.size() == 0 || env.status_pending != 0 || env.aborts_pending != 0) return 0;
  if (hosts_taken.size() != 0 || hosts_unresolved || hosts_status_optional != 0) return 0;
  run = env.cmd_q[0].run;
  if (run == null || run.aborted || !run.args.by_mem) return 0;
  return env.agents[run.args.mem].busy && env.agents[run.args.mem].run == run;
endfunction

// The given RUN word is still to be pushed, or queued and not yet ended on its memory
function automatic bit hosts_run_pending(word64_t word);
  if (hosts_push_due != 0 && hosts_push_word == word) return 1;
  foreach (env.cmd_q[i]) begin
    run_rec run = env.cmd_q[i].run;
    if (env.cmd_q[i].word != word || run == null || run.aborted || env.cmd_q[i].killed) continue;
    if (!run.finished[run.args.mem]) return 1;
  end
  return 0;
endfunction

// trst_n while traffic runs and a STATUS push is still crossing
task automatic hosts_mid_trst();
  longint unsigned start = cycle;
  logic tdo;
  int unsigned delay = $urandom_range(5);
  word64_t run = run_word(run_mem(8, 0, 0, 1));
  hosts_mid_phase = 1;
  hosts_set_tck();
  hosts_jtag_command(run, 2);

  // Push the RUN again when the full queue refused it or it ended before the
  // readers caught up, because the pulse needs a RUN in test mode
  while (!hosts_slot_clear() && cycle - start < 400_000) begin
    if (hosts_unresolved) begin
      hosts_jtag_command(op_word(OP_STATUS), 2);
    end else if (!hosts_run_pending(run)) begin
      tb_note("random_hosts: the RUN for trst_n was refused or has ended, pushing it again");
      hosts_jtag_command(run, 2);
    end else begin
      hosts_jtag_result();
    end
  end
  if (!hosts_slot_clear()) begin
    tb_error("testbench found no RUN in test mode at the head of the queue for trst_n");
    hosts_mid_phase = 0;
    return;
  end
  hosts_jtag_command(op_word(OP_STATUS), 0);
  hosts_push_optional = 1;
  while (env.jtag.state != TAP_IDLE) hosts_tick(1'b0, 1'b0, tdo);
  repeat (delay) hosts_tick(1'b0, 1'b0, tdo);
  hosts_trst($sformatf("in mid-traffic, %0d TCK cycles after a STATUS push", delay));
  hosts_mid_phase = 0;
endtask

task automatic hosts_jtag_host();
  hosts_jtag_busy = 1;
  while (cycle < hosts_stop_cycle) begin
    int unsigned pick = $urandom_range(99);
    if (hosts_unresolved) begin
      hosts_jtag_command(op_word(OP_STATUS), 2 + $urandom_range(3));
      continue;
    end
    if (hosts_tracing)
      tb_note($sformatf("random_hosts: JTAG step %0d at %0.1f MHz from state %s", pick, hosts_mhz,
                        env.jtag.state.name()));
    if (pick < 25) begin
      word64_t word = hosts_word(1);
      hosts_scan_signature = hosts_signature_run(word);
      hosts_jtag_command(word, $urandom_range(4));
      hosts_scan_signature = 0;
    end
    else if (pick < 60) hosts_jtag_result();
    else if (pick < 70) hosts_jtag_status();
    else if (pick < 80) hosts_jtag_other();
    else if (pick < 88) hosts_leave(1 + $urandom_range(30));
    else if (pick < 92) hosts_tms_reset();
    else if (pick < 96) hosts_set_tck();
    else begin
      // TCK held low for a while
      #($urandom_range(200) * 1ns);
    end
  end
  hosts_jtag_busy = 0;
endtask

// ---------------------------------------------------------------------------
// APB operations
// ---------------------------------------------------------------------------

// A read of RES_LO must end clear of a JTAG take
function automatic bit hosts_read_clear();
  realtime now = $realtime;
  if (hosts_capture_due != 0 && now + 4 * HostsClk > hosts_capture_due - 2.0) return 0;
  if (now < hosts_last_capture + 32.0) return 0;
  return 1;
endfunction

task automatic hosts_apb_record();
  logic [31:0] low;
  logic [31:0] high;
  bit          error;
  realtime     at;
  while (!hosts_read_clear()) @(posedge clk);
  env.apb.read(REG_RES_LO, low, error);
  at = $realtime;
  if (hosts_capture_due != 0 && at > hosts_capture_due - 2.0 ||
      at < hosts_last_capture + 32.0 && at > hosts_last_capture - 2.0)
    tb_error("testbench read RES_LO next to a capture of RESULT");
  if (error) begin
    if (low !== '0) tb_error($sformatf("RES_LO of an empty FIFO read 0x%08h", low));
    return;
  end
  env.apb.read(REG_RES_HI, high, error);
  if (error) begin
    tb_error("RES_HI answered pslverr right after RES_LO showed a record");
    return;
  end
  if ({high, low} == '0) tb_error("APB read an EMPTY record");
  else hosts_take({high, low}, at, 0);
endtask

task automatic hosts_apb_push();
  word64_t     word;
  bit          error;
  bit          error_lo;
  realtime     now = $realtime;
  bit          copy = 0;
  int unsigned lo;
  int unsigned hi;
  int          running;
  int unsigned lo_after;
  int unsigned hi_after;
  int          running_after;
  realtime     push_at;

  // Within the JTAG push's crossing the order is open, so push the same word
  if (hosts_push_due != 0 || now < hosts_last_push + 32.0) begin
    if (hosts_push_word == op_word(OP_ABORT)) return;
    word = hosts_push_word;
    copy = 1;
  end else begin
    word = hosts_word(!hosts_mid_phase);
    if (hosts_mid_phase && (word == op_word(OP_STATUS))) return;
  end
  if (hosts_mid_phase && word == op_word(OP_STATUS)) return;

  env.apb.write(REG_CMD_LO, word[31:0], error_lo);
  if (error_lo) tb_error("APB write of CMD_LO answered pslverr");
  hosts_cmd_lo = word[31:0];
  hosts_level(null, cycle - 20, lo, hi, running);
  env.apb.write(REG_CMD_HI, word[63:32], error);
  push_at = $realtime;
  hosts_level(null, cycle - 20, lo_after, hi_after, running_after);
  hosts_apb_pushes++;
  if (copy) hosts_copies++;
  if (!copy && (hosts_push_due != 0 && push_at > hosts_push_due - 4.0))
    tb_error("testbench pushed through APB next to a JTAG push");
  if (error) begin
    hosts_apb_refused++;
    if (hosts_bypass(word)) tb_error($sformatf("APB push of 0x%016h refused", word));
    else if (hi < CMD_DEPTH)
      tb_error($sformatf("APB push of 0x%016h refused with at most %0d commands queued", word, hi));
    return;
  end
  hosts_cmd_hi = word[63:32];
  if (!hosts_bypass(word) && running >= 0 && running_after >= 0 && lo_after >= CMD_DEPTH &&
      lo >= CMD_DEPTH)
    tb_error($sformatf("APB push of 0x%016h accepted with %0d commands queued behind a running RUN",
                       word, lo_after));
  void'(env.expect_command(word));
endtask

// IRQ_STATUS read, and irq compared over the cycles around it
task automatic hosts_apb_irq_status();
  logic [31:0] bits;
  logic [4:0]  enable = hosts_enable;
  realtime     stable = hosts_enable_change;
  int unsigned first;
  env.apb.read_ok(REG_IRQ_STATUS, bits);
  first = hosts_irq_seen.size();
  if (bits[31:5] !== '0) tb_error($sformatf("IRQ_STATUS 0x%08h sets unused bits", bits));
  if (bits[2]) tb_error($sformatf("IRQ_STATUS 0x%08h shows a fault", bits));
  if (bits[4] && !bits[0]) tb_error($sformatf("IRQ_STATUS 0x%08h: FIFO full without a result", bits));
  if (hosts_ovf_known($realtime) && bits[3] != hosts_ovf)
    tb_error($sformatf("IRQ_STATUS 0x%08h, jtag_overflow %0d expected", bits, hosts_ovf));

  // irq follows the bits one cycle later. When it held one value over the
  // whole read, that value is the OR of the enabled bits read.
  wait_cycles(4);
  if (hosts_enable_change == stable && $realtime > stable + 12 * HostsClk && hosts_irq_seen.size() >= 9) begin
    bit steady = 1;
    for (int i = 1; i < 9; i++)
      if (hosts_irq_seen[hosts_irq_seen.size()-1-i] != hosts_irq_seen[$]) steady = 0;
    if (steady) begin
      hosts_irq_checks++;
      if (hosts_irq_seen[$] != |(bits[4:0] & enable))
        tb_error($sformatf("irq %0d over the read of IRQ_STATUS 0x%02h with IRQ_ENABLE 0x%02h",
                           hosts_irq_seen[$], bits[4:0], enable));
    end
  end
endtask

task automatic hosts_apb_register();
  logic [31:0] data;
  bit          error;
  int unsigned pick = $urandom_range(13);
  case (pick)
    0: env.apb.expect_read(REG_ID, ID_VALUE);
    1: env.apb.expect_read(REG_BUILD, {4'(SPARE_COLS), 4'(SPARE_ROWS), 8'(MAX_WIDTH),
                                      8'(COLLARS_PER_GROUP), 8'(NUM_GROUPS)});
    2: env.apb.expect_read(REG_CMD_LO, hosts_cmd_lo);
    3: env.apb.expect_read(REG_CMD_HI, hosts_cmd_hi);
    4: env.apb.expect_read(REG_IRQ_ENABLE, 32'(hosts_enable));
    5: env.apb.expect_read(REG_BUDGET, 32'(env.budget_reg), 0, 32'hFF);
    6: env.apb.expect_read(REG_PAUSE, 32'(env.pause_reg), 0, 32'hFF_FFFF);
    7: env.apb.expect_read(REG_WATCHDOG, 32'(env.watchdog_reg), 0, 32'hFF_FFFF);
    8: env.apb.expect_read(REG_FAULT, 32'h0);
    9: begin
      int unsigned w = $urandom_range(NUM_MEMS / 8 - 1);
      env.apb.expect_read(REG_WEIGHT_BASE + 12'(4 * w), env.weight_word(w));
    end
    10: begin
      // A RESULT entry that no outstanding RUN will change
      int unsigned m = $urandom_range(NUM_MEMS - 1);
      bit settled = env.result_known[m];
      foreach (env.cmd_q[i]) if (env.cmd_q[i].run != null && env.cmd_q[i].run.selected[m]) settled = 0;
      foreach (env.runs[i]) if (env.runs[i].selected[m]) settled = 0;
      if (settled) begin
        logic [31:0] expected = {16'(env.result_fails[m]), 11'h0, env.result_overflow[m],
                                 4'(env.result_outcome[m])};
        env.apb.expect_read(REG_RESULT_BASE + 12'(4 * m), expected, 0,
                            env.result_full[m] ? 32'hFFFF_001F : 32'h0000_000F);
      end
    end
    11: begin
      logic [11:0] unmapped[6] = '{12'h044, 12'h0FC, 12'h240, 12'h480, 12'h802, 12'h019};
      env.apb.expect_read(unmapped[$urandom_range(5)], 32'h0, 1);
    end
    12: begin
      // A partial strobe or a read-only register refuses the write
      if ($urandom_range(1) == 0) env.apb.write(REG_CMD_LO, $urandom(), error, 4'($urandom_range(14)));
      else env.apb.write(REG_ID, $urandom(), error);
      if (!error) tb_error("APB write with a partial strobe or to ID was not refused");
    end
    default: begin
      status_word_t status;
      env.apb.read_ok(REG_STATUS, data);
      status = status_of(data);
      env.check_status_word(data, "STATUS register");
      if (status.cmd_level > CMD_DEPTH) tb_error($sformatf("STATUS: cmd_level %0d", status.cmd_level));
      if (hosts_ovf_known($realtime) && status.jtag_overflow != hosts_ovf)
        tb_error($sformatf("STATUS 0x%08h, jtag_overflow %0d expected", data, hosts_ovf));
    end
  endcase
endtask

task automatic hosts_apb_host();
  hosts_apb_busy = 1;
  while (cycle < hosts_stop_cycle) begin
    int unsigned pick = $urandom_range(99);
    int unsigned gap = ($urandom_range(3) == 0) ? $urandom_range(200) : $urandom_range(3);
    wait_cycles(gap);
    if (hosts_unresolved) continue;
    // Change how eagerly APB reads, so that JTAG gets its share of records
    if (cycle >= hosts_share_until) begin
      int unsigned shares[3] = '{0, 8, 38};
      hosts_read_share  = shares[$urandom_range(2)];
      hosts_share_until = cycle + 10_000 + $urandom_range(30_000);
    end
    if (pick < 8) hosts_apb_push();
    else if (pick < 50 && pick >= 50 - hosts_read_share) hosts_apb_record();
    else if (pick < 50) wait_cycles(1);
    else if (pick < 62) hosts_apb_irq_status();
    else if (pick < 68) begin
      hosts_enable        = 5'($urandom());
      hosts_enable_change = $realtime;
      env.apb.write_ok(REG_IRQ_ENABLE, {$urandom_range(1) ? 27'($urandom()) : 27'h0, hosts_enable});
      hosts_enable_change = $realtime;
    end else if (pick < 74) begin
      logic [31:0] clear = $urandom() & 32'h1F;
      env.apb.write_ok(REG_IRQ_STATUS, clear);
      if (clear[3]) hosts_overflow_clear();
    end else hosts_apb_register();
  end
  hosts_apb_busy = 0;
endtask

// irq sampled after every edge. With only the fault and overflow bits
// enabled, its value is known in every cycle.
task automatic hosts_irq_monitor();
  forever begin
    @(negedge clk);
    hosts_irq_seen.push_back(irq === 1'b1);
    if (hosts_irq_seen.size() > 32) void'(hosts_irq_seen.pop_front());
    if ($isunknown(irq)) tb_error("irq unknown");
    if (hosts_on && (hosts_enable & 5'b10011) == 0 && $realtime > hosts_enable_change + 4 * HostsClk &&
        hosts_ovf_known($realtime)) begin
      if (irq !== (hosts_enable[3] & hosts_ovf))
        tb_error($sformatf("irq %b with IRQ_ENABLE 0x%02h and jtag_overflow %0d", irq, hosts_enable,
                           hosts_ovf));
    end
  end
endtask

// ---------------------------------------------------------------------------
// Phases
// ---------------------------------------------------------------------------

task automatic hosts_progress();
  forever begin
    wait_cycles(50_000);
    tb_note($sformatf("random_hosts: %0d APB pushes (%0d refused, %0d copies of a JTAG word), %0d JTAG pushes (%0d refused, %0d read from the flags), records %0d by APB and %0d by JTAG, %0d checked, %0d commands outstanding",
                      hosts_apb_pushes, hosts_apb_refused, hosts_copies, hosts_jtag_pushes,
                      hosts_jtag_refused, hosts_either, hosts_apb_records, hosts_jtag_records,
                      env.records, env.cmd_q.size()));
  end
endtask

// Both hosts at once until the given cycle
task automatic hosts_traffic(longint unsigned cycles, bit mid_trst);
  hosts_stop_cycle = cycle + cycles;
  hosts_on = 1;
  fork
    hosts_apb_host();
    begin
      if (mid_trst) begin
        hosts_jtag_busy = 1;
        wait_cycles(cycles / 3);
        hosts_mid_trst();
      end
      hosts_jtag_host();
    end
  join
  hosts_on = 0;
endtask

// Read until the model expects nothing and two JTAG captures in a row come back EMPTY
task automatic hosts_drain(string where);
  longint unsigned start = cycle;
  int unsigned empties = 0;
  hosts_set_tck();
  while (cycle - start < 2_000_000) begin
    longint unsigned empty_count = hosts_jtag_empty;
    if (hosts_unresolved) hosts_jtag_command(op_word(OP_STATUS), 2);
    hosts_jtag_result();
    empties = (hosts_jtag_empty != empty_count || hosts_after_trst) ? empties + 1 : 0;
    repeat (1 + $urandom_range(3)) hosts_apb_record();
    wait_cycles(200);
    if (empties >= 2 && env.cmd_q.size() == 0 && env.status_pending == 0 && hosts_taken.size() == 0)
      break;
  end
  if (env.cmd_q.size() != 0 || env.status_pending != 0)
    tb_error($sformatf("%s: %0d commands and %0d STATUS records still outstanding", where,
                       env.cmd_q.size(), env.status_pending));
  env.apb.expect_read(REG_RES_LO, 32'h0, 1);
  hosts_leave(12);
  tb_note($sformatf("random_hosts: drained %s at cycle %0d", where, cycle));
endtask

task automatic test_random_hosts();
  longint unsigned traffic_cycles = 120_000;
  void'($value$plusargs("hosts_cycles=%d", traffic_cycles));
  hosts_tracing = $test$plusargs("hosts_trace");
  hosts_share_until = 0;
  env.collector_on = 0;
  hosts_ir              = IR_IDCODE;
  hosts_push_state      = PUSH_NONE;
  hosts_open_cmd        = null;
  hosts_unresolved      = 0;
  hosts_ovf             = 0;
  hosts_ovf_change      = 0;
  hosts_ovf_cleared     = 1;
  hosts_capture_due     = 0;
  hosts_last_capture    = -1000.0;
  hosts_push_due        = 0;
  hosts_last_push       = -1000.0;
  hosts_push_word       = '0;
  hosts_cmd_lo          = '0;
  hosts_cmd_hi          = '0;
  hosts_enable          = '0;
  hosts_enable_change   = 0;
  hosts_after_trst      = 1;
  hosts_status_optional = 0;
  hosts_mid_phase       = 0;
  hosts_push_optional   = 0;
  hosts_scan_signature  = 0;
  hosts_sig_saved       = null;
  hosts_queued.delete();
  hosts_tcks            = 0;
  hosts_push_tck        = 0;
  hosts_idle_after_push = 0;
  hosts_tap             = env.jtag.state;
  hosts_watch           = 1;

  // Stuck bits in two small memories give DIAG entries and failing RUNs
  inject(5, stuck_at(3, 2, 1'b1));
  inject(14, stuck_at(pack_addr(14, 0, 7, 1), 5, 1'b0));
  traffic(10);
  fork
    hosts_release();
    hosts_irq_monitor();
    hosts_progress();
  join_none

  tb_note("random_hosts: trst_n while idle, then both hosts");
  hosts_set_tck();
  hosts_trst("while idle");
  hosts_traffic(traffic_cycles, 0);
  hosts_drain("after the first traffic phase");
  hosts_trst("while idle");
  hosts_drain("after trst_n");

  tb_note("random_hosts: both hosts with trst_n in mid-traffic");
  hosts_traffic(traffic_cycles, 1);
  hosts_drain("after the second traffic phase");
  hosts_trst("while idle");
  hosts_drain("after the last trst_n");

  traffic(0);
  wait_cycles(50);
  env.check_results();
  expect_idle_status("status register at the end");
  tb_note($sformatf("random_hosts: %0d APB pushes (%0d refused), %0d JTAG pushes (%0d refused), %0d records by APB, %0d by JTAG, %0d EMPTY, %0d TAP resets, %0d irq checks over a read, %0d SIGNATURE and %0d misr RUN words drawn",
                    hosts_apb_pushes, hosts_apb_refused, hosts_jtag_pushes, hosts_jtag_refused,
                    hosts_apb_records, hosts_jtag_records, hosts_jtag_empty, hosts_tap_resets,
                    hosts_irq_checks, hosts_signatures, hosts_misr_runs));
  finish("random_hosts");
endtask
