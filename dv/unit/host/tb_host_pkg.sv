// Host testbench environment

package tb_host_pkg;

  import nmb_cfg::*;
  import nmb_pkg::*;

  // Delays are in simulator units, read as picoseconds
  localparam int CLK_HALF = 938;
  localparam int TCK_PERIOD_MIN = 20_000;
  localparam longint TIMEOUT_CYCLES = 60_000_000;
  localparam int MAX_ERRORS = 20;

  // clk edges from an Update-DR until its push has certainly landed
  localparam longint LAND_WINDOW = 8;

  localparam logic [3:0] SRC_APB = 4'h1;
  localparam logic [3:0] SRC_JTAG = 4'h2;
  localparam logic [63:0] WORD_STATUS = {OP_STATUS, 60'd0};
  localparam logic [63:0] WORD_ABORT = {OP_ABORT, 60'd0};
  localparam logic [27:0] REC_MARK = 28'h5A5_A5A5;

  localparam int OUT_UNKNOWN = 0;
  localparam int OUT_ACCEPTED = 1;
  localparam int OUT_REFUSED = 2;

  localparam int IRQ_OVERFLOW = 3;

  typedef struct {
    logic [63:0] word;
    longint      land_lo;
    longint      land_hi;
    int          outcome;
    bit          uncertain;
    bit          never;
    int          epoch;
    int          pops;
    longint      pop_cycle;
    bit          killed;
  } cmd_info_t;

  typedef struct {
    longint land_lo;
    longint land_hi;
    int     epoch;
    bit     uncertain;
  } abort_info_t;

  typedef struct {
    longint push_cycle;
    int     epoch;
    int     delivered;
    bit     maybe_lost;
  } rec_info_t;

  // A word carries its number in both halves, so that it stays unique when
  // rst_n clears CMD_LO between the two APB writes
  function automatic logic [63:0] cmd_word_op(opcode_e opcode, logic [3:0] source, longint seq);
    return {opcode, source, 24'(seq), 32'(seq)};
  endfunction

  function automatic logic [63:0] cmd_word(logic [3:0] source, longint seq);
    return cmd_word_op(OP_RUN, source, seq);
  endfunction

  function automatic longint word_key(logic [63:0] word);
    return word[31:0] != '0 ? longint'(word[31:0]) : -longint'(word[55:32]);
  endfunction

  function automatic logic [63:0] rec_word(longint seq, bit completion);
    rec_kind_e kind;
    kind = completion ? REC_COMPLETION : REC_DIAG_ENTRY;
    return {kind, 28'(seq) ^ REC_MARK, 32'(seq)};
  endfunction

  function automatic bit cfg_readable(logic [PADDR_W-1:0] addr);
    return (addr >= REG_BUDGET && addr <= REG_FUSE_RETRY && addr[1:0] == 2'b00)
        || (addr >= REG_WEIGHT_BASE && addr < REG_WEIGHT_BASE + 12'(NUM_MEMS / 2))
        || (addr >= REG_RESULT_BASE && addr < REG_RESULT_BASE + 12'(NUM_MEMS * 4));
  endfunction

  function automatic bit cfg_writable(logic [PADDR_W-1:0] addr, logic [31:0] data);
    if (addr >= REG_RESULT_BASE) return 1'b0;
    if (addr >= REG_WEIGHT_BASE && addr < REG_WEIGHT_BASE + 12'(NUM_MEMS / 2)) begin
      for (int j = 0; j < 8; j++) begin
        if (data[4*j+:4] == 4'd0) return 1'b0;
      end
    end
    return cfg_readable(addr);
  endfunction

  function automatic logic [31:0] build_value();
    return {4'(SPARE_COLS), 4'(SPARE_ROWS), 8'(MAX_WIDTH), 8'(COLLARS_PER_GROUP), 8'(NUM_GROUPS)};
  endfunction

  class host_env;

    virtual tb_host_if vif;
    virtual nmb_cmd_if sched;
    virtual nmb_reg_if regs;

    cmd_info_t cmds[longint];
    abort_info_t aborts[$];
    rec_info_t recs[longint];

    int errors;
    int epoch;
    longint reset_fall;
    longint reset_rise;
    longint cmd_next_seq;
    longint rec_next_seq;
    longint apb_last_rec;
    longint jtag_last_rec;
    int abort_pulses;
    int status_pulses;
    int abort_expected;
    int status_expected;
    int cfg_writes;
    int cfg_reads;
    int collisions;
    int records_taken;
    int fetches_empty;
    int stale_cmd;
    int stale_res;
    int trst_events;
    int pops_total;

    // Scheduler stand-in controls, res_force_kind 1 for completions only, 2 for none
    int pop_percent;
    int res_percent;
    int res_budget;
    int res_force_kind;

    // Traffic processes
    bit stop_traffic;
    bit apb_busy;

    // Expected host register state
    logic [31:0] cmd_lo_model;
    logic [31:0] cmd_hi_model;

    // JTAG host state
    int tck_half;
    int trst_countdown;
    bit op_aborted;
    bit tap_in_reset;
    logic [3:0] jtag_ir;
    longint tck_edge_cycle;
    longint trst_cycle;
    bit jtag_prev_valid;
    longint jtag_prev_seq;
    longint jtag_prev_update;
    int jtag_prev_rti;
    bit tdo_en_seen;
    bit mark_update;
    bit step_is_update;
    event update_event;
    logic [63:0] update_word;
    bit update_pending;
    bit jtag_took;
    bit jtag_reading;
    bit trst_in_read;
    longint apb_level_seen;

    function new(virtual tb_host_if vif, virtual nmb_cmd_if sched, virtual nmb_reg_if regs);
      this.vif = vif;
      this.sched = sched;
      this.regs = regs;
      trst_countdown = -1;
      tck_half = TCK_PERIOD_MIN / 2;
    endfunction

    // -------------------------------------------------------------------------
    // Bookkeeping and the scheduler stand-in
    // -------------------------------------------------------------------------

    function void error(string text);
      errors++;
      $display("ERROR at cycle %0d: %s", vif.cycle, text);
      if (errors >= MAX_ERRORS) begin
        $fatal(1, "FAIL tb_host: %0d errors", errors);
      end
    endfunction

    function bit may_kill(cmd_info_t info, longint pop_cycle, output bit must);
      bit may;
      may  = 1'b0;
      must = 1'b0;
      foreach (aborts[i]) begin
        if (aborts[i].epoch != info.epoch) continue;
        if (info.land_lo < aborts[i].land_hi && aborts[i].land_lo < pop_cycle) may = 1'b1;
        if (!aborts[i].uncertain && info.land_hi < aborts[i].land_lo
            && aborts[i].land_hi < pop_cycle) begin
          must = 1'b1;
        end
      end
      return may;
    endfunction

    task on_pop(logic [63:0] word, logic killed);
      longint seq;
      bit must;
      bit may;
      seq = word_key(word);
      pops_total++;
      if (!cmds.exists(seq) || word != cmds[seq].word) begin
        error($sformatf("scheduler got a word that was never pushed: %016h", word));
        return;
      end
      cmds[seq].pops++;
      cmds[seq].pop_cycle = vif.cycle;
      cmds[seq].killed = killed;
      if (cmds[seq].pops > 1) begin
        error($sformatf("word %0d popped twice", seq));
      end
      if (cmds[seq].never || (cmds[seq].outcome == OUT_REFUSED && !cmds[seq].uncertain)) begin
        error($sformatf(
              "word %0d popped but it was %s", seq, cmds[seq].never ? "never pushed" : "refused"));
      end
      if (cmds[seq].epoch != epoch) begin
        error($sformatf("word %0d from before a reset popped after it", seq));
      end
      may = may_kill(cmds[seq], vif.cycle, must);
      if (must && !killed) error($sformatf("word %0d not killed by an earlier ABORT", seq));
      if (!may && killed) error($sformatf("word %0d killed without an ABORT before it", seq));

      // Words that certainly landed earlier must already be gone
      foreach (cmds[other]) begin
        if (other == seq || cmds[other].epoch != epoch || cmds[other].pops != 0) continue;
        if (cmds[other].never || cmds[other].uncertain || cmds[other].outcome != OUT_ACCEPTED)
          continue;
        if (cmds[other].land_hi < cmds[seq].land_lo) begin
          error($sformatf("word %0d popped ahead of word %0d that landed before it", seq, other));
        end
      end
    endtask

    task on_record(logic [63:0] record);
      longint seq;
      seq = longint'(record[31:0]);
      recs[seq] = '{push_cycle: vif.cycle, epoch: epoch, delivered: 0, maybe_lost: 1'b0};
    endtask

    // -------------------------------------------------------------------------
    // APB master
    // -------------------------------------------------------------------------

    // Run one transfer from the cycle after the current edge. done_cycle is the
    // edge at which it completed. Signals change one time unit after an edge,
    // because Verilator may reorder nonblocking writes to one signal from
    // different calls of a task.
    task apb_transfer(input bit write, input logic [PADDR_W-1:0] addr, input logic [31:0] wdata,
                      input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                      output int waits, output longint done_cycle);
      #1;
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = write;
      vif.paddr   = addr;
      vif.pwdata  = wdata;
      vif.pstrb   = write ? strb : 4'b0000;
      @(posedge vif.clk);
      #1 vif.penable = 1'b1;
      waits = -1;
      do begin
        @(posedge vif.clk);
        waits++;
        if (!vif.rst_n && vif.pready) error("pready high during rst_n");
      end while (!vif.pready);
      rdata          = vif.prdata;
      err            = vif.pslverr;
      done_cycle     = vif.cycle;
      apb_level_seen = longint'(sched.cmd_level);
      #1;
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
    endtask

    task apb_write(input logic [PADDR_W-1:0] addr, input logic [31:0] wdata, output bit err);
      logic [31:0] rdata;
      int waits;
      longint done;
      apb_transfer(1'b1, addr, wdata, 4'b1111, rdata, err, waits, done);
    endtask

    task apb_read(input logic [PADDR_W-1:0] addr, output logic [31:0] rdata, output bit err);
      int waits;
      longint done;
      apb_transfer(1'b0, addr, '0, 4'b0000, rdata, err, waits, done);
    endtask

    task expect_read(input logic [PADDR_W-1:0] addr, input logic [31:0] value, input bit exp_err,
                     input string what);
      logic [31:0] rdata;
      bit err;
      apb_read(addr, rdata, err);
      if (err !== exp_err || rdata !== value) begin
        error($sformatf(
              "%s: read %03h gave %08h err %0d, expected %08h err %0d",
              what,
              addr,
              rdata,
              err,
              value,
              exp_err
              ));
      end
    endtask

    task expect_write(input logic [PADDR_W-1:0] addr, input logic [31:0] value,
                      input logic [3:0] strb, input bit exp_err, input string what);
      logic [31:0] rdata;
      bit err;
      int waits;
      longint done;
      apb_transfer(1'b1, addr, value, strb, rdata, err, waits, done);
      if (err !== exp_err) begin
        error($sformatf("%s: write %03h err %0d, expected %0d", what, addr, err, exp_err));
      end
    endtask

    // Bounds on the queue level at an edge, from the words that may have landed
    function void queue_bounds(longint at, int in_epoch, output int low, output int high);
      low  = 0;
      high = 0;
      foreach (cmds[seq]) begin
        if (cmds[seq].epoch != in_epoch || cmds[seq].never) continue;
        if (cmds[seq].pops > 0 && cmds[seq].pop_cycle < at) continue;
        if (cmds[seq].land_lo >= at) continue;
        if (cmds[seq].outcome == OUT_REFUSED && !cmds[seq].uncertain) continue;
        high++;
        if (cmds[seq].land_hi >= at || cmds[seq].uncertain) continue;
        if (cmds[seq].outcome == OUT_ACCEPTED) low++;
      end
    endfunction

    // Push one word through CMD_LO, unless it holds the lower half already, and CMD_HI
    task apb_push(input logic [63:0] word, output bit err);
      apb_push_word(word, 1'b1, err);
    endtask

    task apb_push_word(input logic [63:0] word, input bit write_lo, output bit err);
      logic [31:0] rdata;
      bit lo_err;
      int waits;
      longint done;
      longint lo_done;
      int low;
      int high;
      longint seq;
      bit bypass;
      lo_done = vif.cycle;
      if (write_lo) begin
        apb_transfer(1'b1, REG_CMD_LO, word[31:0], 4'b1111, rdata, lo_err, waits, lo_done);
        if (lo_err) error("CMD_LO write refused");
        cmd_lo_model = word[31:0];
      end
      apb_transfer(1'b1, REG_CMD_HI, word[63:32], 4'b1111, rdata, err, waits, done);

      // rst_n between the two writes clears CMD_LO
      if (reset_fall > lo_done) word[31:0] = '0;
      bypass = word == WORD_ABORT || word == WORD_STATUS;
      if (waits != 0 && reset_rise < done - waits - 1) begin
        error($sformatf("CMD_HI write took %0d wait states", waits));
      end
      queue_bounds(done, epoch, low, high);
      if (apb_level_seen < low || apb_level_seen > high) begin
        error($sformatf("queue level %0d outside %0d to %0d", apb_level_seen, low, high));
      end
      if (bypass) begin
        if (err) error("APB ABORT or STATUS refused");
      end else if (high < CMD_DEPTH && err) begin
        error($sformatf("APB push refused with at most %0d words queued", high));
      end else if (low >= CMD_DEPTH && !err) begin
        error($sformatf("APB push accepted with at least %0d words queued", low));
      end
      if (!err) cmd_hi_model = word[63:32];
      if (word == WORD_ABORT) begin
        aborts.push_back('{land_lo: done, land_hi: done, epoch: epoch, uncertain: 1'b0});
        abort_expected++;
      end else if (word == WORD_STATUS) begin
        status_expected++;
      end else begin
        seq = word_key(word);
        cmds[seq] = '{
            word: word,
            land_lo: done,
            land_hi: done,
            outcome: err ? OUT_REFUSED : OUT_ACCEPTED,
            uncertain: 1'b0,
            never: 1'b0,
            epoch: epoch,
            pops: 0,
            pop_cycle: 0,
            killed: 1'b0
        };
      end
    endtask

    task apb_push_new(output longint seq, output bit err);
      seq = cmd_next_seq++;
      apb_push(cmd_word(SRC_APB, seq), err);
    endtask

    // Read one record through RES_LO and RES_HI, back to back
    task apb_pop_record(output bit got, output longint seq);
      logic [31:0] lo;
      logic [31:0] hi;
      bit err;
      int waits;
      int waiting;
      longint done;
      apb_transfer(1'b0, REG_RES_LO, '0, 4'b0000, lo, err, waits, done);
      got = !err;
      seq = 0;
      if (err) begin
        if (lo !== '0) error("RES_LO read of an empty FIFO returned data");

        // Skip the record that JTAG may have taken and not yet shifted out, and
        // the next one while a capture shifts
        waiting = 0;
        foreach (recs[s]) begin
          if (recs[s].delivered == 0 && !recs[s].maybe_lost && recs[s].push_cycle < done) begin
            waiting++;
            if (waiting > int'(jtag_took) + int'(jtag_reading)) begin
              error($sformatf("RES_LO read as empty with record %0d waiting", s));
              break;
            end
          end
        end
        return;
      end
      apb_read(REG_RES_HI, hi, err);
      if (reset_fall > done) begin
        // rst_n between the two reads: RES_HI took the oldest record after it
        if (!err) check_record({hi, 32'(hi[27:0] ^ REC_MARK)}, 1'b0);
        return;
      end
      if (err) begin
        error("RES_HI failed right after RES_LO");
        return;
      end
      seq = longint'(lo);
      check_record({hi, lo}, 1'b0);
    endtask

    task check_record(logic [63:0] record, bit by_jtag);
      longint seq;
      seq = longint'(record[31:0]);
      if (record[59:32] != (28'(seq) ^ REC_MARK) || !recs.exists(seq)) begin
        error($sformatf(
              "%s read a record that was never pushed: %016h", by_jtag ? "JTAG" : "APB", record));
        return;
      end
      recs[seq].delivered++;
      if (recs[seq].delivered > 1) error($sformatf("record %0d delivered twice", seq));
      if (by_jtag) begin
        if (seq <= jtag_last_rec)
          error($sformatf("JTAG read record %0d after %0d", seq, jtag_last_rec));
        jtag_last_rec = seq;
      end else begin
        if (seq <= apb_last_rec)
          error($sformatf("APB read record %0d after %0d", seq, apb_last_rec));
        apb_last_rec = seq;
      end
    endtask

    // -------------------------------------------------------------------------
    // JTAG host
    // -------------------------------------------------------------------------

    // Record a JTAG push at the edge that makes it, before the scheduler can pop it
    function void jtag_on_update();
      longint seq;
      if (mark_update)->update_event;
      if (!update_pending) return;
      update_pending = 1'b0;
      if (update_word == WORD_ABORT) begin
        aborts.push_back('{land_lo: vif.cycle, land_hi: vif.cycle + LAND_WINDOW, epoch: epoch,
                         uncertain: reset_in(vif.cycle - 3, vif.cycle + 6)});
        abort_expected++;
      end else if (update_word == WORD_STATUS) begin
        status_expected++;
      end else begin
        seq = word_key(update_word);
        cmds[seq].never = !vif.rst_n && reset_fall < vif.cycle;
        cmds[seq].land_lo = vif.cycle;
        cmds[seq].land_hi = vif.cycle + LAND_WINDOW;
        cmds[seq].epoch = epoch;
        cmds[seq].uncertain = reset_in(vif.cycle - 3, vif.cycle + 6);
      end
    endfunction

    // One tck cycle, or the injected trst_n when its count runs out
    task tck_step(input bit tms_value, input bit tdi_value, output bit tdo_value);
      tdo_value = 1'b0;
      if (op_aborted) return;
      if (trst_countdown == 0) begin
        trst_countdown = -1;
        op_aborted = 1'b1;
        vif.trst_n = 1'b0;
        vif.tms = 1'b1;
        repeat (2) begin
          #(tck_half) vif.tck = 1'b1;
          #(tck_half) vif.tck = 1'b0;
        end
        vif.trst_n   = 1'b1;
        tap_in_reset = 1'b1;
        if (jtag_reading) trst_in_read = 1'b1;
        else jtag_lost();
        jtag_ir = IR_IDCODE;
        trst_events++;
        trst_cycle = vif.cycle;
        jtag_prev_valid = 1'b0;
        return;
      end
      if (trst_countdown > 0) trst_countdown--;
      vif.tms = tms_value;
      vif.tdi = tdi_value;
      #(tck_half);
      tdo_value = vif.tdo;
      tdo_en_seen = vif.tdo_en;
      vif.tck = 1'b1;
      tck_edge_cycle = vif.cycle;
      if (step_is_update) jtag_on_update();
      #(tck_half);
      vif.tck = 1'b0;
    endtask

    task jtag_idle(int cycles);
      bit t;
      repeat (cycles) begin
        tck_step(1'b0, 1'b0, t);
        if (!op_aborted && tdo_en_seen) error("tdo_en high in Run-Test/Idle");
      end
    endtask

    task jtag_to_idle();
      bit t;
      if (tap_in_reset) begin
        tck_step(1'b0, 1'b0, t);
        if (!op_aborted) tap_in_reset = 1'b0;
      end
    endtask

    task jtag_tms_reset();
      bit t;
      repeat (5) tck_step(1'b1, 1'b0, t);
      jtag_ir = IR_IDCODE;
      tap_in_reset = 1'b1;
      jtag_to_idle();
    endtask

    task jtag_trst();
      bit t;
      op_aborted = 1'b0;
      trst_countdown = 0;
      tck_step(1'b0, 1'b0, t);
      op_aborted = 1'b0;
      jtag_to_idle();
    endtask

    task jtag_ir_scan(input logic [3:0] code, output logic [3:0] captured);
      bit t;
      jtag_to_idle();
      tck_step(1'b1, 1'b0, t);
      tck_step(1'b1, 1'b0, t);
      tck_step(1'b0, 1'b0, t);
      tck_step(1'b0, 1'b0, t);
      for (int i = 0; i < 4; i++) begin
        tck_step(i == 3, code[i], t);
        captured[i] = t;
      end
      tck_step(1'b1, 1'b0, t);
      tck_step(1'b0, 1'b0, t);
      if (!op_aborted) jtag_ir = code;
    endtask

    // A record taken by JTAG is always the oldest one not yet delivered,
    // because APB only takes records behind it
    function void jtag_lost();
      longint oldest;
      oldest = oldest_undelivered();
      if (jtag_took && oldest >= 0) recs[oldest].maybe_lost = 1'b1;
    endfunction

    task jtag_select(input logic [3:0] code, input int rti);
      logic [3:0] captured;
      if (jtag_ir == code && !tap_in_reset) return;
      jtag_ir_scan(code, captured);
      if (!op_aborted && captured != 4'b0101) error($sformatf("IR captured %04b", captured));
      jtag_idle(rti);
    endtask

    task jtag_dr_scan(input int length, input logic [63:0] data_in, output logic [63:0] data_out,
                      output bit captured, output int shifted, output bit updated,
                      output longint update_cycle);
      bit t;
      jtag_to_idle();
      data_out = '0;
      captured = 1'b0;
      shifted = 0;
      updated = 1'b0;
      update_cycle = 0;
      tck_step(1'b1, 1'b0, t);
      tck_step(1'b0, 1'b0, t);
      tck_step(1'b0, 1'b0, t);
      captured = !op_aborted;
      for (int i = 0; i < length; i++) begin
        tck_step(i == length - 1, data_in[i], t);
        if (op_aborted) break;
        if (!tdo_en_seen) error("tdo_en low in Shift-DR");
        data_out[i] = t;
        shifted++;
      end
      tck_step(1'b1, 1'b0, t);
      step_is_update = 1'b1;
      tck_step(1'b0, 1'b0, t);
      step_is_update = 1'b0;
      updated = !op_aborted;
      update_cycle = tck_edge_cycle;
    endtask

    // A push lands within a few clk cycles of its Update-DR, so a reset in
    // that window may or may not take it. Its outcome reads correctly only
    // when no reset came between the Update-DR and the capture that reports it.
    function bit reset_in(longint first, longint last);
      return (reset_fall <= last && reset_rise >= first) || (!vif.rst_n && reset_fall <= last)
          || (trst_cycle >= first && trst_cycle <= last);
    endfunction

    function longint oldest_undelivered();
      longint oldest;
      oldest = -1;
      foreach (recs[seq]) begin
        if (recs[seq].delivered == 0 && !recs[seq].maybe_lost) begin
          oldest = seq;
          break;
        end
      end
      return oldest;
    endfunction

    // Push a word by JTAG. The capture reports the previous push, and a
    // prev_seq of -1 stands for ABORT or STATUS.
    task jtag_push(input logic [63:0] word, input int rti, output logic [2:0] flags,
                   output bit aborted);
      logic [63:0] captured_bits;
      bit captured;
      int shifted;
      bit updated;
      longint update_cycle;
      longint seq;
      bit bypass;
      bit clean;
      op_aborted = 1'b0;
      bypass = word == WORD_ABORT || word == WORD_STATUS;
      seq = word_key(word);
      if (!bypass) begin
        cmds[seq] = '{
            word: word,
            land_lo: 0,
            land_hi: 0,
            outcome: OUT_UNKNOWN,
            uncertain: 1'b0,
            never: 1'b1,
            epoch: epoch,
            pops: 0,
            pop_cycle: 0,
            killed: 1'b0
        };
      end
      jtag_select(IR_CMD, 1);
      clean = jtag_prev_valid && jtag_prev_rti >= 1 && !reset_in(jtag_prev_update - 3, vif.cycle);
      update_word = word;
      update_pending = 1'b1;
      jtag_dr_scan(64, word, captured_bits, captured, shifted, updated, update_cycle);
      update_pending = 1'b0;
      flags = captured_bits[2:0];

      // Settle the previous push
      if (captured && shifted >= 3 && jtag_prev_valid) begin
        if (flags[2] && clean) begin
          error("CMD capture still pending after two cycles in Run-Test/Idle");
        end
        if (jtag_prev_seq < 0) begin
          if (clean && !flags[0]) error("JTAG ABORT or STATUS not accepted");
        end else if (cmds.exists(jtag_prev_seq) && !flags[2] && (clean || flags[0])) begin
          cmds[jtag_prev_seq].outcome = flags[0] ? OUT_ACCEPTED : OUT_REFUSED;
        end
      end

      jtag_prev_valid = 1'b0;
      if (updated) begin
        jtag_prev_seq = bypass ? -1 : seq;
        if (!bypass && op_aborted) cmds[seq].uncertain = 1'b1;
        jtag_prev_valid = !op_aborted;
        jtag_prev_update = update_cycle;
        jtag_prev_rti = rti;
      end
      jtag_idle(rti);
      if (updated && !bypass && (op_aborted || reset_in(update_cycle - 3, update_cycle + 6))) begin
        cmds[seq].uncertain = 1'b1;
      end
      aborted = op_aborted;
      op_aborted = 1'b0;
    endtask

    task jtag_push_new(input int rti, output longint seq, output bit aborted);
      logic [2:0] flags;
      seq = cmd_next_seq++;
      jtag_push(cmd_word(SRC_JTAG, seq), rti, flags, aborted);
    endtask

    // Read the outcome of the last push with a STATUS word, which is never refused
    task jtag_settle(output logic [2:0] flags);
      bit aborted;
      jtag_push(WORD_STATUS, 1, flags, aborted);
    endtask

    // Capture the record taken by the previous capture, or EMPTY, and take
    // the next one. A capture cut short by trst_n loses the record it shifts.
    task jtag_read_record(input int rti, output bit got, output bit aborted);
      logic [63:0] record;
      bit captured;
      int shifted;
      bit updated;
      longint update_cycle;
      op_aborted = 1'b0;
      jtag_select(IR_RESULT, 1);
      jtag_took = 1'b1;
      jtag_reading = 1'b1;
      trst_in_read = 1'b0;
      jtag_dr_scan(64, '0, record, captured, shifted, updated, update_cycle);
      jtag_reading = 1'b0;
      got = 1'b0;
      if (captured && shifted == 64 && record != '0) begin
        got = 1'b1;
        check_record(record, 1'b1);
      end

      // trst_n loses the record in the slot or still crossing, and a capture
      // cut short also loses the record it was shifting
      if (trst_in_read) jtag_lost();
      if (captured && shifted < 64) jtag_lost();
      jtag_idle(rti);
      aborted = op_aborted;
      op_aborted = 1'b0;
    endtask

    task jtag_read_status(output logic [31:0] status);
      logic [63:0] bits;
      bit captured;
      bit updated;
      longint update_cycle;
      int shifted;
      jtag_select(IR_STATUS, 1);
      jtag_dr_scan(64, '0, bits, captured, shifted, updated, update_cycle);
      status = bits[31:0];
      jtag_idle(1);
    endtask

    // -------------------------------------------------------------------------
    // Resets, drains and checks
    // -------------------------------------------------------------------------

    task rst_assert();
      #1 vif.rst_n = 1'b0;
      @(posedge vif.clk);
      reset_fall = vif.cycle;
      epoch++;
      foreach (recs[seq]) if (recs[seq].delivered == 0) recs[seq].maybe_lost = 1'b1;
    endtask

    // Call right after an edge, so that the next cycle is the first one out of reset
    task rst_release();
      #1 vif.rst_n = 1'b1;
      reset_rise   = vif.cycle;
      cmd_lo_model = '0;
      cmd_hi_model = '0;
    endtask

    task clk_reset(int cycles);
      rst_assert();
      repeat (cycles - 1) @(posedge vif.clk);
      rst_release();
    endtask

    task wait_cycles(int cycles);
      repeat (cycles) @(posedge vif.clk);
    endtask

    // Pop every queued word and check that each accepted word arrived once.
    // A JTAG word must arrive if the queue had room for it, also when its
    // outcome was not read.
    task drain_commands(string what);
      int low;
      int high;
      int most;
      bit current;
      pop_percent = 100;
      wait_cycles(40);
      foreach (cmds[seq]) begin
        if (cmds[seq].never) continue;
        current = cmds[seq].epoch == epoch;
        if (current && cmds[seq].outcome == OUT_ACCEPTED && !cmds[seq].uncertain
            && cmds[seq].pops != 1) begin
          error($sformatf("%s: accepted word %0d popped %0d times", what, seq, cmds[seq].pops));
        end
        if (cmds[seq].pops > 1) begin
          error($sformatf("%s: word %0d popped %0d times", what, seq, cmds[seq].pops));
        end

        // A later rst_n may clear a word that was accepted, but never excuses a refusal
        if (cmds[seq].word[59:56] != SRC_JTAG || cmds[seq].uncertain || cmds[seq].pops != 0)
          continue;
        if (!(cmds[seq].outcome == OUT_REFUSED || (current && cmds[seq].outcome == OUT_UNKNOWN)))
          continue;
        most = 0;
        for (longint at = cmds[seq].land_lo + 1; at <= cmds[seq].land_hi; at++) begin
          queue_bounds(at, cmds[seq].epoch, low, high);
          if (high > most) most = high;
        end
        // queue_bounds counts the word itself unless it reads as refused
        if (cmds[seq].outcome != OUT_REFUSED) most--;
        if (most < CMD_DEPTH) begin
          error($sformatf("%s: JTAG word %0d refused or lost with room in the queue", what, seq));
        end
      end
      if (sched.cmd_level != 0) error($sformatf("%s: queue not empty after drain", what));
    endtask

    // Read every record through both ports and check each arrived once
    task drain_results(string what);
      bit got;
      bit aborted;
      longint seq;
      int guard;
      res_percent = 0;
      wait_cycles(20);
      // The first capture may return EMPTY and still take a record
      guard = 0;
      do begin
        jtag_read_record(2, got, aborted);
        guard++;
      end while ((got || guard == 1) && guard < 100);
      jtag_took = 1'b0;
      jtag_select(IR_BYPASS, 2);
      wait_cycles(20);
      guard = 0;
      do begin
        apb_pop_record(got, seq);
        guard++;
      end while (got && guard < 100);
      foreach (recs[s]) begin
        if (recs[s].delivered > 1)
          error($sformatf("%s: record %0d delivered %0d times", what, s, recs[s].delivered));
        if (recs[s].delivered == 0 && !recs[s].maybe_lost) begin
          error($sformatf(
                "%s: record %0d pushed at cycle %0d never delivered", what, s, recs[s].push_cycle));
        end
        recs[s].maybe_lost = 1'b1;
      end
      if (sched.res_level != 0) error($sformatf("%s: result FIFO not empty after drain", what));
    endtask

    task forget_history();
      cmds.delete();
      aborts.delete();
      recs.delete();
    endtask

    // Let both bypass counters catch up and compare
    task check_bypass(string what, bit exact);
      wait_cycles(LAND_WINDOW + 4);
      if (exact && (abort_pulses != abort_expected || status_pulses != status_expected)) begin
        error($sformatf(
              "%s: %0d ABORT and %0d STATUS pulses, expected %0d and %0d",
              what,
              abort_pulses,
              status_pulses,
              abort_expected,
              status_expected
              ));
      end
      if (!exact && (abort_pulses > abort_expected || status_pulses > status_expected)) begin
        error($sformatf(
              "%s: %0d ABORT and %0d STATUS pulses, at most %0d and %0d expected",
              what,
              abort_pulses,
              status_pulses,
              abort_expected,
              status_expected
              ));
      end
      abort_pulses = 0;
      status_pulses = 0;
      abort_expected = 0;
      status_expected = 0;
    endtask

    function logic [31:0] expected_status(logic overflow);
      status_word_t status;
      status = '0;
      status.cmd_level = sched.cmd_level;
      status.res_level = sched.res_level;
      status.busy = sched.status.busy;
      status.infield = sched.status.infield;
      status.repair_ready = vif.repair_ready;
      status.repair_error = vif.repair_error;
      status.fault = vif.fault;
      status.fault_code = vif.fault_code;
      status.jtag_overflow = overflow;
      status.opcode = sched.status.opcode;
      status.unreachable = 8'(sched.status.unreachable);
      return status;
    endfunction

    // -------------------------------------------------------------------------
    // Test helpers
    // -------------------------------------------------------------------------

    task apb_acquire();
      while (apb_busy) @(posedge vif.clk);
      apb_busy = 1'b1;
    endtask

    task apb_release();
      apb_busy = 1'b0;
    endtask

    task set_tck_mhz(int low, int high);
      int period;
      period   = 1_000_000 / $urandom_range(low, high);
      tck_half = period / 2;
    endtask

    task expect_waits(input bit write, input logic [PADDR_W-1:0] addr, input int exp_waits,
                      input string what);
      logic [31:0] rdata;
      bit err;
      int waits;
      longint done;
      apb_transfer(write, addr, 32'h0000_0011, 4'b1111, rdata, err, waits, done);
      if (waits != exp_waits) begin
        error($sformatf("%s: %0d wait states, expected %0d", what, waits, exp_waits));
      end
    endtask

    // Wait for the stand-in to push its budget
    task wait_records();
      int guard;
      guard = 0;
      while (res_budget > 0 && guard < 20_000) begin
        @(posedge vif.clk);
        guard++;
      end
      wait_cycles(4);
    endtask

    task apb_drain_records(output int count);
      bit got;
      longint seq;
      count = 0;
      do begin
        apb_pop_record(got, seq);
        if (got) count++;
      end while (got && count < 200);
    endtask

    // Stop traffic, read back every outcome and check that nothing was lost
    task quiesce(string what, bit exact);
      logic [2:0] flags;
      jtag_settle(flags);
      drain_commands(what);
      drain_results(what);
      check_bypass(what, exact);
      forget_history();
      pop_percent = 0;
    endtask

    // -------------------------------------------------------------------------
    // Tests
    // -------------------------------------------------------------------------

    task test_power_up();
      int count;
      $display("power-up: tck stopped, TAP flops at their power-up values, rst_n pulse");
      wait_cycles(3);
      clk_reset(4);
      pop_percent = 100;
      res_percent = 60;
      res_budget  = 6;
      wait_cycles(3000);
      if (pops_total != 0) error("a command appeared with tck stopped");
      apb_drain_records(count);
      if (count != 6) error($sformatf("APB read %0d of 6 records with tck stopped", count));
      check_bypass("power-up", 1'b1);
      pop_percent = 0;
      set_tck_mhz(50, 50);
      jtag_trst();
      forget_history();
    endtask

    task test_registers();
      logic [31:0] data;
      bit err;
      $display("registers: reset values, read back, wait states, status word");
      clk_reset(3);
      expect_read(REG_ID, ID_VALUE, 1'b0, "ID");
      expect_read(REG_BUILD, build_value(), 1'b0, "BUILD");
      expect_read(REG_CMD_LO, '0, 1'b0, "CMD_LO reset");
      expect_read(REG_CMD_HI, '0, 1'b0, "CMD_HI reset");
      expect_read(REG_STATUS, expected_status(1'b0), 1'b0, "STATUS reset");
      expect_read(REG_IRQ_STATUS, '0, 1'b0, "IRQ_STATUS reset");
      expect_read(REG_IRQ_ENABLE, '0, 1'b0, "IRQ_ENABLE reset");
      expect_read(REG_RES_LO, '0, 1'b1, "RES_LO empty");
      expect_read(REG_RES_HI, '0, 1'b1, "RES_HI empty");

      expect_write(REG_CMD_LO, 32'h1234_5678, 4'b1111, 1'b0, "CMD_LO");
      expect_read(REG_CMD_LO, 32'h1234_5678, 1'b0, "CMD_LO read back");
      if (sched.cmd_level != 0) error("CMD_LO write pushed a word");
      expect_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'b1111, 1'b0, "IRQ_ENABLE");
      expect_read(REG_IRQ_ENABLE, 32'h0000_001F, 1'b0, "IRQ_ENABLE read back");
      expect_write(REG_IRQ_ENABLE, 32'h0, 4'b1111, 1'b0, "IRQ_ENABLE clear");

      // Wait states
      expect_waits(1'b0, REG_ID, 0, "ID read");
      expect_waits(1'b0, REG_STATUS, 0, "STATUS read");
      expect_waits(1'b0, REG_IRQ_STATUS, 0, "IRQ_STATUS read");
      expect_waits(1'b1, REG_IRQ_ENABLE, 0, "IRQ_ENABLE write");
      expect_waits(1'b1, REG_CMD_LO, 0, "CMD_LO write");
      expect_waits(1'b0, REG_RES_LO, 0, "RES_LO read");
      expect_waits(1'b1, REG_BUDGET, 0, "config write");
      expect_waits(1'b0, REG_BUDGET, 1, "config read");
      expect_waits(1'b0, REG_WEIGHT_BASE + 12'h4, 1, "WEIGHT read");
      expect_waits(1'b1, REG_ID, 0, "write to a read-only register");
      expect_write(REG_IRQ_ENABLE, 32'h0, 4'b1111, 1'b0, "IRQ_ENABLE clear");

      // Configuration forwarding
      begin
        int writes;
        int reads;
        writes = cfg_writes;
        reads  = cfg_reads;
        expect_write(REG_BUDGET, 32'h0000_0030, 4'b1111, 1'b0, "BUDGET");
        expect_read(REG_BUDGET, 32'h0000_0030, 1'b0, "BUDGET read back");
        expect_write(REG_WEIGHT_BASE, 32'h2222_2222, 4'b1111, 1'b0, "WEIGHT");
        expect_read(REG_WEIGHT_BASE, 32'h2222_2222, 1'b0, "WEIGHT read back");
        if (cfg_writes != writes + 2 || cfg_reads != reads + 2) begin
          error($sformatf(
                "%0d config writes and %0d reads forwarded, expected 2 and 2",
                cfg_writes - writes,
                cfg_reads - reads
                ));
        end
      end

      // Status word fields from the scheduler and the SoC inputs
      sched.status.busy = 1'b1;
      sched.status.infield = 1'b1;
      sched.status.opcode = OP_DIAG;
      sched.status.unreachable = '1;
      vif.fault = 1'b1;
      vif.fault_code = 4'h5;
      vif.repair_ready = 1'b0;
      vif.repair_error = 1'b1;
      wait_cycles(2);
      expect_read(REG_STATUS, expected_status(1'b0), 1'b0, "STATUS fields");
      expect_read(REG_IRQ_STATUS, 32'h0000_0004, 1'b0, "IRQ_STATUS fault");
      if (vif.irq) error("irq high with nothing enabled");
      expect_write(REG_IRQ_ENABLE, 32'h0000_0004, 4'b1111, 1'b0, "enable fault");
      wait_cycles(2);
      if (!vif.irq) error("irq low with the fault enabled");
      expect_write(REG_IRQ_STATUS, 32'h0000_0004, 4'b1111, 1'b0, "W1C on a level bit");
      wait_cycles(1);
      if (!vif.irq) error("W1C cleared the fault level bit");
      vif.fault = 1'b0;
      wait_cycles(3);
      if (vif.irq) error("irq high after the fault went away");
      expect_write(REG_IRQ_ENABLE, 32'h0, 4'b1111, 1'b0, "IRQ_ENABLE clear");
      sched.status = '0;
      vif.fault_code = 4'h0;
      vif.repair_ready = 1'b1;
      vif.repair_error = 1'b0;
      apb_read(REG_STATUS, data, err);
    endtask

    task test_errors();
      logic [3:0] strobes[4];
      int writes;
      int reads;
      int count;
      bit err;
      longint seq;
      $display("errors: every PSLVERR case");
      strobes = '{4'b0000, 4'b0111, 4'b1110, 4'b1011};
      writes  = cfg_writes;
      reads   = cfg_reads;

      // Unaligned addresses
      expect_read(12'h001, '0, 1'b1, "unaligned read");
      expect_read(12'h006, '0, 1'b1, "unaligned read");
      expect_read(12'h02A, '0, 1'b1, "unaligned config read");
      expect_write(12'h00B, 32'hFFFF_FFFF, 4'b1111, 1'b1, "unaligned write");
      expect_write(12'h029, 32'h1, 4'b1111, 1'b1, "unaligned config write");

      // Read-only registers
      expect_write(REG_ID, 32'h0, 4'b1111, 1'b1, "ID write");
      expect_write(REG_BUILD, 32'h0, 4'b1111, 1'b1, "BUILD write");
      expect_write(REG_STATUS, 32'hFFFF_FFFF, 4'b1111, 1'b1, "STATUS write");
      expect_write(REG_RES_LO, 32'h0, 4'b1111, 1'b1, "RES_LO write");
      expect_write(REG_RES_HI, 32'h0, 4'b1111, 1'b1, "RES_HI write");
      expect_read(REG_ID, ID_VALUE, 1'b0, "ID after write");
      expect_read(REG_BUILD, build_value(), 1'b0, "BUILD after write");

      // A RES_HI write must not remove a record
      res_percent = 100;
      res_budget  = 1;
      wait_records();
      expect_write(REG_RES_HI, 32'h0, 4'b1111, 1'b1, "RES_HI write with a record");
      apb_drain_records(count);
      if (count != 1) error($sformatf("RES_HI write left %0d records of 1", count));
      expect_read(REG_RES_LO, '0, 1'b1, "RES_LO empty");
      expect_read(REG_RES_HI, '0, 1'b1, "RES_HI empty");

      // Partial strobes change nothing
      expect_write(REG_CMD_LO, 32'hAAAA_0001, 4'b1111, 1'b0, "CMD_LO");
      expect_write(REG_IRQ_ENABLE, 32'h0000_0003, 4'b1111, 1'b0, "IRQ_ENABLE");
      res_force_kind = 1;
      res_budget = 1;
      wait_records();
      foreach (strobes[i]) begin
        expect_write(REG_CMD_LO, 32'h5555_5555, strobes[i], 1'b1, "CMD_LO strobe");
        expect_write(REG_CMD_HI, 32'h1000_0000, strobes[i], 1'b1, "CMD_HI strobe");
        expect_write(REG_IRQ_ENABLE, 32'h0, strobes[i], 1'b1, "IRQ_ENABLE strobe");
        expect_write(REG_IRQ_STATUS, 32'h1F, strobes[i], 1'b1, "IRQ_STATUS strobe");
        expect_write(REG_BUDGET, 32'h7, strobes[i], 1'b1, "config strobe");
      end
      expect_read(REG_CMD_LO, 32'hAAAA_0001, 1'b0, "CMD_LO after strobes");
      expect_read(REG_CMD_HI, 32'h0, 1'b0, "CMD_HI after strobes");
      expect_read(REG_IRQ_ENABLE, 32'h3, 1'b0, "IRQ_ENABLE after strobes");
      expect_read(REG_IRQ_STATUS, 32'h3, 1'b0, "IRQ_STATUS after strobes");
      if (sched.cmd_level != 0) error("a write with partial strobes pushed a word");
      if (cfg_writes != writes) error("a config write with partial strobes was forwarded");
      expect_write(REG_IRQ_STATUS, 32'h2, 4'b1111, 1'b0, "W1C completion");
      expect_read(REG_IRQ_STATUS, 32'h1, 1'b0, "IRQ_STATUS after W1C");
      apb_drain_records(count);
      expect_write(REG_IRQ_ENABLE, 32'h0, 4'b1111, 1'b0, "IRQ_ENABLE clear");
      res_force_kind = 0;

      // Errors from the configuration registers
      writes = cfg_writes;
      expect_write(REG_RESULT_BASE, 32'h1, 4'b1111, 1'b1, "RESULT write");
      expect_write(REG_WEIGHT_BASE, 32'h1111_1011, 4'b1111, 1'b1, "zero weight");
      expect_write(12'h040, 32'h1, 4'b1111, 1'b1, "unmapped config write");
      expect_read(12'h040, '0, 1'b1, "unmapped config read");
      expect_read(12'h0FC, '0, 1'b1, "unmapped config read");
      if (cfg_writes != writes + 3) error("config write errors not forwarded");
      expect_read(REG_WEIGHT_BASE, 32'h2222_2222, 1'b0, "WEIGHT after a refused write");

      // A full queue refuses CMD_HI and keeps the old value
      for (int i = 0; i < CMD_DEPTH; i++) apb_push_new(seq, err);
      expect_read(REG_CMD_HI, cmd_hi_model, 1'b0, "CMD_HI before a refused push");
      apb_push_new(seq, err);
      if (!err) error("push into a full queue accepted");
      expect_read(REG_CMD_HI, cmd_hi_model, 1'b0, "CMD_HI after a refused push");
      drain_commands("errors");
      check_bypass("errors", 1'b1);
      forget_history();
    endtask

    task test_jtag_registers();
      logic [63:0] bits;
      logic [31:0] status;
      logic [31:0] apb_status;
      logic [15:0] pattern;
      logic [3:0] codes[6];
      bit captured;
      bit updated;
      bit err;
      int shifted;
      longint update_cycle;
      $display("jtag: IDCODE, BYPASS, instruction capture, status register");
      codes = '{IR_BYPASS, 4'h0, 4'h2, 4'h7, 4'hB, 4'hE};
      set_tck_mhz(5, 50);
      jtag_trst();
      jtag_dr_scan(32, '0, bits, captured, shifted, updated, update_cycle);
      if (bits[31:0] != IDCODE_VALUE) error($sformatf("IDCODE after trst_n read %08h", bits[31:0]));
      jtag_idle(1);
      foreach (codes[i]) begin
        pattern = 16'($urandom);
        jtag_select(codes[i], 1);
        jtag_dr_scan(16, 64'(pattern), bits, captured, shifted, updated, update_cycle);
        if (bits[15:0] != {pattern[14:0], 1'b0}) begin
          error($sformatf(
                "code %0h is not a one-bit bypass: in %04h out %04h", codes[i], pattern, bits[15:0]
                ));
        end
        jtag_idle(1);
      end
      jtag_tms_reset();
      jtag_dr_scan(32, '0, bits, captured, shifted, updated, update_cycle);
      if (bits[31:0] != IDCODE_VALUE)
        error($sformatf("IDCODE after the TMS reset read %08h", bits[31:0]));
      jtag_idle(1);

      // The status register matches the STATUS register when nothing moves
      sched.status.busy = 1'b1;
      sched.status.opcode = OP_RUN;
      vif.fault = 1'b1;
      vif.fault_code = 4'h3;
      jtag_read_status(status);
      jtag_read_status(status);
      apb_read(REG_STATUS, apb_status, err);
      if (status != apb_status)
        error($sformatf("JTAG status %08h, STATUS %08h", status, apb_status));
      jtag_select(IR_STATUS, 1);
      jtag_dr_scan(64, '0, bits, captured, shifted, updated, update_cycle);
      if (bits[63:32] != '0) error("JTAG status register upper half not zero");
      jtag_idle(1);
      sched.status = '0;
      vif.fault = 1'b0;
      vif.fault_code = 4'h0;
    endtask

    task test_push_pop();
      longint seq;
      bit err;
      bit aborted;
      $display("push and pop: APB and JTAG words in order, scheduler popping at random");
      set_tck_mhz(5, 50);
      pop_percent = 30;
      for (int i = 0; i < 16; i++) begin
        if (i % 2 == 0) begin
          apb_push_new(seq, err);
        end else begin
          jtag_push_new(1 + (i % 3), seq, aborted);
        end
      end
      quiesce("push and pop", 1'b1);
    endtask

    task expect_overflow(bit value, string what);
      logic [31:0] data;
      bit err;
      apb_read(REG_STATUS, data, err);
      if (data[12] != value || sched.jtag_overflow != value) begin
        error($sformatf(
              "%s: jtag_overflow %0d in STATUS, %0d to the scheduler, expected %0d",
              what,
              data[12],
              sched.jtag_overflow,
              value
              ));
      end
      apb_read(REG_IRQ_STATUS, data, err);
      if (data[IRQ_OVERFLOW] != value)
        error($sformatf("%s: IRQ_STATUS bit 3 is %0d", what, data[IRQ_OVERFLOW]));
    endtask

    task jtag_refused_push(string what);
      longint seq;
      bit aborted;
      logic [2:0] flags;
      jtag_push_new(1, seq, aborted);
      jtag_settle(flags);
      if (flags != 3'b010) begin
        error($sformatf(
              "%s: CMD capture %03b after a push into a full queue, expected 010", what, flags));
      end
      if (cmds[seq].outcome != OUT_REFUSED) error($sformatf("%s: JTAG push not refused", what));
    endtask

    task test_queue_full();
      longint seq;
      bit err;
      logic [2:0] flags;
      $display("queue full: APB refusal, JTAG refusal and the sticky overflow");
      set_tck_mhz(5, 50);
      pop_percent = 0;
      for (int i = 0; i < CMD_DEPTH; i++) apb_push_new(seq, err);
      apb_push_new(seq, err);
      if (!err) error("ninth APB push accepted");
      expect_overflow(1'b0, "before JTAG");

      jtag_refused_push("first");
      expect_overflow(1'b1, "after a refused JTAG push");
      expect_write(REG_IRQ_ENABLE, 32'h0000_0008, 4'b1111, 1'b0, "enable overflow");
      wait_cycles(2);
      if (!vif.irq) error("irq low with the overflow enabled");
      expect_write(REG_IRQ_STATUS, 32'h0000_0008, 4'b1111, 1'b0, "W1C overflow");
      wait_cycles(2);
      if (vif.irq) error("irq high after the overflow was cleared");
      expect_overflow(1'b0, "after W1C");
      jtag_idle(12);
      jtag_settle(flags);
      if (flags[1]) error("CMD capture shows the overflow after W1C");

      jtag_refused_push("second");
      jtag_tms_reset();
      wait_cycles(4);
      expect_overflow(1'b0, "after the TMS reset");
      jtag_idle(12);
      jtag_settle(flags);
      if (flags != 3'b001) error($sformatf("CMD capture %03b after the TMS reset", flags));

      jtag_refused_push("third");
      jtag_trst();
      wait_cycles(4);
      expect_overflow(1'b0, "after trst_n");
      expect_write(REG_IRQ_ENABLE, 32'h0, 4'b1111, 1'b0, "IRQ_ENABLE clear");
      quiesce("queue full", 1'b1);
    endtask

    task test_same_cycle();
      int seen;
      int collisions_before;
      longint seq_apb;
      longint seq_jtag;
      logic [2:0] flags;
      bit aborted;
      bit err;
      $display("same cycle: APB push against the landing of a JTAG push at many offsets");
      set_tck_mhz(50, 50);
      pop_percent = 0;
      seen = collisions;
      for (int i = 0; i < 64; i++) begin
        logic [63:0] word;
        seq_jtag = cmd_next_seq++;
        seq_apb = cmd_next_seq++;
        word = cmd_word(SRC_APB, seq_apb);
        expect_write(REG_CMD_LO, word[31:0], 4'b1111, 1'b0, "CMD_LO");
        cmd_lo_model = word[31:0];
        collisions_before = collisions;
        fork
          begin
            #($urandom_range(1, 4 * CLK_HALF));
            mark_update = 1'b1;
            jtag_push(cmd_word(SRC_JTAG, seq_jtag), 2, flags, aborted);
          end
          begin
            @(update_event);
            repeat (i % 5) @(posedge vif.clk);
            apb_push_word(cmd_word(SRC_APB, seq_apb), 1'b0, err);
          end
        join
        mark_update = 1'b0;
        pop_percent = 100;
        wait_cycles(12);
        pop_percent = 0;
        if (collisions != collisions_before) begin
          if (cmds[seq_apb].pops != 1 || cmds[seq_jtag].pops != 1
              || cmds[seq_apb].pop_cycle >= cmds[seq_jtag].pop_cycle) begin
            error("JTAG word queued ahead of an APB word pushed in the same cycle");
          end
        end
      end
      $display("same cycle: %0d same-cycle pushes", collisions - seen);
      if (collisions == seen) error("no same-cycle push happened");
      quiesce("same cycle", 1'b1);
    endtask

    task fill_queue();
      longint seq;
      bit err;
      bit aborted;
      logic [2:0] flags;
      for (int i = 0; i < CMD_DEPTH - 2; i++) apb_push_new(seq, err);
      jtag_push_new(1, seq, aborted);
      jtag_push_new(1, seq, aborted);
      jtag_settle(flags);
      if (sched.cmd_level != 4'(CMD_DEPTH)) error("queue not full after eight pushes");
    endtask

    task test_abort_status();
      longint seq;
      bit err;
      bit aborted;
      logic [2:0] flags;
      logic [31:0] data;
      int killed_before;
      $display("abort and status: bypass with a full queue, kill flags");
      set_tck_mhz(5, 50);
      pop_percent = 0;
      fill_queue();
      apb_push(WORD_STATUS, err);
      wait_cycles(2);
      apb_read(REG_STATUS, data, err);
      if (data[31:28] != 4'(CMD_DEPTH)) error("STATUS entered the queue");
      jtag_push(WORD_STATUS, 1, flags, aborted);
      apb_push(WORD_ABORT, err);
      wait_cycles(3);
      pop_percent = 100;
      wait_cycles(20);
      for (int i = 0; i < 3; i++) apb_push_new(seq, err);
      wait_cycles(20);
      pop_percent = 0;
      foreach (cmds[s]) begin
        if (cmds[s].pops != 1) error($sformatf("word %0d popped %0d times", s, cmds[s].pops));
      end

      // ABORT by JTAG
      fill_queue();
      jtag_push(WORD_ABORT, 1, flags, aborted);
      jtag_settle(flags);
      if (!flags[0]) error("JTAG ABORT into a full queue not accepted");
      pop_percent = 100;
      wait_cycles(20);
      pop_percent = 0;

      // ABORT in the cycle of a pop, at several queue levels
      for (int lead = 0; lead < 4; lead++) begin
        fill_queue();
        expect_write(REG_CMD_LO, 32'h0, 4'b1111, 1'b0, "CMD_LO");
        cmd_lo_model = '0;
        pop_percent  = 100;
        repeat (lead) @(posedge vif.clk);
        apb_push_word(WORD_ABORT, 1'b0, err);
        wait_cycles(4);
        pop_percent = 0;
        for (int i = 0; i < 2; i++) apb_push_new(seq, err);
        pop_percent = 100;
        wait_cycles(20);
        pop_percent = 0;
      end

      // ABORT and STATUS with other bits set are ordinary words
      seq = cmd_next_seq++;
      apb_push(cmd_word_op(OP_ABORT, SRC_APB, seq), err);
      if (err) error("ABORT with extra bits refused from an empty queue");
      seq = cmd_next_seq++;
      jtag_push(cmd_word_op(OP_STATUS, SRC_JTAG, seq), 1, flags, aborted);
      fill_queue();
      seq = cmd_next_seq++;
      apb_push(cmd_word_op(OP_STATUS, SRC_APB, seq), err);
      if (!err) error("STATUS with extra bits accepted into a full queue");
      quiesce("abort and status", 1'b1);
    endtask

    task test_results();
      logic [31:0] data;
      bit err;
      bit got;
      bit aborted;
      int count;
      longint seq;
      $display("results: full and empty FIFO, interrupts, JTAG captures against APB");
      records_taken = 0;
      fetches_empty = 0;
      set_tck_mhz(5, 50);
      jtag_select(IR_BYPASS, 1);
      expect_write(REG_IRQ_STATUS, 32'h1F, 4'b1111, 1'b0, "clear IRQ_STATUS");
      res_percent = 100;
      res_budget  = 40;
      wait_cycles(200);
      if (sched.res_level != 6'(RES_DEPTH) || sched.res_ready) begin
        error($sformatf(
              "result FIFO at %0d, ready %0d, expected full", sched.res_level, sched.res_ready));
      end
      apb_read(REG_STATUS, data, err);
      if (data[27:22] != 6'(RES_DEPTH)) error("STATUS res_level not 32 when full");
      apb_read(REG_IRQ_STATUS, data, err);
      if (data[4:0] != 5'b10011) error($sformatf("IRQ_STATUS %02h with a full FIFO", data[4:0]));
      apb_drain_records(count);
      if (count != 40) error($sformatf("APB read %0d of 40 records", count));
      apb_read(REG_IRQ_STATUS, data, err);
      if (data[4:0] != 5'b00010) error($sformatf("IRQ_STATUS %02h with an empty FIFO", data[4:0]));

      // Only completion records set the sticky bit
      expect_write(REG_IRQ_STATUS, 32'h2, 4'b1111, 1'b0, "W1C completion");
      res_force_kind = 2;
      res_budget = 1;
      wait_records();
      apb_read(REG_IRQ_STATUS, data, err);
      if (data[4:0] != 5'b00001) error($sformatf("IRQ_STATUS %02h after a DIAG record", data[4:0]));
      expect_write(REG_IRQ_ENABLE, 32'h1, 4'b1111, 1'b0, "enable available");
      wait_cycles(2);
      if (!vif.irq) error("irq low with a record available");
      apb_drain_records(count);
      wait_cycles(2);
      if (vif.irq) error("irq high with no record");
      res_force_kind = 1;
      res_budget = 1;
      wait_records();
      apb_read(REG_IRQ_STATUS, data, err);
      if (data[4:0] != 5'b00011) error($sformatf("IRQ_STATUS %02h after a completion", data[4:0]));
      apb_drain_records(count);
      expect_write(REG_IRQ_ENABLE, 32'h0, 4'b1111, 1'b0, "IRQ_ENABLE clear");
      expect_write(REG_IRQ_STATUS, 32'h2, 4'b1111, 1'b0, "W1C completion");
      res_force_kind = 0;

      // APB reads while RESULT is selected, and JTAG takes records only at Capture-DR
      res_budget = 6;
      wait_records();
      jtag_select(IR_RESULT, 4);
      wait_cycles(200);
      apb_pop_record(got, seq);
      if (!got) error("APB read nothing while RESULT was selected");
      jtag_read_record(2, got, aborted);
      if (got) error("JTAG capture returned a record that no earlier capture took");
      apb_pop_record(got, seq);
      if (!got) error("APB read nothing after a JTAG capture");
      jtag_read_record(2, got, aborted);
      if (!got) error("JTAG capture did not return the record that the previous one took");

      // The slot keeps its record across an instruction change and a TMS reset
      jtag_select(IR_BYPASS, 2);
      jtag_tms_reset();
      wait_cycles(40);
      apb_drain_records(count);
      if (count != 2) error($sformatf("APB read %0d of the 2 records JTAG left", count));
      jtag_read_record(2, got, aborted);
      if (!got) error("the record taken before an instruction change was lost");
      jtag_read_record(2, got, aborted);
      if (got) error("JTAG read a record from an empty FIFO");

      // A capture two clk cycles after rst_n falls returns nothing from before the reset
      set_tck_mhz(20, 20);
      res_budget = 3;
      wait_records();
      jtag_idle(4);
      fork
        jtag_read_record(1, got, aborted);
        begin
          #(5 * tck_half - 4 * CLK_HALF);
          rst_assert();
        end
      join
      if (got) error("RESULT capture right after rst_n fell returned a record");
      jtag_read_record(1, got, aborted);
      if (got) error("a RESULT request made while rst_n was low took a record");
      rst_release();
      jtag_select(IR_BYPASS, 2);
      quiesce("results", 1'b1);
      if (records_taken == 0 || fetches_empty == 0) begin
        error($sformatf(
              "JTAG took %0d records and found the FIFO empty %0d times, expected both",
              records_taken,
              fetches_empty
              ));
      end
    endtask

    task apb_op();
      bit err;
      bit got;
      longint seq;
      logic [31:0] data;
      int waits;
      longint done;
      case ($urandom_range(
          19
      ))
        0, 1, 2, 3, 4, 5, 6, 7, 8: apb_push_new(seq, err);
        9, 10, 11, 12, 13, 14: apb_pop_record(got, seq);
        15: begin
          apb_read(REG_STATUS, data, err);
          if (err) error("STATUS read refused");
        end
        16: begin
          apb_transfer(1'b1, REG_BUDGET, $urandom, 4'b1111, data, err, waits, done);
          if (err) error("BUDGET write refused");
        end
        17: begin
          apb_transfer(1'b0, REG_PAUSE, '0, 4'b0000, data, err, waits, done);
          if (reset_rise < done - waits - 1 && (err || waits != 1)) begin
            error("PAUSE read refused or not one wait state");
          end
        end
        18: apb_push($urandom_range(3) == 0 ? WORD_ABORT : WORD_STATUS, err);
        default: begin
          apb_read(REG_ID, data, err);
          if (err || data != ID_VALUE) error("ID read wrong in traffic");
        end
      endcase
    endtask

    task apb_traffic();
      while (!stop_traffic) begin
        apb_acquire();
        apb_op();
        apb_release();
        repeat ($urandom_range(0, 30)) @(posedge vif.clk);
      end
    endtask

    task jtag_op(int trst_percent);
      longint seq;
      bit got;
      bit aborted;
      logic [31:0] status;
      logic [2:0] flags;
      int rti;
      rti = $urandom_range(0, 6) == 0 ? 0 : $urandom_range(1, 3);
      if (trst_percent > 0 && $urandom_range(99) < trst_percent) begin
        trst_countdown = $urandom_range(0, 150);
      end
      case ($urandom_range(
          19
      ))
        0, 1, 2, 3, 4, 5, 6, 7: jtag_push_new(rti, seq, aborted);
        8, 9, 10, 11, 12, 13: jtag_read_record(rti, got, aborted);
        14: jtag_read_status(status);
        15: jtag_push($urandom_range(3) == 0 ? WORD_ABORT : WORD_STATUS, rti, flags, aborted);
        16: jtag_select(IR_BYPASS, rti);
        default: #($urandom_range(1, 40_000));
      endcase
      op_aborted = 1'b0;
    endtask

    task stand_in_random();
      pop_percent = $urandom_range(3) == 0 ? 0 : $urandom_range(5, 100);
      res_percent = $urandom_range(3) == 0 ? 0 : $urandom_range(5, 100);
      res_budget  = res_budget + $urandom_range(0, 30);
    endtask

    task test_clk_reset();
      bit got;
      bit aborted;
      bit err;
      longint seq;
      logic [2:0] flags;
      logic [31:0] data;
      int count;
      $display("rst_n alone: long reset against JTAG, then resets at many offsets in traffic");
      set_tck_mhz(20, 50);

      // A record taken by JTAG survives rst_n, and captures and pushes while it is low
      res_percent = 100;
      res_budget  = 3;
      wait_records();
      jtag_read_record(2, got, aborted);
      jtag_read_record(2, got, aborted);
      if (!got) error("JTAG read EMPTY before the reset");
      rst_assert();
      jtag_idle(6);
      jtag_read_record(1, got, aborted);
      if (!got) error("the record JTAG took before rst_n was lost");
      jtag_read_record(1, got, aborted);
      if (got) error("JTAG read a record while rst_n was low");
      seq = cmd_next_seq++;
      jtag_push(cmd_word(SRC_JTAG, seq), 4, flags, aborted);
      seq = cmd_next_seq++;
      jtag_push(cmd_word(SRC_JTAG, seq), 4, flags, aborted);
      if (flags != 3'b100) error($sformatf("CMD capture %03b while a push waits on rst_n", flags));
      jtag_idle(4);
      rst_release();
      jtag_idle(4);
      jtag_settle(flags);
      if (flags[0]) error("a push made while rst_n was low reads as accepted");
      jtag_select(IR_BYPASS, 2);
      res_budget = 2;
      wait_records();
      apb_drain_records(count);
      if (count != 2) error($sformatf("APB read %0d of 2 records after the reset", count));
      quiesce("long rst_n", 1'b0);

      // A push whose Update-DR comes within a few TCK cycles of the end of rst_n
      pop_percent = 100;
      jtag_select(IR_CMD, 1);
      for (int i = 0; i < 48; i++) begin
        set_tck_mhz(20, 50);
        fork
          begin
            seq = cmd_next_seq++;
            jtag_push(cmd_word(SRC_JTAG, seq), 1, flags, aborted);
          end
          begin
            // End rst_n within a few clk cycles of a TCK edge just before Update-DR
            int length;
            length = 2 + i % 3;
            repeat (65 + i % 3) @(posedge vif.tck);
            #(2 * tck_half - 2 * CLK_HALF * (length + 1 + $urandom_range(0, 3)));
            clk_reset(length);
          end
        join
      end
      quiesce("push after rst_n", 1'b0);

      // Resets in traffic, at random offsets
      for (int i = 0; i < 40; i++) begin
        set_tck_mhz(5, 50);
        stand_in_random();
        stop_traffic = 1'b0;
        fork
          apb_traffic();
          begin
            while (!stop_traffic) jtag_op(0);
          end
          begin
            bit owner;
            wait_cycles($urandom_range(10, 3000));
            owner = $urandom_range(1);
            if (owner) apb_acquire();
            clk_reset($urandom_range(2, 6));
            if (owner) begin
              // Access in the first cycle after the reset
              if (i % 2 == 0) begin
                apb_read(REG_ID, data, err);
                if (err || data != ID_VALUE) error("ID read in the first cycle after rst_n");
              end else begin
                apb_push_new(seq, err);
                if (err) error("push in the first cycle after rst_n refused");
              end
              apb_release();
            end
            wait_cycles($urandom_range(50, 1500));
            stop_traffic = 1'b1;
          end
        join
        quiesce($sformatf("rst_n %0d", i), 1'b0);
      end
    endtask

    task test_tap_reset();
      $display("trst_n alone: TAP resets at many points of JTAG scans in traffic");
      for (int i = 0; i < 40; i++) begin
        set_tck_mhz(5, 50);
        stand_in_random();
        stop_traffic = 1'b0;
        fork
          apb_traffic();
          begin
            for (int k = 0; k < 6; k++) jtag_op(40);
            trst_countdown = -1;
            stop_traffic   = 1'b1;
          end
        join
        quiesce($sformatf("trst_n %0d", i), 1'b0);
      end
      $display("trst_n alone: %0d TAP resets", trst_events);
    endtask

    // Move from Run-Test/Idle to the given state without passing Update-DR
    task jtag_walk(int target);
      bit t;
      bit path[$];
      case (target)
        0: path = '{1, 1, 1};
        1: path.delete();
        2: path = '{1};
        3: path = '{1, 0};
        4: path = '{1, 0, 0, 0, 0};
        5: path = '{1, 0, 1};
        6: path = '{1, 0, 1, 0};
        7: path = '{1, 0, 1, 0, 1};
        8: path = '{1, 0, 1, 1};
        9: path = '{1, 1};
        10: path = '{1, 1, 0};
        11: path = '{1, 1, 0, 0, 0};
        12: path = '{1, 1, 0, 1};
        13: path = '{1, 1, 0, 1, 0};
        14: path = '{1, 1, 0, 1, 0, 1};
        default: path = '{1, 1, 0, 1, 1};
      endcase
      foreach (path[i]) tck_step(path[i], 1'($urandom), t);
    endtask

    task test_tck_stopped();
      int count;
      bit aborted;
      bit got;
      longint seq;
      logic [2:0] flags;
      logic [3:0] codes[4];
      $display("tck stopped: TAP left in every state, request open, rst_n pulse");
      stale_cmd = 0;
      stale_res = 0;
      codes = '{IR_CMD, IR_RESULT, IR_STATUS, IR_BYPASS};
      for (int state = 0; state < 16; state++) begin
        for (int variant = 0; variant < 4; variant++) begin
          set_tck_mhz(5, 50);
          jtag_trst();
          pop_percent = 100;
          case (variant)
            0: jtag_select(codes[$urandom_range(3)], 1);
            1: begin
              // Request still open when tck stops: pushed while rst_n is low
              rst_assert();
              seq = cmd_next_seq++;
              jtag_push(cmd_word(SRC_JTAG, seq), 0, flags, aborted);
            end
            2: begin
              // Push answered but not yet seen by the TAP when tck stops
              seq = cmd_next_seq++;
              jtag_push(cmd_word(SRC_JTAG, seq), 0, flags, aborted);
              cmds[seq].uncertain = 1'b1;
            end
            default: begin
              // A record held for JTAG when tck stops
              res_percent = 100;
              res_budget  = 2;
              wait_records();
              jtag_select(IR_RESULT, 3);
            end
          endcase
          if (variant != 2) jtag_walk(state);
          wait_cycles($urandom_range(20, 400));
          if (variant == 1) begin
            rst_release();
            wait_cycles($urandom_range(20, 400));
          end
          clk_reset($urandom_range(2, 5));
          res_percent = 100;
          res_budget  = 4;
          wait_records();
          wait_cycles(500);
          apb_drain_records(count);
          if (count != 4) begin
            error($sformatf(
                  "state %0d variant %0d: APB read %0d of 4 records with tck stopped",
                  state,
                  variant,
                  count
                  ));
          end
          if (sched.cmd_level != 0) error("a command appeared after rst_n with tck stopped");
          jtag_trst();
          quiesce($sformatf("tck stopped in state %0d", state), 1'b0);
        end
      end
      $display("tck stopped: %0d pushes and %0d result requests refused as stale", stale_cmd,
               stale_res);
      if (stale_cmd == 0 || stale_res == 0) error("no stale request was refused");
    endtask

    task test_random(int segments);
      $display("random: %0d segments of traffic, tck from 5 to 50 MHz at random phase", segments);
      for (int i = 0; i < segments; i++) begin
        set_tck_mhz(5, 50);
        stand_in_random();
        stop_traffic = 1'b0;
        fork
          apb_traffic();
          begin
            for (int k = 0; k < 30; k++) begin
              jtag_op(0);
              if (k % 10 == 9) stand_in_random();
            end
            stop_traffic = 1'b1;
          end
        join
        quiesce($sformatf("random %0d", i), 1'b1);
        $display("random: segment %0d done at cycle %0d, tck half period %0d", i, vif.cycle,
                 tck_half);
      end
    endtask

    // -------------------------------------------------------------------------
    // Main sequence
    // -------------------------------------------------------------------------

    task run();
      int segments;
      errors = 0;
      epoch = 0;
      cmd_next_seq = 1;
      rec_next_seq = 1;
      apb_last_rec = 0;
      jtag_last_rec = 0;
      reset_fall = -100;
      reset_rise = -100;
      trst_cycle = -100;
      jtag_took = 1'b0;
      jtag_reading = 1'b0;
      res_force_kind = 0;
      stop_traffic = 1'b0;
      apb_busy = 1'b0;
      mark_update = 1'b0;
      jtag_ir = 4'hX;
      tap_in_reset = 1'b0;
      if (!$value$plusargs("SEGMENTS=%d", segments)) segments = 8;
      $display("tb_host: %s build, %0d groups", NUM_GROUPS == 2 ? "small" : "large", NUM_GROUPS);

      test_power_up();
      test_registers();
      test_errors();
      test_jtag_registers();
      test_push_pop();
      test_queue_full();
      test_same_cycle();
      test_abort_status();
      test_results();
      test_clk_reset();
      test_tap_reset();
      test_tck_stopped();
      test_random(segments);

      if (errors != 0) begin
        $fatal(1, "FAIL tb_host: %0d errors", errors);
      end
      $display(
          "PASS tb_host: %0d cycles, %0d words popped, %0d records taken by JTAG, %0d TAP resets",
          vif.cycle, pops_total, records_taken, trst_events);
      $finish;
    endtask

  endclass

endpackage
