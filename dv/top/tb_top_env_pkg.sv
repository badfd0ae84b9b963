// Top-level testbench environment

package tb_top_env_pkg;

  timeunit 1ns; timeprecision 1ps;

  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_fault_pkg::*;
  import nmb_ref_pkg::ref_memory;
  import nmb_ref_pkg::repair_model;
  import nmb_ref_pkg::job_analysis;
  import nmb_ref_pkg::alloc_t;
  import nmb_ref_pkg::point_t;
  import nmb_ref_pkg::port_of;
  import nmb_ref_pkg::port_matches;
  import nmb_ref_pkg::port_text;
  import nmb_ref_pkg::alloc_text;
  import nmb_ref_pkg::row_line;
  import nmb_ref_pkg::fuse_walk;
  import nmb_ref_pkg::walk_segments;
  import nmb_ref_pkg::NUM_SPARES;
  import nmb_ref_pkg::RETEST_SLOTS;
  import nmb_ref_pkg::retest_slot_t;
  import nmb_ref_pkg::BYPASS_COUNT_LIMIT;
  import nmb_ref_pkg::bypass_kind_e;
  import nmb_ref_pkg::BYPASS_STATUS;
  import nmb_ref_pkg::BYPASS_ABORT;
  import nmb_ref_pkg::bypass_record_t;
  import nmb_ref_pkg::bypass_path;
  import tb_top_model_pkg::*;

  typedef class tb_env;
  typedef class infield_model;

  // Error count shared by every class
  int unsigned error_count = 0;
  int unsigned error_limit = 20;
  longint unsigned cycle = 0;

  function automatic void tb_error(string text);
    error_count++;
    $display("ERROR at cycle %0d: %s", cycle, text);
    if (error_count >= error_limit) begin
      $display("FAIL: %0d errors, stopping", error_count);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void tb_note(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------

  class apb_master;
    virtual tb_apb_if vif;
    semaphore         lock;
    int unsigned      wait_limit = 64;
    int unsigned      transfers = 0;

    function new(virtual tb_apb_if vif);
      this.vif = vif;
      lock     = new(1);
    endfunction

    function void idle();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b0;
      vif.paddr   <= '0;
      vif.pwdata  <= '0;
      vif.pstrb   <= '0;
      vif.pprot   <= '0;
    endfunction

    // Run one transfer. With aligned set the setup phase starts right away,
    // which the caller uses to hit the first cycle after a reset.
    task automatic transfer(bit write, logic [PADDR_W-1:0] addr, logic [31:0] wdata,
                            logic [3:0] strb, output logic [31:0] rdata, output bit error,
                            output bit done, input bit aligned = 0);
      int unsigned waits = 0;
      lock.get(1);
      if (!aligned) @(posedge vif.clk);
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= write ? wdata : 32'h0;
      vif.pstrb   <= write ? strb : 4'h0;
      vif.pprot   <= 3'($urandom_range(7));
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      done = 0;
      rdata = '0;
      error = 0;
      while (!done && waits <= wait_limit) begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) begin
          done  = 1;
          rdata = vif.prdata;
          error = (vif.pslverr === 1'b1);
          if (!write && $isunknown(vif.prdata))
            tb_error($sformatf("APB read of 0x%03h returned unknown bits", addr));
          if ($isunknown(vif.pslverr)) tb_error("APB pslverr unknown at completion");
        end else begin
          waits++;
        end
      end
      idle();
      transfers++;
      lock.put(1);
    endtask

    task automatic write(logic [PADDR_W-1:0] addr, logic [31:0] data, output bit error,
                         input logic [3:0] strb = 4'hF);
      logic [31:0] ignored;
      bit          done;
      transfer(1, addr, data, strb, ignored, error, done);
      if (!done) tb_error($sformatf("APB write of 0x%03h never completed", addr));
    endtask

    task automatic read(logic [PADDR_W-1:0] addr, output logic [31:0] data, output bit error);
      bit done;
      transfer(0, addr, 32'h0, 4'h0, data, error, done);
      if (!done) tb_error($sformatf("APB read of 0x%03h never completed", addr));
    endtask

    // Write and expect no error
    task automatic write_ok(logic [PADDR_W-1:0] addr, logic [31:0] data);
      bit error;
      write(addr, data, error);
      if (error) tb_error($sformatf("APB write of 0x%08h to 0x%03h answered pslverr", data, addr));
    endtask

    task automatic read_ok(logic [PADDR_W-1:0] addr, output logic [31:0] data);
      bit error;
      read(addr, data, error);
      if (error) tb_error($sformatf("APB read of 0x%03h answered pslverr", addr));
    endtask

    // Read and compare with an expected value
    task automatic expect_read(logic [PADDR_W-1:0] addr, logic [31:0] expected,
                               bit expect_error = 0, logic [31:0] mask = '1);
      logic [31:0] data;
      bit          error;
      read(addr, data, error);
      if (error != expect_error)
        tb_error($sformatf("APB read of 0x%03h: pslverr %0d, expected %0d", addr, error,
                           expect_error));
      if ((data & mask) !== (expected & mask))
        tb_error($sformatf("APB read of 0x%03h: 0x%08h, expected 0x%08h (mask 0x%08h)", addr,
                           data, expected, mask));
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // JTAG host
  // ---------------------------------------------------------------------------

  typedef enum int {
    TAP_RESET,
    TAP_IDLE,
    TAP_SELECT_DR,
    TAP_CAPTURE_DR,
    TAP_SHIFT_DR,
    TAP_EXIT1_DR,
    TAP_PAUSE_DR,
    TAP_EXIT2_DR,
    TAP_UPDATE_DR,
    TAP_SELECT_IR,
    TAP_CAPTURE_IR,
    TAP_SHIFT_IR,
    TAP_EXIT1_IR,
    TAP_PAUSE_IR,
    TAP_EXIT2_IR,
    TAP_UPDATE_IR
  } tap_state_e;

  function automatic tap_state_e tap_next(tap_state_e state, bit tms);
    case (state)
      TAP_RESET:      return tms ? TAP_RESET : TAP_IDLE;
      TAP_IDLE:       return tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR:  return tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   return tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   return tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   return tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  return tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR:  return tms ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   return tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   return tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   return tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      default:        return tms ? TAP_SELECT_DR : TAP_IDLE;
    endcase
  endfunction

  class jtag_host;
    virtual tb_jtag_if vif;
    semaphore          lock;
    realtime           half_period = 10.0;
    tap_state_e        state;
    logic [IR_W-1:0]   ir;
    bit                ir_known;
    int unsigned       updates = 0;

    function new(virtual tb_jtag_if vif);
      this.vif = vif;
      lock     = new(1);
      state    = TAP_RESET;
      ir_known = 0;
    endfunction

    // Set TCK in MHz
    function void set_mhz(real mhz);
      half_period = 500.0 / mhz;
    endfunction

    // One TCK cycle: drive while low, sample TDO before the rising edge
    task automatic tick(bit tms, bit tdi, output logic tdo);
      vif.tms = tms;
      vif.tdi = tdi;
      #(half_period);
      tdo = vif.tdo;
      vif.tck = 1'b1;
      if (vif.trst_n === 1'b0) begin
        state    = TAP_RESET;
        ir       = IR_IDCODE;
        ir_known = 1;
      end else begin
        if (state == TAP_UPDATE_DR) updates++;
        state = tap_next(state, tms);
        if (state == TAP_RESET) begin
          ir       = IR_IDCODE;
          ir_known = 1;
        end
      end
      #(half_period);
      vif.tck = 1'b0;
    endtask

    task automatic step(bit tms);
      logic tdo;
      tick(tms, 1'b0, tdo);
    endtask

    task automatic idle(int unsigned cycles);
      lock.get(1);
      repeat (cycles) step(1'b0);
      lock.put(1);
    endtask

    // Five TCKs with TMS high, then Run-Test/Idle
    task automatic tms_reset();
      lock.get(1);
      repeat (5) step(1'b1);
      step(1'b0);
      if (state != TAP_IDLE) tb_error("JTAG host lost the TAP state");
      lock.put(1);
    endtask

    // Hold trst_n low for a few TCKs
    task automatic trst(int unsigned cycles = 3);
      lock.get(1);
      vif.trst_n = 1'b0;
      repeat (cycles) step(1'b0);
      vif.trst_n = 1'b1;
      state    = TAP_RESET;
      ir       = IR_IDCODE;
      ir_known = 1;
      lock.put(1);
    endtask

    // Shift n bits through the selected register, from Run-Test/Idle to
    // Run-Test/Idle
    task automatic shift(bit ir_scan, int unsigned bits, logic [63:0] data_in,
                         output logic [63:0] data_out);
      logic tdo;
      data_out = '0;
      if (state != TAP_IDLE) begin
        step(1'b0);
        if (state != TAP_IDLE) tb_error("JTAG shift started outside Run-Test/Idle");
      end
      step(1'b1);
      if (ir_scan) step(1'b1);
      step(1'b0);
      step(1'b0);
      for (int unsigned i = 0; i < bits; i++) begin
        tick(i == bits - 1, data_in[i], tdo);
        data_out[i] = tdo;
        if ($isunknown(tdo)) tb_error($sformatf("TDO unknown at bit %0d of a scan", i));
      end
      step(1'b1);
      step(1'b0);
    endtask

    task automatic select(logic [IR_W-1:0] code);
      logic [63:0] captured;
      if (ir_known && ir == code) return;
      shift(1, IR_W, 64'(code), captured);
      if (captured[IR_W-1:0] !== 4'b0101)
        tb_error($sformatf("IR capture 0b%04b, expected 0b0101", captured[IR_W-1:0]));
      ir       = code;
      ir_known = 1;

      // Stay two TCKs in Run-Test/Idle after Update-IR
      step(1'b0);
      step(1'b0);
    endtask

    task automatic scan(logic [IR_W-1:0] code, int unsigned bits, logic [63:0] data_in,
                        output logic [63:0] data_out);
      lock.get(1);
      select(code);
      shift(0, bits, data_in, data_out);
      lock.put(1);
    endtask

    // Push a command word, returning the flags captured from the previous push
    task automatic push(logic [63:0] word, output logic [1:0] flags, input int unsigned settle = 8);
      logic [63:0] captured;
      scan(IR_CMD, 64, word, captured);
      flags = captured[1:0];

      // Skip the idle of no length, because waiting for the lock behind
      // another scan would return long after the Update-DR
      if (settle != 0) idle(settle);
    endtask

    task automatic read_result(output logic [63:0] rec);
      scan(IR_RESULT, 64, 64'h0, rec);
    endtask

    task automatic read_status(output logic [31:0] status);
      logic [63:0] captured;
      scan(IR_STATUS, 64, 64'h0, captured);
      status = captured[31:0];
    endtask

    task automatic read_idcode(output logic [31:0] code);
      logic [63:0] captured;
      scan(IR_IDCODE, 32, 64'h0, captured);
      code = captured[31:0];
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // RUN bookkeeping
  // ---------------------------------------------------------------------------

  class run_rec;
    int              id;
    run_args_t       args;
    program_t        prog;
    int unsigned     bgs[$];
    int unsigned     budget;
    int unsigned     pause;
    bit              selected[NUM_MEMS];
    bit              over[NUM_MEMS];
    bit              refuse_forever[NUM_MEMS];
    bit              refuse_first[NUM_MEMS];
    bit              started[NUM_MEMS];
    bit              finished[NUM_MEMS];
    bit              complete[NUM_MEMS];
    bit              failed[NUM_MEMS];
    bit              log_kept[NUM_MEMS];
    int unsigned     log_fails[NUM_MEMS];
    bit              log_overflow[NUM_MEMS];
    longint unsigned start_cycle[NUM_MEMS];
    longint unsigned end_cycle[NUM_MEMS];
    int unsigned     order[NUM_GROUPS][$];
    bit              aborted;
    longint unsigned abort_at;
    bit              done;
    bit              binds;
    longint unsigned push_cycle;
    longint unsigned done_cycle;

    // Re-test pass of REPAIR SOFT, with no command of its own. Each job
    // takes the algorithm, start, pause length and backgrounds of its
    // memory's setting for the pass.
    bit              retest;
    int unsigned     job_alg    [NUM_MEMS];
    int unsigned     job_pause  [NUM_MEMS];
    int unsigned     job_bgs    [NUM_MEMS][$];
    program_t        job_prog   [NUM_MEMS];
    setting_t        job_setting[NUM_MEMS];

    // Signature mode: the setting of the jobs, the memories that run in
    // signature mode or that alg 2 leaves untested, the outcome and signature
    // of each signature job, and the expected signatures as the RUN finds them
    bit              misr;
    setting_t        setting;
    bit              skipped[NUM_MEMS];
    bit              sig_mode[NUM_MEMS];
    jres_code_e      sig_outcome[NUM_MEMS];
    signature_t      signature[NUM_MEMS];
    bit              sig_touched[NUM_MEMS];
    signature_store  sig_store;

    // Weights as they stood at the push, which a CONFIG queued behind the
    // RUN does not change
    bit              weights_kept;
    int unsigned     weight[NUM_MEMS];

    // Microcode writes made before the RUN, in command order
    int unsigned     ucode_writes;

    // Link view at the scheduler's down and up ports, kept when the
    // testbench watches them: edge of each job's last hand-over and of its
    // result, and the abort cycle that stopped the RUN
    longint unsigned handed_at[NUM_MEMS];
    longint unsigned result_at[NUM_MEMS];
    jres_code_e      result_code[NUM_MEMS];
    longint unsigned abort_edge;

    function new(int id);
      this.id = id;
      retest  = 0;
      foreach (selected[m]) begin
        selected[m]       = 0;
        over[m]           = 0;
        refuse_forever[m] = 0;
        refuse_first[m]   = 0;
        started[m]        = 0;
        finished[m]       = 0;
        complete[m]       = 0;
        failed[m]         = 0;
        log_kept[m]       = 0;
        log_fails[m]      = 0;
        log_overflow[m]   = 0;
        start_cycle[m]    = 0;
        end_cycle[m]      = 0;
        handed_at[m]      = 0;
        result_at[m]      = 0;
        result_code[m]    = JR_PASS;
        weight[m]         = 0;
        skipped[m]        = 0;
        sig_mode[m]       = 0;
        sig_outcome[m]    = JR_PASS;
        signature[m]      = '0;
        sig_touched[m]    = 0;
      end
      foreach (job_alg[m]) begin
        job_alg[m]     = 0;
        job_pause[m]   = 0;
        job_setting[m] = '0;
      end
      misr      = 0;
      setting   = '0;
      sig_store = null;
      ucode_writes = 0;
      abort_edge = 0;
      weights_kept = 0;
      aborted  = 0;
      abort_at = 0;
      done    = 0;
    endfunction

    // Algorithm and setting of a memory's job
    function int unsigned alg_of(int unsigned m);
      return retest ? job_alg[m] : args.alg;
    endfunction

    function setting_t setting_of_job(int unsigned m);
      return retest ? job_setting[m] : setting;
    endfunction
  endclass

  // One command waiting for its completion record
  class cmd_rec;
    word64_t     word;
    int unsigned opcode;
    rcode_e      code;
    bit          is_abort;
    bit          must_abort;
    run_rec      run;
    int          diag_mem;
    word64_t     diag_expected[$];
    bit          diag_started;
    int unsigned diag_entries;
    int unsigned diag_fails;
    bit          diag_overflow;
    bit          config_apply;
    int unsigned config_addr;
    logic [31:0] config_data;
    bit          seen;
    bit          killed;
    word64_t     completion_seen;
    bit          completed;
    int unsigned diag_got_entries;
    longint unsigned push_cycle;

    // CONFIG applied to the shadows at its push, with the values it replaced
    bit          config_pushed;
    int unsigned config_old[8];

    // Microcode CONFIG counted as a write at its push
    bit          ucode_counted;

    // Analysis, repair and fuse commands
    bit          repair_op;
    word64_t     repair_records[$];
    word64_t     repair_expected;
    logic [51:0] payload_mask;
    int unsigned fuse_first;
    logic [15:0] fuse_words[$];
    bit          fuse_fail_expected;
    int unsigned fuse_pulse_mark;

    // SIGNATURE, and the SIGNATURE records of a DIAG whose last signature a
    // stop may or may not have left valid
    int          sig_mem;
    int unsigned sig_chunk;
    bit          diag_sig_known;
    bit          diag_streamed;
    bit          diag_matched;
    word64_t     diag_sig_optional[$];
    int unsigned diag_sig_got;
    int unsigned diag_sig_records;

    function new(word64_t word);
      this.word    = word;
      opcode       = int'(word[63:60]);
      code         = RC_OK;
      is_abort     = 0;
      must_abort   = 0;
      run          = null;
      diag_mem     = -1;
      diag_started = 0;
      diag_entries = 0;
      config_apply = 0;
      seen         = 0;
      killed       = 0;
      completed    = 0;
      completion_seen = '0;
      diag_got_entries = 0;
      diag_fails   = 0;
      diag_overflow = 0;
      config_pushed = 0;
      ucode_counted = 0;
      repair_op    = 0;
      payload_mask = '1;
      fuse_fail_expected = 0;
      sig_mem      = -1;
      sig_chunk    = 0;
      diag_sig_known = 1;
      diag_streamed  = 0;
      diag_matched   = 0;
      diag_sig_got   = 0;
      diag_sig_records = 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Memory agent: functional master and port monitor of one memory
  // ---------------------------------------------------------------------------

  typedef enum int {
    FM_IDLE,
    FM_RANDOM,
    FM_HOLD,
    FM_BUSY_ONLY
  } func_mode_e;

  typedef struct {
    longint unsigned due;
    bit              test;
    int unsigned     addr;
    word_t           expected;
    word_t           model;
    bit              check_model;
    word_t           shadow;
    bit              shadow_known;
    bit              fault_free;
    int unsigned     element;
    int unsigned     bg;
  } pending_read_t;

  class mem_agent;
    tb_env           env;
    int unsigned     mem;
    int unsigned     group;
    int unsigned     collar;
    int unsigned     words;
    int unsigned     latency;
    word_t           mask;

    // Functional master
    func_mode_e      mode;
    int unsigned     rate_percent;
    int unsigned     hot_addrs[$];
    bit              req;
    bit              we;
    int unsigned     addr;
    word_t           wdata;
    bit              paused;
    bit              scripted;
    longint unsigned ops_checked;
    longint unsigned reads_checked;
    longint unsigned func_reads;
    longint unsigned func_writes;
    longint unsigned held_cycles;

    // Port view, with an independent faulty-memory model that sees every access
    ref_memory       refmem;
    word_t           shadow[int unsigned];
    pending_read_t   pending[$];
    bit              prev_busy;
    bit              prev_req;
    bit              busy;

    // Test job
    march_iter       iter;
    run_rec          run;
    bit              job_failed;
    int unsigned     job_fails;
    int unsigned     weight_held;
    longint unsigned job_start;
    longint unsigned last_op_cycle;
    bit              last_op_write;
    longint unsigned ended_ops;
    bit              ended_on_read;
    int unsigned     jobs_done;
    longint unsigned test_ops;

    // Distinct fail points of the job, analysed once its last read is checked
    point_t          job_points[$];
    bit              point_seen[point_t];
    bit              analysis_due;

    // With the image taken at the job result: the analysed job waiting for
    // its result, and a result that came first
    bit              image_waiting;
    run_rec          image_run;
    point_t          image_points[$];
    bit              result_early;
    bit              result_counts;

    // Signature job: the register folded from the model's read words. A
    // memory without compare data reads back through the port's scramble.
    bit              no_compare;
    bit              sig_job;
    signature_t      job_signature;
    int unsigned     job_folds;

    // Element cost
    bit              have_element;
    longint unsigned element_first;
    int unsigned     element_ops;
    int unsigned     element_index;
    int              worst_overhead;
    string           worst_text;
    int unsigned     elements_measured;

    function new(tb_env env, int unsigned mem);
      this.env     = env;
      this.mem     = mem;
      group        = group_of(mem);
      collar       = collar_of(mem);
      words        = mem_words(mem);
      latency      = mem_latency(mem);
      mask         = mem_mask(mem);
      mode         = FM_IDLE;
      rate_percent = 20;
      req          = 0;
      we           = 0;
      addr         = 0;
      wdata        = '0;
      paused       = 0;
      scripted     = 0;
      prev_busy    = 0;
      prev_req     = 0;
      busy         = 0;
      iter         = null;
      run          = null;
      worst_overhead    = -1000000;
      elements_measured = 0;
      func_reads   = 0;
      ops_checked  = 0;
      reads_checked = 0;
      func_writes  = 0;
      held_cycles  = 0;
      for (int i = 0; i < 6; i++) hot_addrs.push_back(random_addr(mem));
      refmem = new(cfg_geom(mem));
      no_compare    = !mem_compare(mem);
      sig_job       = 0;
      job_signature = '0;
      job_folds     = 0;
    endfunction

    // What the read port adds to the stored word
    function word_t scramble(int unsigned address);
      return no_compare ? (read_scramble(address) & mask) : '0;
    endfunction

    function bit fault_free();
      return refmem.fault_count() == 0;
    endfunction

    // Copy the memory contents into the reference once the power-on reset is over
    function void sync_reference();
      if (!sram_registry.exists(mem)) return;
      for (int unsigned i = 0; i < words; i++) begin
        int unsigned address = linear_addr(mem, i, 0);
        refmem.write(address, sram_registry[mem].peek(address));
      end
    endfunction

    function void inject(fault_t fault);
      if (sram_registry.exists(mem)) sram_registry[mem].inject(fault);
      void'(refmem.inject(fault));
      forget();
    endfunction

    function void clear_faults();
      if (sram_registry.exists(mem)) sram_registry[mem].clear_faults();
      refmem.clear_faults();
    endfunction

    // Choose the next functional request after the current one was served
    function void next_request();
      int unsigned pick;
      req = 0;

      // One request placed by a test on a chosen cycle
      if (scripted) begin
        scripted = 0;
        req   = 1;
        addr  = hot_addrs[$urandom_range(hot_addrs.size() - 1)];
        we    = !shadow.exists(addr) || ($urandom_range(1) == 0);
        wdata = random_word();
        return;
      end
      if (paused || mode == FM_IDLE) return;
      if (mode == FM_HOLD) begin
        req   = 1;
        addr  = hot_addrs[0];
        we    = !shadow.exists(addr);
        wdata = random_word() & mask;
        return;
      end
      if (mode == FM_BUSY_ONLY && !busy) return;
      if ($urandom_range(99) >= rate_percent) return;
      pick  = hot_addrs[$urandom_range(hot_addrs.size() - 1)];
      req   = 1;
      addr  = pick;
      we    = !shadow.exists(pick) || ($urandom_range(2) == 0);
      wdata = random_word();
    endfunction

    // The new mode takes effect with the next request
    function void set_mode(func_mode_e new_mode, int unsigned rate = 20);
      mode         = new_mode;
      rate_percent = rate;
    endfunction

    // Called at every rising edge of clk with the values just before it
    function void sample(bit rst_n, logic busy_in, logic freq, logic fwe, logic [ADDR_W-1:0] faddr,
                         word_t fwdata, logic ce, logic mem_we, logic [ADDR_W-1:0] maddr,
                         word_t mwdata, word_t rdata, word_t func_rdata);
      bit served;
      refmem.now = cycle;

      // Read data due at this edge
      while (pending.size() > 0 && pending[0].due <= cycle) begin
        check_read(pending[0], rdata);
        void'(pending.pop_front());
      end
      if (func_rdata !== rdata)
        tb_error($sformatf("mem %0d: func_rdata differs from mem_rdata", mem));

      if (!env.armed) begin
        prev_busy = 0;
        prev_req  = freq;
        next_request();
        return;
      end
      if ($isunknown(busy_in)) begin
        tb_error($sformatf("mem %0d: func_busy unknown", mem));
        return;
      end
      busy = busy_in;

      // Entry and exit of test mode
      if (busy && !prev_busy) begin
        if (prev_req)
          tb_error($sformatf("mem %0d: test mode entered in a cycle with func_req high", mem));
        if (!rst_n) tb_error($sformatf("mem %0d: test mode entered during rst_n", mem));
        env.job_started(this);
      end
      if (!busy && prev_busy) env.job_ended(this);

      // Light mode follows test mode only, for the long schedule runs
      if (env.light) begin
        prev_busy = busy;
        prev_req  = freq;
        return;
      end

      // A request passes while the memory is functional. During rst_n the
      // memory port shows whether the collar let it through.
      served = 0;
      if (!busy) begin
        if (rst_n || env.check_port_in_reset)
          check_functional_port(freq, fwe, faddr, fwdata, ce, mem_we, maddr, mwdata);
        served = freq && (rst_n || ce === 1'b1);
      end else begin
        if (freq) held_cycles++;
        if (ce === 1'b1) test_operation(mem_we, maddr, mwdata);
        else if (ce !== 1'b0) tb_error($sformatf("mem %0d: mem_ce unknown in test mode", mem));
      end

      // Functional access completes
      if (served) begin
        if (fwe) begin
          shadow[int'(faddr)] = fwdata & mask;
          refmem.write(int'(faddr), fwdata);
          func_writes++;
        end else begin
          pending_read_t read;
          read.due         = cycle + latency;
          read.test        = 0;
          read.addr        = int'(faddr);
          read.expected    = shadow.exists(int'(faddr)) ?
              (shadow[int'(faddr)] ^ scramble(int'(faddr))) : '0;
          read.model       = refmem.read(int'(faddr)) ^ scramble(int'(faddr));
          read.check_model = 1;
          read.shadow_known = shadow.exists(int'(faddr));
          read.shadow      = read.expected;
          read.fault_free  = fault_free();
          read.element     = 0;
          read.bg          = 0;
          pending.push_back(read);
          func_reads++;
        end
      end

      prev_busy = busy;
      prev_req  = freq;

      // Choose what to drive next. A request that was not served is held.
      if (served || !freq) next_request();
      else if (!busy && !rst_n && mode == FM_IDLE) req = 0;
    endfunction

    function void check_functional_port(logic freq, logic fwe, logic [ADDR_W-1:0] faddr,
                                        word_t fwdata, logic ce, logic mem_we,
                                        logic [ADDR_W-1:0] maddr, word_t mwdata);
      if (ce !== freq) begin
        tb_error($sformatf("mem %0d: mem_ce %b while func_req %b outside test mode", mem, ce, freq));
        return;
      end
      if (!freq) return;
      if (mem_we !== fwe || maddr !== faddr || (fwe && ((mwdata ^ fwdata) & mask) != 0))
        tb_error($sformatf(
                 "mem %0d: functional access not passed through (we %b addr 0x%0h, expected we %b addr 0x%0h)",
                 mem, mem_we, maddr, fwe, faddr));
    endfunction

    // Compare one test operation with the next expected one
    function void test_operation(logic mem_we, logic [ADDR_W-1:0] maddr, word_t mwdata);
      march_op_t op;
      test_ops++;
      ops_checked++;
      if (iter == null) begin
        tb_error($sformatf("mem %0d: memory operation in test mode with no job", mem));
        return;
      end
      if (run == null) env.infield.operation(this, mem_we, int'(maddr));
      if (iter.write_back(mem_we, int'(maddr), mwdata)) begin
        shadow[int'(maddr)] = mwdata & mask;
        refmem.write(int'(maddr), mwdata);
        return;
      end
      if (!iter.next(op)) begin
        tb_error($sformatf("mem %0d: memory operation after the last one of the job", mem));
        return;
      end
      if (mem_we !== 1'(op.write) || maddr !== ADDR_W'(op.addr)) begin
        tb_error($sformatf(
                 "mem %0d: operation %0d is %s 0x%0h, expected %s 0x%0h (element %0d bg %0d op %0d)",
                 mem, iter.issued - 1, mem_we ? "write" : "read", maddr,
                 op.write ? "write" : "read", op.addr, op.element, op.bg, op.op_index));
        iter = null;
        return;
      end
      if (op.first) measure_element(op);
      if (op.after_pause && iter.issued > 1 && cycle - last_op_cycle - 1 != op.idle_before)
        tb_error($sformatf("mem %0d: %0d idle cycles before element %0d, expected %0d for its pauses",
                           mem, cycle - last_op_cycle - 1, op.element, op.idle_before));
      last_op_cycle = cycle;
      last_op_write = op.write;
      if (op.write) begin
        if (mwdata !== op.data)
          tb_error($sformatf("mem %0d: write data 0x%0h at 0x%0h, expected 0x%0h (element %0d bg %0d)",
                             mem, mwdata, op.addr, op.data, op.element, op.bg));
        shadow[op.addr] = mwdata & mask;
        refmem.write(op.addr, mwdata);
      end else begin
        pending_read_t read;
        read.due         = cycle + latency;
        read.test        = 1;
        read.addr        = op.addr;
        read.expected    = op.data;
        read.model       = refmem.read(op.addr) ^ scramble(op.addr);
        read.check_model = 1;
        read.shadow_known = shadow.exists(op.addr);
        read.shadow      = read.shadow_known ? (shadow[op.addr] ^ scramble(op.addr)) : '0;
        read.fault_free  = fault_free();
        read.element     = op.element;
        read.bg          = op.bg;
        if (op.save) begin
          iter.saved     = read.model & mask;
          iter.save_addr = op.addr;
          read.test      = 0;
          read.expected  = read.shadow;
        end
        pending.push_back(read);
      end
    endfunction

    function void measure_element(march_op_t op);
      if (have_element && !op.after_pause) begin
        longint cost;
        int     overhead;
        cost     = longint'(cycle - element_first);
        overhead = int'(cost) - int'(element_ops * words);
        elements_measured++;
        if (overhead > worst_overhead) begin
          worst_overhead = overhead;
          worst_text = $sformatf("mem %0d (%0d words) element %0d of %0d ops: %0d cycles",
                                 mem, words, element_index, element_ops, cost);
        end
      end
      have_element  = 1;
      element_first = cycle;
      element_ops   = op.ops;
      element_index = op.element;
    endfunction

    function void check_read(pending_read_t read, word_t rdata);
      word_t seen;
      word_t map;
      seen = rdata & mask;
      reads_checked++;

      // Fold the model's word, so that the signature never comes from the design
      if (read.test && sig_job) begin
        job_signature = signature_fold(job_signature, read.model & mask);
        job_folds++;
      end
      if (read.check_model && seen !== read.model) begin
        tb_error($sformatf("mem %0d: read of 0x%0h returned 0x%0h at latency %0d, the reference memory predicts 0x%0h",
                           mem, read.addr, seen, latency, read.model));
        return;
      end
      if (!read.test) begin
        if (read.shadow_known && read.fault_free && seen !== read.expected)
          tb_error($sformatf("mem %0d: functional read of 0x%0h returned 0x%0h, last written 0x%0h",
                             mem, read.addr, seen, read.expected));
        return;
      end
      if (read.shadow_known && read.fault_free && seen !== read.shadow)
        tb_error($sformatf("mem %0d: fault-free memory read 0x%0h at 0x%0h, last written 0x%0h",
                           mem, seen, read.addr, read.shadow));
      if (sig_job) return;
      map = (read.expected ^ seen) & mask;
      if (map != 0) begin
        add_points(read.addr, map);
        job_failed = 1;
        job_fails++;
        env.add_fail(this, read.addr, map, read.element, read.bg);
      end
    endfunction

    function void start_job(run_rec run, int unsigned weight);
      this.run    = run;
      if (run.retest) iter = new(mem, run.job_prog[mem], run.job_bgs[mem], run.job_pause[mem]);
      else iter = new(mem, run.prog, run.bgs, run.pause);
      iter.transparent = (run.alg_of(mem) == ALG_TRANSPARENT);
      job_failed  = 0;
      job_fails   = 0;
      job_start   = cycle;
      test_ops    = 0;
      weight_held = weight;
      have_element = 0;
      sig_job       = run.sig_mode[mem];
      job_signature = '0;
      job_folds     = 0;
      job_points.delete();
      point_seen.delete();
      analysis_due = 0;
      image_waiting = 0;
      result_early  = 0;
    endfunction

    function void add_points(int unsigned address, word_t map);
      for (int unsigned b = 0; b < MAX_WIDTH; b++) begin
        point_t point;
        if (!map[b]) continue;
        point.line      = 14'(row_line(cfg_geom(mem), address));
        point.bit_index = 8'(b);
        if (point_seen.exists(point)) continue;
        point_seen[point] = 1;
        job_points.push_back(point);
      end
    endfunction

    function bit reads_pending();
      foreach (pending[i]) if (pending[i].test) return 1;
      return 0;
    endfunction

    // Forget the contents after a power-up of the memory or a test that did
    // not follow the expected stream
    function void forget();
      shadow.delete();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Environment and scoreboard
  // ---------------------------------------------------------------------------

  typedef enum int {
    READ_APB,
    READ_JTAG
  } reader_e;

  class tb_env;
    apb_master       apb;
    jtag_host        jtag;
    mem_agent        agents[NUM_MEMS];
    group_log        logs[NUM_GROUPS];

    bit              armed;
    bit              check_port_in_reset;
    bit              allow_unreachable;
    bit              light;

    // In-field mode, checked once its unit is built
    infield_model    infield;
    bit              infield_built;
    bit              infield_abort_held;

    // Register shadows
    int unsigned     weights[NUM_MEMS];
    int unsigned     budget_reg;
    int unsigned     pause_reg;
    int unsigned     watchdog_reg;
    logic [17:0]     ucode[UCODE_DEPTH];
    bit              ucode_written[UCODE_DEPTH];
    int unsigned     result_outcome[NUM_MEMS];
    int unsigned     result_fails[NUM_MEMS];
    bit              result_overflow[NUM_MEMS];
    bit              result_known[NUM_MEMS];
    bit              result_full[NUM_MEMS];

    // Commands and records
    cmd_rec          cmd_q[$];
    run_rec          runs[$];
    int              next_run_id;
    int unsigned     status_pending;
    word64_t         status_records[$];
    bit              collector_on;
    reader_e         reader;
    int unsigned     poll_gap;
    longint unsigned records;
    longint unsigned last_record_cycle;
    longint unsigned last_completion_cycle;
    longint unsigned abort_cycle;
    int unsigned     abort_grace;
    int unsigned     aborts_pending;
    bit              check_order;
    diag_point_t     diag_points[NUM_MEMS][$];
    int unsigned     started_order[NUM_GROUPS][$];

    // STATUS and ABORT records while a test holds the result FIFO unread
    bypass_path      bypass;
    bit              results_held;

    // Scheduler-to-link view, fed by the testbench's port monitor. With
    // link_view set, an aborted RUN is checked exactly from the hand-overs
    // and results seen there.
    bit              link_view;
    longint unsigned handovers[NUM_MEMS][$];
    longint unsigned results[NUM_MEMS][$];
    jres_code_e      result_codes[NUM_MEMS][$];

    // Options of the mixed command streams. With config_at_push a CONFIG
    // applies to the shadows when it is pushed, so that commands queued
    // behind it are predicted with its value, and is undone when it
    // completes ABORTED. With image_at_result a job changes the repair image
    // when its result reaches the scheduler before the abort cycle (link
    // view), not when its collar leaves test mode.
    bit              config_at_push;
    bit              image_at_result;

    // Fail log entries of a memory whose job was stopped with a fault or a
    // failing read in it. A failing read returned after the stop may or may
    // not be logged, so DIAG of such a memory is avoided until its group's
    // log is cleared.
    bit              log_uncertain[NUM_MEMS];

    // Completion records as the scheduler first offers them to the host,
    // with the edge of that cycle
    word64_t         offer_words[$];
    longint unsigned offer_edges[$];

    // Power
    int unsigned     drawn;
    int unsigned     drawn_peak;
    bit              measuring;
    longint unsigned measure_cycles;
    longint unsigned measure_sum;
    int unsigned     measure_budget;

    // Repair image, analysis and fuses
    repair_model     rep;
    bit              repair_built;
    bit              repair_busy;
    bit              repair_settling;
    bit              fuse_reloading;
    repair_port_t    port_seen[NUM_MEMS];
    int unsigned     fuse_prog_reg;
    int unsigned     fuse_sense_reg;
    logic [31:0]     fuse_retry_reg;
    int unsigned     fuse_failed_loads;
    bit              soft_running;
    run_rec          soft_runs[$];

    // REPAIR SOFT stopped by rst_n: every collar holds the allocation of
    // before the command or the one that its shift carried
    bit              soft_cut;
    alloc_t          soft_before[NUM_MEMS];
    bit              soft_flagged[NUM_MEMS];

    // Signature mode: the expected signatures as every command pushed so far
    // leaves them, each memory's last signature, and the SIG registers.
    // Where a stop leaves a value open, its known flag is clear.
    signature_store  sig_pushed;
    signature_t      sig_last[NUM_MEMS];
    bit              sig_last_valid[NUM_MEMS];
    bit              sig_last_matched[NUM_MEMS];
    bit              sig_last_known[NUM_MEMS];
    bit              sig_fail[NUM_MEMS];
    setting_t        sig_setting[NUM_MEMS];
    bit              sig_setting_known[NUM_MEMS];
    bit              sig_reg_known[NUM_MEMS];

    // Microcode writes made before the failing signature job that set each
    // flag. A compare job of alg 3 covers the failing setting only with the
    // same count. Where a stop left the flag open, the count is not known.
    int unsigned     sig_writes[NUM_MEMS];
    bit              sig_writes_known[NUM_MEMS];

    // Groups that a test has made unreachable
    bit              group_down[NUM_GROUPS];

    function new(virtual tb_apb_if apb_vif, virtual tb_jtag_if jtag_vif);
      rep  = new();
      sig_pushed = new();
      repair_built      = 0;
      repair_busy       = 0;
      repair_settling   = 0;
      fuse_reloading    = 0;
      fuse_failed_loads = 0;
      soft_running      = 0;
      soft_cut          = 0;
      foreach (port_seen[m]) port_seen[m] = '0;
      apb  = new(apb_vif);
      jtag = new(jtag_vif);
      foreach (agents[m]) agents[m] = new(this, m);
      foreach (logs[g]) logs[g] = new();
      armed               = 0;
      check_port_in_reset = 0;
      allow_unreachable   = 0;
      light               = 0;
      link_view           = 0;
      config_at_push      = 0;
      image_at_result     = 0;
      foreach (log_uncertain[m]) log_uncertain[m] = 0;
      infield             = new(this);
      infield_built       = 0;
      infield_abort_held  = 0;
      next_run_id         = 0;
      status_pending      = 0;
      collector_on        = 0;
      reader              = READ_APB;
      poll_gap            = 4;
      records             = 0;
      abort_grace         = 64;
      aborts_pending      = 0;
      check_order         = 1;
      results_held        = 0;
      bypass              = null;
      measuring           = 0;
      drawn_peak          = 0;
      reset_shadows();
    endfunction

    // Register values at the end of rst_n
    function void reset_shadows();
      foreach (weights[m]) weights[m] = mem_default_weight(m);
      budget_reg = DEFAULT_BUDGET;
      pause_reg  = DEFAULT_PAUSE;
      watchdog_reg = 65535;
      fuse_prog_reg  = DEFAULT_FUSE_PROG;
      fuse_sense_reg = DEFAULT_FUSE_SENSE;
      fuse_retry_reg = 32'h33;
      if (efuse_registry != null) begin
        efuse_registry.prog_cycles  = fuse_prog_reg;
        efuse_registry.sense_cycles = fuse_sense_reg;
      end
      foreach (ucode[e]) begin
        ucode[e]         = '0;
        ucode_written[e] = 0;
      end
      foreach (result_outcome[m]) begin
        result_outcome[m]  = MO_NONE;
        result_fails[m]    = 0;
        result_overflow[m] = 0;
        result_known[m]    = 1;
        result_full[m]     = 1;
      end
      foreach (logs[g]) begin
        logs[g].clear();
        logs[g].run_id = -1;
      end
      signature_reset();
    endfunction

    // rst_n clears every written flag, last signature and signature-fail flag
    function void signature_reset();
      sig_pushed.clear();
      foreach (sig_last[m]) begin
        sig_last[m]          = '0;
        sig_last_valid[m]    = 0;
        sig_last_matched[m]  = 0;
        sig_last_known[m]    = 1;
        sig_fail[m]          = 0;
        sig_setting[m]       = '0;
        sig_setting_known[m] = 1;
        sig_reg_known[m]     = 1;
        sig_writes[m]        = 0;
        sig_writes_known[m]  = 1;
      end
      foreach (group_down[g]) group_down[g] = 0;
    endfunction

    // Everything in flight is lost at rst_n
    function void lose_commands();
      cmd_q.delete();
      foreach (runs[i]) begin
        runs[i].aborted = 1;
        runs[i].done    = 1;
      end
      runs.delete();
      status_pending = 0;
      aborts_pending = 0;
      results_held   = 0;
      soft_cut       = soft_running;
      repair_busy    = soft_cut;
      soft_running   = 0;
      soft_runs.delete();
      if (efuse_registry != null) efuse_registry.allowed = 0;
      infield.reset();
    endfunction

    // -------------------------------------------------------------------------
    // Command validity, written from the INVALID rules
    // -------------------------------------------------------------------------

    function rcode_e classify(word64_t word);
      int unsigned op = int'(word[63:60]);
      bit by_mem;
      int unsigned alg;
      int unsigned start;
      if (!(op inside {[1 : 11]})) return RC_INVALID;
      by_mem = (op == OP_RUN) && word[CF_BY_MEM];
      if ((word & ~field_mask(opcode_e'(op), by_mem)) != 0) return RC_INVALID;
      alg   = int'(word[CF_ALG_LSB+:2]);
      start = int'(word[CF_START_LSB+:5]);
      case (op)
        OP_RUN: begin
          if (by_mem) begin
            if (word[CF_MEM_LSB+:7] >= NUM_MEMS) return RC_INVALID;
          end else if (!groups_valid(int'(word[CF_GROUPS_LSB+:8]))) return RC_INVALID;
          if (alg == ALG_TRANSPARENT) begin
            if (!word[CF_BG_ALL]) return RC_INVALID;
            if (word[1]) return RC_INVALID;
          end else begin
            if (!word[CF_BG_ALL] && word[CF_BG_LSB+:9] == 0) return RC_INVALID;
            if ((word[CF_BG_LSB+:9] >> NUM_BG) != 0) return RC_INVALID;
          end
          if (!algorithm_valid(alg, start)) return RC_INVALID;
          return RC_OK;
        end
        OP_DIAG: begin
          if (word[CF_MEM_LSB+:7] >= NUM_MEMS) return RC_INVALID;
          return RC_OK;
        end
        OP_ANALYZE: begin
          if (!groups_valid(int'(word[CF_GROUPS_LSB+:8]))) return RC_INVALID;
          return repair_built ? RC_OK : RC_NOT_AVAILABLE;
        end
        OP_INFIELD: begin
          if (!algorithm_valid(alg, start)) return RC_INVALID;
          if (!infield_built) return RC_NOT_AVAILABLE;
          return infield.command_valid(word) ? RC_OK : RC_INVALID;
        end
        OP_REPAIR_SOFT, OP_FUSE_PROGRAM, OP_FUSE_LOAD:
        return repair_built ? RC_OK : RC_NOT_AVAILABLE;
        OP_CONFIG: begin
          if (!config_writable(int'(word[CF_REG_LSB+:12]), word[31:0])) return RC_INVALID;
          return RC_OK;
        end
        OP_SIGNATURE: return signature_valid(word) ? RC_OK : RC_INVALID;
        default: return RC_OK;
      endcase
    endfunction

    // SIGNATURE rules: memory in range, a data chunk below SIG_CHUNKS within
    // the width, a key of alg 0, 1 or 3 with a background mask in range
    function bit signature_valid(word64_t word);
      int unsigned mem   = int'(word[54:48]);
      int unsigned chunk = int'(word[56:55]);
      logic [47:0] data  = word[47:0];
      if (mem >= NUM_MEMS) return 0;
      if (chunk != KEY_CHUNK) begin
        if (chunk >= SIGNATURE_CHUNKS) return 0;
        for (int unsigned i = 0; i < SIGNATURE_CHUNK; i++)
          if (data[i] && chunk * SIGNATURE_CHUNK + i >= MAX_WIDTH) return 0;
        return 1;
      end
      if (data[47:16] != 0) return 0;
      if (data[15:14] == 2'd2) return 0;
      if (data[15:14] != 2'd3 && data[13:9] != 0) return 0;
      if (data[8:0] == 0) return 0;
      return (data[8:0] >> NUM_BG) == 0;
    endfunction

    function bit groups_valid(int unsigned groups);
      if (groups == 0) return 0;
      if (groups == 8'hFF) return 1;
      return (groups >> NUM_GROUPS) == 0;
    endfunction

    function bit algorithm_valid(int unsigned alg, int unsigned start);
      if (alg != ALG_USER) return start == 0;
      for (int unsigned e = start; e < UCODE_DEPTH; e++) begin
        if (!ucode_written[e]) return 0;
        if (ucode[e][17]) return 1;
      end
      return 0;
    endfunction

    function bit config_writable(int unsigned addr, logic [31:0] data);
      if (addr[1:0] != 0) return 0;
      if (addr == REG_WATCHDOG) return watchdog_setting_valid(data);
      if (addr inside {REG_BUDGET, REG_PAUSE, REG_WATCHDOG, REG_FUSE_PROG, REG_FUSE_SENSE,
                       REG_FUSE_RETRY, REG_FAULT})
        return 1;
      if (addr >= REG_WEIGHT_BASE && addr < REG_WEIGHT_BASE + 4 * (NUM_MEMS / 8)) begin
        for (int j = 0; j < 8; j++) if (data[4*j+:4] == 0) return 0;
        return 1;
      end
      if (addr >= REG_UCODE_BASE && addr < REG_UCODE_BASE + 4 * UCODE_DEPTH) return 1;
      return 0;
    endfunction

    // Apply a configuration write to the shadows
    function void apply_config(int unsigned addr, logic [31:0] data);
      if (addr == REG_BUDGET) budget_reg = data[7:0];
      else if (addr == REG_PAUSE) pause_reg = data[23:0];
      else if (addr == REG_WATCHDOG) watchdog_reg = data[23:0];
      else if (addr inside {REG_FUSE_PROG, REG_FUSE_SENSE, REG_FUSE_RETRY})
        fuse_timing(addr, data);
      else if (addr >= REG_WEIGHT_BASE && addr < REG_WEIGHT_BASE + 4 * (NUM_MEMS / 8)) begin
        int unsigned w = (addr - REG_WEIGHT_BASE) / 4;
        for (int j = 0; j < 8; j++) weights[8*w+j] = data[4*j+:4];
      end else if (addr >= REG_UCODE_BASE && addr < REG_UCODE_BASE + 4 * UCODE_DEPTH) begin
        int unsigned e = (addr - REG_UCODE_BASE) / 4;
        ucode[e]         = data[17:0];
        ucode_written[e] = 1;
      end
    endfunction

    function program_t user_program(int unsigned start);
      program_t prog;
      for (int unsigned e = start; e < UCODE_DEPTH; e++) begin
        prog.push_back(instr_t'(ucode[e]));
        if (ucode[e][17]) break;
      end
      return prog;
    endfunction

    function logic [31:0] weight_word(int unsigned index);
      logic [31:0] word = '0;
      for (int j = 0; j < 8; j++) word[4*j+:4] = 4'(weights[8*index+j]);
      return word;
    endfunction

    // -------------------------------------------------------------------------
    // Issuing commands
    // -------------------------------------------------------------------------

    task automatic push_apb(word64_t word, output bit error);
      bit error_lo;
      apb.write(REG_CMD_LO, word[31:0], error_lo);
      if (error_lo) tb_error("APB write of CMD_LO answered pslverr");
      apb.write(REG_CMD_HI, word[63:32], error);
    endtask

    task automatic push_jtag(word64_t word, output logic [1:0] flags);
      jtag.push(word, flags);
    endtask

    // Register the expectation of a command just pushed
    function cmd_rec expect_command(word64_t word, longint unsigned abort_delay = 0);
      cmd_rec cmd = new(word);
      rcode_e kind;
      cmd.push_cycle = cycle;
      kind = infield.busy_filter(word, classify(word));
      if (results_held && !(cmd.opcode inside {OP_STATUS, OP_ABORT} && kind == RC_OK))
        tb_error($sformatf("command 0x%016h pushed while the results are held", word));
      if (cmd.opcode == OP_STATUS && kind == RC_OK) begin
        if (!bypass_request(BYPASS_STATUS)) return cmd;
        status_pending++;
        infield.status_pushed();
        return cmd;
      end
      if (cmd.opcode == OP_ABORT && kind == RC_OK) begin
        bit recorded = bypass_request(BYPASS_ABORT);
        cmd.is_abort = 1;
        abort_cycle  = cycle + abort_delay;
        signature_stops();
        foreach (runs[i]) begin
          if (runs[i].done || runs[i].aborted) continue;
          runs[i].aborted  = 1;
          runs[i].abort_at = cycle + abort_delay;
        end
        if (!infield_abort_held) infield.abort();
        if (recorded) begin
          aborts_pending++;
          cmd_q.push_back(cmd);
        end
        return cmd;
      end
      cmd.code = kind;
      if (kind == RC_OK && cmd.opcode == OP_RUN) cmd.run = new_run(word);
      if (kind == RC_OK && cmd.opcode == OP_DIAG) cmd.diag_mem = int'(word[CF_MEM_LSB+:7]);
      if (kind == RC_OK && cmd.opcode == OP_INFIELD) infield.begin_mode(word);
      if (kind == RC_OK && cmd.opcode == OP_SIGNATURE) signature_pushed(cmd);
      if (kind == RC_OK && cmd.opcode == OP_CONFIG && word[CF_REG_LSB+:12] >= REG_UCODE_BASE &&
          word[CF_REG_LSB+:12] < REG_UCODE_BASE + 4 * UCODE_DEPTH) begin
        microcode_written();
        cmd.ucode_counted = 1;
      end
      if (kind == RC_OK && cmd.opcode inside {OP_ANALYZE, OP_REPAIR_SOFT, OP_FUSE_PROGRAM,
                                              OP_FUSE_LOAD})
        repair_issue(cmd);
      if (kind == RC_OK && cmd.opcode == OP_CONFIG) begin
        cmd.config_apply = 1;
        cmd.config_addr  = int'(word[CF_REG_LSB+:12]);
        cmd.config_data  = word[31:0];
        if (config_at_push) begin
          config_save(cmd);
          apply_config(cmd.config_addr, cmd.config_data);
          cmd.config_pushed = 1;
        end
      end
      cmd_q.push_back(cmd);
      return cmd;
    endfunction

    // A SIGNATURE runs after every command pushed before it, so its chunk
    // enters the expected signatures at the push. An unreachable group takes
    // nothing.
    function void signature_pushed(cmd_rec cmd);
      cmd.sig_mem   = int'(cmd.word[54:48]);
      cmd.sig_chunk = int'(cmd.word[56:55]);
      if (group_down[group_of(cmd.sig_mem)]) begin
        cmd.code = RC_NOT_TESTED;
        return;
      end
      sig_pushed.write(cmd.sig_mem, cmd.sig_chunk, cmd.word[47:0]);
    endfunction

    // ABORT or a fault may or may not let a SIGNATURE or a microcode CONFIG
    // still outstanding write, so the memories they touch are uncertain until
    // a later SIGNATURE writes them again
    function void signature_stops();
      foreach (cmd_q[i]) begin
        if (cmd_q[i].is_abort || cmd_q[i].code != RC_OK) continue;
        if (cmd_q[i].opcode == OP_SIGNATURE)
          sig_pushed.uncertain[cmd_q[i].sig_mem][cmd_q[i].sig_chunk] = 1'b1;
        if (cmd_q[i].opcode == OP_CONFIG && cmd_q[i].config_addr >= REG_UCODE_BASE &&
            cmd_q[i].config_addr < REG_UCODE_BASE + 4 * UCODE_DEPTH)
          foreach (sig_pushed.key[m])
            if (sig_pushed.key[m][15:14] == 2'd3) sig_pushed.uncertain[m][KEY_CHUNK] = 1'b1;
      end
    endfunction

    // Whether a STATUS or ABORT request gives a record. While the results are
    // held the path model decides. Otherwise the reader's timing is not
    // known, so a request is only sure of its record while fewer than the
    // count limit of its kind are outstanding.
    function bit bypass_request(bypass_kind_e kind);
      int unsigned outstanding = (kind == BYPASS_STATUS) ? status_pending : aborts_pending;
      if (results_held) return bypass.request(kind);
      if (outstanding >= BYPASS_COUNT_LIMIT)
        tb_error($sformatf("%0d %s records outstanding with the reader running, so the model cannot tell whether one more gives a record",
                           outstanding, kind == BYPASS_STATUS ? "STATUS" : "ABORT"));
      return 1;
    endfunction

    // Hold the result FIFO unread, so that the path model places every STATUS
    // and ABORT record. Nothing may be outstanding, so the FIFO starts empty.
    function void hold_results();
      if (collector_on || cmd_q.size() != 0 || status_pending != 0 || infield.engaged)
        tb_error("results held with the reader on, the in-field mode on or records outstanding");
      bypass       = new(RES_DEPTH);
      results_held = 1;
    endfunction

    function void release_results();
      if (results_held && bypass.due() != 0)
        tb_error($sformatf("results released with %0d records still due", bypass.due()));
      results_held = 0;
    endfunction

    // Status word of a STATUS record written while the results are held
    function logic [31:0] held_status(bypass_record_t rec);
      status_word_t status = '0;
      status.res_level    = 6'(rec.level);
      status.busy         = rec.abort_open;
      status.opcode       = rec.abort_open ? 4'(OP_ABORT) : 4'h0;
      status.repair_ready = 1'b1;
      status.repair_error = rep.load_failed;
      status.fault        = status_fault;
      status.fault_code   = status_fault ? status_fault_code : 4'h0;
      return 32'(status);
    endfunction

    // STATUS register while the results are held
    function logic [31:0] held_register();
      bypass_record_t now;
      now.kind       = BYPASS_STATUS;
      now.level      = bypass.fifo.size();
      now.abort_open = bypass.abort_open();
      return held_status(now);
    endfunction

    // Compare a record read while the results are held with the path model
    function void held_record(word64_t rec, bypass_kind_e kind);
      bypass_record_t expected;
      if (!bypass.read(expected)) begin
        tb_error($sformatf("%s read while the model holds no record", rec_text(rec)));
        return;
      end
      if (expected.kind != kind) begin
        tb_error($sformatf("%s read, the model expects %s", rec_text(rec),
                           expected.kind == BYPASS_STATUS ? "a STATUS record" : "an ABORT completion"));
        return;
      end
      if (kind == BYPASS_STATUS && rec[51:20] !== held_status(expected))
        tb_error($sformatf("STATUS record %0d read with status word 0x%08h (%s), the model expects 0x%08h (%s)",
                           bypass.reads, rec[51:20], status_text(rec[51:20]), held_status(expected),
                           status_text(held_status(expected))));
    endfunction

    function string status_text(logic [31:0] bits);
      status_word_t status = status_of(bits);
      return $sformatf("res_level %0d, cmd_level %0d, busy %0d, opcode %0d", status.res_level,
                       status.cmd_level, status.busy, status.opcode);
    endfunction

    function run_rec new_run(word64_t word);
      run_rec run = new(next_run_id++);
      run.args.by_mem  = word[CF_BY_MEM];
      run.args.alg     = int'(word[CF_ALG_LSB+:2]);
      run.args.start   = int'(word[CF_START_LSB+:5]);
      run.args.bg_all  = word[CF_BG_ALL];
      run.args.bg_mask = int'(word[CF_BG_LSB+:9]);
      run.args.groups  = int'(word[CF_GROUPS_LSB+:8]);
      run.args.mem     = int'(word[CF_MEM_LSB+:7]);
      run.args.budget  = int'(word[CF_BUDGET_LSB+:8]);
      run.args.pause   = int'(word[CF_PAUSE_LSB+:24]);
      run.args.misr    = word[1];
      run.misr         = word[1];
      run.push_cycle   = cycle;
      run.budget       = (run.args.budget != 0) ? run.args.budget : budget_reg;
      run.pause        = (run.args.pause != 0) ? run.args.pause : pause_reg;
      run.prog = (run.args.alg == ALG_USER) ? user_program(run.args.start) :
          rom_program(run.args.alg);
      for (int unsigned b = 0; b < NUM_BG; b++)
        if (run.args.bg_all || run.args.bg_mask[b]) run.bgs.push_back(b);
      run.setting = setting_of(run.args.alg, run.args.start,
                               run.args.bg_all ? every_background() :
                               (run.args.bg_mask & every_background()));
      run.sig_store = sig_pushed.copy();
      run.ucode_writes = rep.ucode_writes;
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        if (run.args.by_mem) run.selected[m] = (m == run.args.mem);
        else run.selected[m] = (run.args.groups == 8'hFF) || run.args.groups[group_of(m)];
        run.weight[m] = weights[m];
        if (run.selected[m] && run.args.alg == ALG_TRANSPARENT && !mem_compare(m)) begin
          run.skipped[m] = 1;
          continue;
        end
        run.sig_mode[m] = run.selected[m] && (run.misr || !mem_compare(m));
        if (run.selected[m]) begin
          run.over[m] = weights[m] > run.budget;
          if (agents[m].mode == FM_HOLD) run.refuse_forever[m] = 1;
        end
      end
      run.weights_kept = 1;
      plan_order(run);
      run.binds = budget_binds(run);
      runs.push_back(run);
      return run;
    endfunction

    // Expected start order of each group when the budget never binds
    function void plan_order(run_rec run);
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        int unsigned list[$];
        int unsigned late[$];
        for (int unsigned c = 0; c < COLLARS_PER_GROUP; c++) begin
          int unsigned m = g * COLLARS_PER_GROUP + c;
          if (run.selected[m] && !run.over[m] && !run.refuse_forever[m] && !run.skipped[m])
            list.push_back(m);
        end
        list.sort() with (int'(mem_words(item)) * -1024 + int'(item % COLLARS_PER_GROUP));
        foreach (list[i]) begin
          if (run.refuse_first[list[i]]) late.push_back(list[i]);
          else run.order[g].push_back(list[i]);
        end
        foreach (late[i]) run.order[g].push_back(late[i]);
      end
    endfunction

    function bit budget_binds(run_rec run);
      int unsigned total = 0;
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        int unsigned peak = 0;
        for (int i = 0; i < run.order[g].size(); i++)
          if (weights[run.order[g][i]] > peak) peak = weights[run.order[g][i]];
        total += peak;
      end
      return total > run.budget;
    endfunction

    // Mark a memory of the latest RUN as refused on its first attempt only
    function void plan_refuse_first(int unsigned mem);
      run_rec run = runs[$];
      run.refuse_first[mem]   = 1;
      run.refuse_forever[mem] = 0;
      foreach (run.order[g]) run.order[g].delete();
      plan_order(run);
    endfunction

    // Push through APB and record the expectation
    task automatic issue(word64_t word, output cmd_rec cmd, input bit via_jtag = 0);
      bit         error;
      logic [1:0] flags;
      if (via_jtag) begin
        // Expect the command before the scan, because its record can come
        // back within a few TCKs of the Update-DR. An ABORT ends the in-field
        // mode only at its push, because windows go on during the scan.
        infield_abort_held = 1;
        cmd = expect_command(word, 4000);
        infield_abort_held = 0;
        jtag.push(word, flags, 0);
        if (cmd.is_abort) begin
          abort_cycle = cycle;
          foreach (runs[i]) if (runs[i].abort_at > cycle) runs[i].abort_at = cycle;
          infield.abort();
        end
        jtag.idle(8);
      end else begin
        bit error_lo;
        apb.write(REG_CMD_LO, word[31:0], error_lo);
        apb.write(REG_CMD_HI, word[63:32], error);
        if (error) tb_error($sformatf("push of 0x%016h refused", word));
        cmd = expect_command(word);
      end
    endtask

    task automatic issue_run(run_args_t args, output cmd_rec cmd, input bit via_jtag = 0);
      issue(run_word(args), cmd, via_jtag);
    endtask

    // -------------------------------------------------------------------------
    // Job tracking
    // -------------------------------------------------------------------------

    function void job_started(mem_agent agent);
      run_rec      run = null;
      int unsigned m = agent.mem;
      int unsigned g = agent.group;
      if (infield.owns_entry(agent)) begin
        infield.window_started(agent);
        return;
      end
      foreach (runs[i]) begin
        if (!runs[i].done && runs[i].selected[m] && !runs[i].skipped[m] && !runs[i].started[m] &&
            !handed_after_abort(runs[i], m) && !removed_by_abort(runs[i])) begin
          run = runs[i];
          break;
        end
      end
      if (run == null) begin
        tb_error($sformatf("mem %0d entered test mode with no RUN waiting for it", m));
        agent.iter = null;
        return;
      end
      if (run.aborted && cycle > abort_cycle + abort_grace)
        tb_error($sformatf("mem %0d entered test mode %0d cycles after ABORT", m,
                           cycle - abort_cycle));
      if (run.over[m]) tb_error($sformatf("mem %0d tested although its weight exceeds the budget", m));
      if (run.refuse_forever[m])
        tb_error($sformatf("mem %0d entered test mode while its functional master held a request", m));
      run.started[m]     = 1;
      run.start_cycle[m] = cycle;
      started_order[g].push_back(m);
      if (check_order && !run.aborted && !run.binds) begin
        if (run.order[g].size() == 0) tb_error($sformatf("mem %0d started out of plan", m));
        else begin
          int unsigned expected = run.order[g].pop_front();
          if (expected != m)
            tb_error($sformatf("group %0d started mem %0d, expected mem %0d by size order", g, m,
                               expected));
        end
      end
      if (logs[g].run_id != run.id) begin
        keep_log_views(run, g);
        for (int unsigned c = 0; c < COLLARS_PER_GROUP; c++) log_uncertain[g*COLLARS_PER_GROUP+c] = 0;
        logs[g].clear();
        logs[g].run_id = run.id;
      end
      agent.start_job(run, run.weights_kept ? run.weight[m] : weights[m]);
      if (repair_built) check_port(m, $sformatf("start of a job of mem %0d", m));
    endfunction

    // A RUN that ABORT took while it had no job on its way never starts one
    function bit removed_by_abort(run_rec run);
      return run.aborted && run.abort_at != 0 && cycle > run.abort_at + abort_grace;
    endfunction

    // Commands queued ahead of a RUN ran on the log as it stood before the
    // RUN's first job in the group, so keep their view of it before it is
    // cleared. Records may be read long after this.
    function void keep_log_views(run_rec run, int unsigned g);
      foreach (cmd_q[i]) begin
        if (cmd_q[i].run == run) break;
        if (cmd_q[i].diag_mem >= 0 && group_of(cmd_q[i].diag_mem) == g) prepare_diag(cmd_q[i]);
      end
      foreach (runs[i]) begin
        if (runs[i] == run || runs[i].id > run.id) continue;
        for (int unsigned c = 0; c < COLLARS_PER_GROUP; c++) begin
          int unsigned m = g * COLLARS_PER_GROUP + c;
          if (!runs[i].selected[m] || runs[i].log_kept[m]) continue;
          runs[i].log_kept[m]     = 1;
          runs[i].log_fails[m]    = logs[g].fails[c];
          runs[i].log_overflow[m] = logs[g].overflow[c];
        end
      end
    endfunction

    // A job handed to the link after a RUN's abort cycle is not that RUN's
    function bit handed_after_abort(run_rec run, int unsigned m);
      if (!link_view || !run.aborted || run.abort_edge == 0 || handovers[m].size() == 0) return 0;
      return handovers[m][$] > run.abort_edge;
    endfunction

    // Down and up ports of the scheduler, one call per transfer
    function void job_handed(int unsigned m, longint unsigned mark);
      handovers[m].push_back(mark);
    endfunction

    function void result_reached(int unsigned m, jres_code_e code, longint unsigned mark);
      results[m].push_back(mark);
      result_codes[m].push_back(code);
      if (image_at_result) job_result_taken(agents[m], code, mark);
    endfunction

    // A job result reached the scheduler: it counts when it came before the
    // abort cycle of its RUN
    function void job_result_taken(mem_agent agent, jres_code_e code, longint unsigned mark);
      run_rec run = agent.image_waiting ? agent.image_run : agent.run;
      bit counts = code inside {JR_PASS, JR_FAIL};
      if (run != null && run.aborted && (run.abort_edge == 0 || mark >= run.abort_edge)) counts = 0;
      if (!agent.image_waiting) begin
        agent.result_early  = 1;
        agent.result_counts = counts;
        return;
      end
      agent.image_waiting = 0;
      if (counts) image_job_done(agent, agent.image_run, agent.image_points);
    endfunction

    // Shadow values that a CONFIG replaces, and their restore
    function void config_save(cmd_rec cmd);
      int unsigned addr = cmd.config_addr;
      foreach (cmd.config_old[j]) cmd.config_old[j] = 0;
      if (addr == REG_BUDGET) cmd.config_old[0] = budget_reg;
      else if (addr == REG_PAUSE) cmd.config_old[0] = pause_reg;
      else if (addr == REG_WATCHDOG) cmd.config_old[0] = watchdog_reg;
      else if (addr >= REG_WEIGHT_BASE && addr < REG_WEIGHT_BASE + 4 * (NUM_MEMS / 8)) begin
        for (int j = 0; j < 8; j++) cmd.config_old[j] = weights[8*((addr-REG_WEIGHT_BASE)/4)+j];
      end else if (addr >= REG_UCODE_BASE && addr < REG_UCODE_BASE + 4 * UCODE_DEPTH) begin
        cmd.config_old[0] = ucode[(addr-REG_UCODE_BASE)/4];
        cmd.config_old[1] = ucode_written[(addr-REG_UCODE_BASE)/4];
      end else if (addr inside {REG_FUSE_PROG, REG_FUSE_SENSE, REG_FUSE_RETRY})
        tb_error("testbench: fuse timing written by CONFIG with config_at_push set");
    endfunction

    function void config_restore(cmd_rec cmd);
      int unsigned addr = cmd.config_addr;
      cmd.config_pushed = 0;
      microcode_uncounted(cmd);
      if (addr == REG_BUDGET) budget_reg = cmd.config_old[0];
      else if (addr == REG_PAUSE) pause_reg = cmd.config_old[0];
      else if (addr == REG_WATCHDOG) watchdog_reg = cmd.config_old[0];
      else if (addr >= REG_WEIGHT_BASE && addr < REG_WEIGHT_BASE + 4 * (NUM_MEMS / 8)) begin
        for (int j = 0; j < 8; j++) weights[8*((addr-REG_WEIGHT_BASE)/4)+j] = cmd.config_old[j];
      end else if (addr >= REG_UCODE_BASE && addr < REG_UCODE_BASE + 4 * UCODE_DEPTH) begin
        ucode[(addr-REG_UCODE_BASE)/4]         = 18'(cmd.config_old[0]);
        ucode_written[(addr-REG_UCODE_BASE)/4] = cmd.config_old[1][0];
      end
    endfunction

    // A CONFIG that completed ABORTED changed no register. Every CONFIG
    // pushed after it and still outstanding was queued behind it when ABORT
    // came, so it is undone too, the latest first. The test pushes no CONFIG
    // after ABORT until these have completed.
    function void config_undo(cmd_rec cmd);
      for (int i = cmd_q.size() - 1; i >= 0; i--)
        if (cmd_q[i].config_pushed) config_restore(cmd_q[i]);
      config_restore(cmd);
      if (!cmd.killed)
        tb_note($sformatf("CONFIG 0x%016h was running at ABORT and completed ABORTED", cmd.word));
    endfunction

    function void record_offered(word64_t rec, longint unsigned mark);
      offer_words.push_back(rec);
      offer_edges.push_back(mark);
      if (offer_words.size() > 256) begin
        void'(offer_words.pop_front());
        void'(offer_edges.pop_front());
      end
    endfunction

    // Edge at which a completion record was first offered after a given
    // edge, 0 if never seen
    function longint unsigned offer_of(word64_t rec, longint unsigned after);
      foreach (offer_words[i]) begin
        if (offer_words[i] == rec && offer_edges[i] > after) begin
          longint unsigned mark = offer_edges[i];
          offer_words.delete(i);
          offer_edges.delete(i);
          return mark;
        end
      end
      return 0;
    endfunction

    // Abort cycle of every RUN that ABORT or a fault stopped and that has no
    // abort cycle yet
    function void abort_edge_seen(longint unsigned mark);
      foreach (runs[i])
        if (!runs[i].done && runs[i].aborted && runs[i].abort_edge == 0) runs[i].abort_edge = mark;
    endfunction

    function void job_ended(mem_agent agent);
      int unsigned m = agent.mem;
      run_rec run = agent.run;
      if (infield.in_window[m]) begin
        infield.window_ended(agent);
        return;
      end
      if (run == null) return;
      run.finished[m]  = 1;
      run.end_cycle[m] = cycle;
      run.complete[m] = (agent.iter != null) && agent.iter.done();
      run.failed[m]   = agent.job_failed;
      agent.ended_ops     = (agent.iter != null) ? agent.iter.issued : 0;
      agent.ended_on_read = (agent.iter != null) && !agent.last_op_write;
      agent.jobs_done++;
      if (run.sig_mode[m]) signature_job_ended(agent, run);
      else compare_job_ended(agent, run);
      if (repair_built && run.complete[m] && (!run.aborted || image_at_result) && !run.sig_mode[m])
        agent.analysis_due = 1;
      if (run.aborted && (!agent.fault_free() || agent.job_failed)) log_uncertain[m] = 1;
      if (!run.complete[m] && !run.aborted && agent.iter != null && !light)
        tb_error($sformatf("mem %0d left test mode after %0d of %0d operations", m,
                           agent.iter.issued, agent.iter.total_ops()));
      if (agent.pending.size() > 0 && agent.pending[$].test && agent.pending[$].due > cycle + 1 &&
          !run.aborted)
        tb_error($sformatf("mem %0d left test mode before its last read data arrived", m));
      agent.iter = null;
    endfunction

    // A signature job compares its signature with the expected one that the
    // RUN found, keeps it as the last signature and sets or clears the
    // signature-fail flag. Under ABORT the group may or may not have stored it
    // and the centre may or may not take the result.
    function void signature_job_ended(mem_agent agent, run_rec run);
      int unsigned m = agent.mem;
      jres_code_e  outcome;
      string       text;

      // Light mode follows no operation, so the model's own run of the job
      // gives its signature
      if (light && !run.aborted) begin
        run.complete[m]     = 1;
        agent.job_signature = predict_signature(m, run.setting);
      end
      if (!run.complete[m]) begin
        sig_last_valid[m] = 0;
        sig_last_known[m] = 1;
        return;
      end
      if (run.sig_store.uncertain[m] != 0)
        tb_error($sformatf("testbench: signature job of mem %0d while a stop left its expected signature open; write it again first",
                           m));
      outcome = run.sig_store.outcome(m, run.setting, agent.job_signature);
      run.sig_outcome[m] = outcome;
      run.signature[m]   = agent.job_signature;
      run.failed[m]      = (outcome == JR_FAIL);
      if (outcome == JR_PASS) text = "pass";
      else if (outcome == JR_FAIL) text = "fail";
      else text = "no expected signature";
      tb_note($sformatf("mem %0d: signature job of %s, %0d reads folded, signature 0x%0h, %s", m,
                        setting_text(run.setting), agent.job_folds, agent.job_signature, text));
      sig_last[m]         = agent.job_signature;
      sig_last_valid[m]   = 1;
      sig_last_matched[m] = (outcome == JR_PASS);
      sig_last_known[m]   = !run.aborted;
      if (outcome == JR_NO_SIGNATURE) return;
      run.sig_touched[m] = 1;
      if (run.aborted) begin
        sig_reg_known[m] = 0;
      end else if (outcome == JR_FAIL) begin
        // Keep the microcode writes of the job that set the flag
        if (!sig_reg_known[m]) begin
          sig_writes_known[m] = 0;
        end else if (!sig_fail[m]) begin
          sig_writes[m]       = run.ucode_writes;
          sig_writes_known[m] = 1;
        end
        sig_fail[m]          = 1;
        sig_setting[m]       = run.setting;
        sig_setting_known[m] = 1;
      end else begin
        sig_fail[m] = 0;
      end
    endfunction

    // A compare job of a memory with compare data clears the flag when its
    // setting covers the failing one
    function void compare_job_ended(mem_agent agent, run_rec run);
      int unsigned m = agent.mem;
      if (!run.complete[m] || !mem_compare(m) || !sig_fail[m]) return;
      if (!setting_covers(run.setting_of_job(m), sig_setting[m])) return;
      if (sig_setting[m][15:14] == 2'd3 && !sig_writes_known[m]) begin
        tb_note($sformatf("mem %0d: compare job of %s after a stop left the microcode writes of the failing job open, flag open",
                          m, setting_text(run.setting_of_job(m))));
        sig_reg_known[m] = 0;
        return;
      end
      if (sig_setting[m][15:14] == 2'd3 && run.ucode_writes != sig_writes[m]) begin
        tb_note($sformatf("mem %0d: compare job of %s keeps the signature-fail flag, the microcode was written after the job that set it",
                          m, setting_text(run.setting_of_job(m))));
        return;
      end
      run.sig_touched[m] = 1;
      if (run.aborted) begin
        sig_reg_known[m] = 0;
        return;
      end
      tb_note($sformatf("mem %0d: compare job of %s clears the signature-fail flag of %s", m,
                        setting_text(run.setting_of_job(m)), setting_text(sig_setting[m])));
      sig_fail[m] = 0;
    endfunction

    function void add_fail(mem_agent agent, int unsigned addr, word_t map, int unsigned element,
                           int unsigned bg);
      logs[agent.group].add(agent.collar, addr, map, element, bg);
      if (agent.run == null) infield.fail(agent, addr, element, bg);
    endfunction

    // -------------------------------------------------------------------------
    // Power monitor
    // -------------------------------------------------------------------------

    function int unsigned budget_limit();
      int unsigned limit = 0;
      foreach (runs[i]) if (!runs[i].done && runs[i].budget > limit) limit = runs[i].budget;
      foreach (agents[m])
        if (agents[m].busy && agents[m].run != null && agents[m].run.budget > limit)
          limit = agents[m].run.budget;
      return limit;
    endfunction

    function void power_tick();
      int unsigned sum = 0;
      int unsigned limit;
      if (!armed) return;
      foreach (agents[m]) if (agents[m].busy && agents[m].run != null) sum += agents[m].weight_held;
      drawn = sum;
      if (sum > drawn_peak) drawn_peak = sum;
      limit = budget_limit();
      if (sum > 0 && sum > limit)
        tb_error($sformatf("drawn power %0d exceeds the budget %0d", sum, limit));
      if (measuring) begin
        measure_cycles++;
        measure_sum += sum;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Records
    // -------------------------------------------------------------------------

    // Fetch one record through the chosen reader, EMPTY when none
    task automatic fetch(output word64_t rec);
      rec = '0;
      if (reader == READ_JTAG) begin
        jtag.read_result(rec);
        return;
      end else begin
        logic [31:0] irq_status;
        logic [31:0] low;
        logic [31:0] high;
        bit          error;
        apb.read_ok(REG_IRQ_STATUS, irq_status);
        if (!irq_status[0]) return;
        apb.read(REG_RES_LO, low, error);
        if (error) begin
          tb_error("RES_LO read answered pslverr while a result was available");
          return;
        end
        apb.read(REG_RES_HI, high, error);
        if (error) begin
          tb_error("RES_HI read answered pslverr while a result was available");
          return;
        end
        rec = {high, low};
        if (rec_kind(rec) == REC_EMPTY) tb_error("APB returned an EMPTY record as a result");
      end
    endtask

    // Switch the result reader. A JTAG capture returns the record that the
    // previous capture took, so scan RESULT until two captures in a row
    // return EMPTY before APB takes over.
    task automatic use_reader(reader_e next);
      if (reader == READ_JTAG && next == READ_APB) begin
        word64_t rec;
        int unsigned empty_scans = 0;
        while (empty_scans < 2) begin
          jtag.read_result(rec);
          if (rec_kind(rec) == REC_EMPTY) begin
            empty_scans++;
          end else begin
            empty_scans = 0;
            consume(rec);
          end
        end
        jtag.lock.get(1);
        jtag.select(IR_IDCODE);
        jtag.lock.put(1);
      end
      reader = next;
    endtask

    // Background reader
    task automatic collector();
      word64_t rec;
      forever begin
        if (!collector_on) begin
          @(posedge apb.vif.clk);
          continue;
        end
        fetch(rec);
        if (rec_kind(rec) == REC_EMPTY) begin
          if (reader == READ_JTAG) jtag.idle(2);
          else repeat (poll_gap) @(posedge apb.vif.clk);
          continue;
        end
        consume(rec);
      end
    endtask

    function void consume(word64_t rec);
      records++;
      last_record_cycle = cycle;
      case (rec_kind(rec))
        REC_COMPLETION: completion_record(rec);
        REC_DIAG_ENTRY, REC_DIAG_MAP, REC_SIGNATURE: diag_record(rec);
        REC_VERDICT, REC_SPARE: repair_record(rec);
        REC_EVENT: infield.event_record(rec);
        default: tb_error($sformatf("unexpected record %s", rec_text(rec)));
      endcase
    endfunction

    function void completion_record(word64_t rec);
      cmd_rec cmd;
      last_completion_cycle = cycle;
      if (rec_opcode(rec) == OP_STATUS && rec_code(rec) == RC_OK && status_pending > 0) begin
        status_pending--;
        status_records.push_back(rec);
        if (results_held) held_record(rec, BYPASS_STATUS);
        infield.status_taken();
        check_status_word(infield.status_view(rec[51:20]), "STATUS record");
        if (rec[19:0] != 0) tb_error($sformatf("STATUS record with payload bits 19:0 set: %s", rec_text(rec)));
        return;
      end
      if (cmd_q.size() == 0) begin
        tb_error($sformatf("completion with no command outstanding: %s", rec_text(rec)));
        return;
      end

      // ABORT completes after the running command and ahead of the queued ones.
      // A queued word with the ABORT opcode and a stray bit completes with
      // INVALID, or ABORTED once an ABORT removes it, but never with OK.
      if (rec == completion(OP_ABORT, RC_OK) && aborts_pending > 0) begin
        int index = -1;
        foreach (cmd_q[i]) if (cmd_q[i].is_abort) begin
          index = i;
          break;
        end
        if (rec != completion(OP_ABORT, RC_OK))
          tb_error($sformatf("ABORT completed as %s", rec_text(rec)));
        if (results_held) held_record(rec, BYPASS_ABORT);
        for (int i = 0; i < index; i++) begin
          cmd_q[i].must_abort = 1;
          cmd_q[i].killed     = 1;
        end
        cmd_q.delete(index);
        aborts_pending--;
        return;
      end
      cmd = cmd_q[0];
      if (cmd.is_abort) begin
        tb_error($sformatf("%s arrived ahead of the ABORT completion", rec_text(rec)));
        return;
      end
      void'(cmd_q.pop_front());
      cmd.completion_seen = rec;
      cmd.completed       = 1;
      if (rec_opcode(rec) != cmd.opcode) begin
        tb_error($sformatf("completion %s, expected opcode 0x%0h (command 0x%016h)", rec_text(rec),
                           cmd.opcode, cmd.word));
        return;
      end
      if (rec_code(rec) == RC_ABORTED && (cmd_has_abort_after(cmd) || cmd.must_abort)) begin
        if (cmd.repair_op) repair_aborted(cmd);
        if (cmd.config_pushed) config_undo(cmd);
        microcode_uncounted(cmd);
        if (rec[51:0] != 0 && (cmd.killed ||
            !(cmd.opcode inside {OP_RUN, OP_DIAG, OP_FUSE_PROGRAM, OP_FUSE_LOAD})))
          tb_error($sformatf("%s command with a payload: %s", cmd.killed ? "removed" : "aborted",
                             rec_text(rec)));
        if (cmd.run != null && cmd.killed) begin
          finish_run(cmd.run, 0);
          tb_note($sformatf("RUN %0d removed by ABORT: %s", cmd.run.id, rec_text(rec)));
        end else if (cmd.run != null) begin
          finish_run(cmd.run, 1);
          if (cmd.run.abort_at != 0 || (link_view && cmd.run.abort_edge != 0))
            check_aborted_run(cmd.run, rec);
        end
        if (cmd.diag_mem >= 0 && !cmd.killed) check_aborted_diag(cmd, rec);
        return;
      end
      if (cmd.must_abort) begin
        tb_error($sformatf("command 0x%016h queued before ABORT completed as %s", cmd.word,
                           rec_text(rec)));
        return;
      end
      if (cmd.run != null) begin
        if (link_view && cmd.run.aborted && cmd.run.abort_edge != 0) check_record_before_abort(cmd.run, rec);
        check_run(cmd.run, rec);
        return;
      end
      if (cmd.diag_mem >= 0) begin
        check_diag_completion(cmd, rec);
        return;
      end
      if (cmd.repair_op) begin
        repair_completion(cmd, rec);
        return;
      end
      if (rec != completion(cmd.opcode, cmd.code))
        tb_error($sformatf("command 0x%016h completed as %s, expected %s", cmd.word, rec_text(rec),
                           code_name(cmd.code)));
      if (cmd.config_apply && !cmd.config_pushed) apply_config(cmd.config_addr, cmd.config_data);
      if (cmd.opcode == OP_INFIELD && cmd.code inside {RC_OK, RC_NOT_TESTED})
        infield.completed(rec_code(rec) == cmd.code);
    endfunction

    function bit cmd_has_abort_after(cmd_rec cmd);
      foreach (cmd_q[i]) if (cmd_q[i].is_abort) return 1;
      return 0;
    endfunction

    // -------------------------------------------------------------------------
    // RUN results
    // -------------------------------------------------------------------------

    function void finish_run(run_rec run, bit aborted);
      run.done       = 1;
      run.done_cycle = cycle;
      if (aborted) begin
        foreach (run.selected[m]) if (run.selected[m]) result_known[m] = 0;
        foreach (runs[i]) if (runs[i] == run) begin
          runs.delete(i);
          break;
        end
        return;
      end
      foreach (runs[i]) if (runs[i] == run) begin
        runs.delete(i);
        break;
      end
    endfunction

    // A job that ended this close before ABORT may still have its result on
    // the ring, so it counts as tested or in no field
    localparam int unsigned RESULT_WINDOW = 2 * nmb_link_pkg::TIMEOUT;

    // Predict the payload and RESULT entries of the RUN that ABORT stopped
    function void check_aborted_run(run_rec run, word64_t rec);
      int unsigned tested_lo = 0;
      int unsigned tested_hi = 0;
      int unsigned failed_lo = 0;
      int unsigned failed_hi = 0;
      int unsigned waiting = 0;
      int unsigned in_flight = 0;
      int unsigned selected = 0;
      int unsigned stopped = 0;
      int unsigned unsigned_lo = 0;
      int unsigned unsigned_hi = 0;
      bit          busy_at_abort[NUM_GROUPS];
      bit          may_dispatch[NUM_GROUPS];
      bit          entered_late[NUM_GROUPS];
      longint      at = longint'(run.abort_at);
      int unsigned tested;
      int unsigned failed;
      int unsigned not_tested;

      if (link_view && run.abort_edge != 0) begin
        check_aborted_run_exact(run, rec);
        return;
      end

      foreach (busy_at_abort[g]) begin
        busy_at_abort[g] = 0;
        may_dispatch[g]  = 0;
        entered_late[g]  = 0;
      end

      // Sort every selected memory by what it did before ABORT
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        int unsigned g = group_of(m);
        if (!run.selected[m]) continue;
        selected++;
        result_full[m] = 0;

        // A job with no expected signature counts as not tested, or in no
        // field when its result may still be on the ring
        if (run.skipped[m]) begin
          waiting++;
          result_known[m] = 0;
        end else if (run.sig_mode[m] && run.complete[m] && run.sig_outcome[m] == JR_NO_SIGNATURE) begin
          unsigned_hi++;
          if (longint'(run.end_cycle[m]) + RESULT_WINDOW <= at) begin
            unsigned_lo++;
            result_known[m]   = 1;
            result_outcome[m] = MO_NOT_TESTED;
          end else begin
            result_known[m] = 0;
          end
        end else if (!run.started[m]) begin
          waiting++;
          result_known[m]   = !(run.over[m] || run.refuse_forever[m]);
          result_outcome[m] = MO_ABORTED;
          if (!run.over[m] && !run.refuse_forever[m]) may_dispatch[g] = 1;
        end else if (run.complete[m] && longint'(run.end_cycle[m]) + RESULT_WINDOW <= at) begin
          tested_lo++;
          tested_hi++;
          failed_lo += run.failed[m];
          failed_hi += run.failed[m];
          result_known[m]   = 1;
          result_outcome[m] = run.failed[m] ? MO_FAIL : MO_PASS;
        end else if (run.complete[m]) begin
          tested_hi++;
          failed_hi += run.failed[m];
          result_known[m] = 0;
          if (run.sig_mode[m]) sig_last_known[m] = 0;
          if (run.sig_touched[m]) sig_reg_known[m] = 0;
        end else begin
          stopped++;
          result_known[m]   = 1;
          result_outcome[m] = MO_ABORTED;
          if (longint'(run.start_cycle[m]) <= at) busy_at_abort[g] = 1;
          else entered_late[g] = 1;
        end
      end

      // A group free at ABORT may have had its next job on the way to the
      // collar, unless that job entered test mode just after ABORT
      foreach (may_dispatch[g])
        if (may_dispatch[g] && !busy_at_abort[g] && !entered_late[g]) in_flight++;

      tested     = int'(rec[51:44]);
      failed     = int'(rec[43:36]);
      not_tested = int'(rec[35:28]);
      tb_note($sformatf("RUN %0d aborted: predicted %0d to %0d tested, %0d to %0d failed, %0d to %0d not tested, %0d stopped; completion %s",
                        run.id, tested_lo, tested_hi, failed_lo, failed_hi,
                        waiting - in_flight + unsigned_lo, waiting + unsigned_hi, stopped,
                        rec_text(rec)));
      if (waiting == 0 && stopped == 0 && tested_lo == tested_hi && unsigned_lo == unsigned_hi)
        tb_error($sformatf("RUN %0d: every job ended before ABORT, yet it completed as %s", run.id,
                           rec_text(rec)));
      if (tested < tested_lo || tested > tested_hi || failed < failed_lo || failed > failed_hi ||
          not_tested + in_flight < waiting + unsigned_lo || not_tested > waiting + unsigned_hi ||
          tested + not_tested > selected)
        tb_error($sformatf("RUN %0d aborted with %0d tested, %0d failed, %0d not tested; the model predicts %0d to %0d, %0d to %0d, %0d to %0d",
                           run.id, tested, failed, not_tested, tested_lo, tested_hi, failed_lo,
                           failed_hi, waiting - in_flight + unsigned_lo, waiting + unsigned_hi));
    endfunction

    // The same from the link view. A job handed to the link up to and
    // including the abort cycle counts in no field unless the scheduler took
    // its result before that cycle, and a job never handed over counts as not
    // tested. Every such memory takes the outcome aborted.
    function void check_aborted_run_exact(run_rec run, word64_t rec);
      int unsigned     tested_lo = 0;
      int unsigned     tested_hi = 0;
      int unsigned     failed_lo = 0;
      int unsigned     failed_hi = 0;
      int unsigned     not_tested = 0;
      int unsigned     stopped = 0;
      int unsigned     tested;
      int unsigned     failed;
      int unsigned     seen_not_tested;
      longint unsigned at = run.abort_edge;

      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        longint unsigned handed = 0;
        longint unsigned late = 0;
        longint unsigned reached = 0;
        jres_code_e      code = JR_ABORTED;
        bit              shared = 0;
        if (!run.selected[m]) continue;
        result_full[m] = 0;
        result_known[m] = 1;
        if (run.skipped[m]) begin
          not_tested++;
          result_known[m] = 0;
          continue;
        end

        // Last hand-over of this RUN up to the abort cycle, and any after it
        foreach (handovers[m][i]) begin
          if (handovers[m][i] < run.push_cycle) continue;
          if (handovers[m][i] <= at) handed = handovers[m][i];
          else if (late == 0) late = handovers[m][i];
        end
        foreach (runs[i]) if (runs[i] != run && runs[i].selected[m]) shared = 1;
        if (late != 0 && !shared)
          tb_error($sformatf("RUN %0d: job of mem %0d handed to the link at cycle %0d, after the abort cycle %0d",
                             run.id, m, late, at));

        // First result after that hand-over
        if (handed != 0) begin
          foreach (results[m][i]) begin
            if (results[m][i] >= handed) begin
              reached = results[m][i];
              code    = result_codes[m][i];
              break;
            end
          end
        end

        if (handed == 0 || (reached != 0 && reached < at && code == JR_REFUSED)) begin
          not_tested++;
          result_outcome[m] = MO_ABORTED;
          result_known[m]   = !(run.over[m] || run.refuse_forever[m]);
        end else if (reached != 0 && reached < at && code == JR_NO_SIGNATURE) begin
          not_tested++;
          result_outcome[m] = MO_NOT_TESTED;
        end else if (reached != 0 && reached < at && code inside {JR_PASS, JR_FAIL}) begin
          tested_lo++;
          tested_hi++;
          failed_lo += (code == JR_FAIL);
          failed_hi += (code == JR_FAIL);
          result_outcome[m] = (code == JR_FAIL) ? MO_FAIL : MO_PASS;
        end else begin
          stopped++;
          result_outcome[m] = MO_ABORTED;
          if (run.sig_mode[m] && run.complete[m]) sig_last_known[m] = 0;
          if (run.sig_touched[m]) sig_reg_known[m] = 0;
        end
      end

      tested          = int'(rec[51:44]);
      failed          = int'(rec[43:36]);
      seen_not_tested = int'(rec[35:28]);
      tb_note($sformatf("RUN %0d aborted in cycle %0d: predicted %0d to %0d tested, %0d to %0d failed, %0d not tested, %0d stopped; completion %s",
                        run.id, at, tested_lo, tested_hi, failed_lo, failed_hi, not_tested,
                        stopped, rec_text(rec)));
      if (not_tested == 0 && stopped == 0) begin
        longint unsigned offered = offer_of(rec, run.push_cycle);
        if (offered != 0 && offered <= at)
          tb_error($sformatf("RUN %0d: completion %s ready at cycle %0d, by its abort cycle %0d",
                             run.id, rec_text(rec), offered, at));
        else
          tb_note($sformatf("RUN %0d: every result taken before the abort cycle %0d, completion not yet ready, so ABORTED",
                            run.id, at));
      end
      if (tested < tested_lo || tested > tested_hi || failed < failed_lo || failed > failed_hi ||
          seen_not_tested != not_tested)
        tb_error($sformatf("RUN %0d aborted with %0d tested, %0d failed, %0d not tested; the model predicts %0d to %0d, %0d to %0d, %0d",
                           run.id, tested, failed, seen_not_tested, tested_lo, tested_hi, failed_lo,
                           failed_hi, not_tested));
    endfunction

    // A RUN keeps its own code under ABORT only when its completion record
    // was ready by the abort cycle, waiting behind other records or not,
    // because until then it is the running command. No time is given from the
    // last take to the record, so once every result is taken either code is
    // accepted, each checked against the cycle of its record.
    function void check_record_before_abort(run_rec run, word64_t rec);
      longint unsigned offered = offer_of(rec, run.push_cycle);
      if (offered == 0)
        tb_error($sformatf("RUN %0d: completion %s never seen at the record port", run.id, rec_text(rec)));
      else if (offered > run.abort_edge)
        tb_error($sformatf("RUN %0d completed as %s, ready at cycle %0d, later than the abort cycle %0d, where it runs and must complete ABORTED",
                           run.id, rec_text(rec), offered, run.abort_edge));
      else
        tb_note($sformatf("RUN %0d completed before ABORT: record ready at cycle %0d, abort cycle %0d",
                          run.id, offered, run.abort_edge));
    endfunction

    // DIAG stopped by ABORT: the entry count counts the DIAG_ENTRY records
    // written. Once one was written the log has answered, so the overflow
    // flag and fail count are the log's.
    function void check_aborted_diag(cmd_rec cmd, word64_t rec);
      int unsigned mem = cmd.diag_mem;
      int unsigned g = group_of(mem);
      int unsigned c = collar_of(mem);
      bit          overflow = cmd.diag_started ? cmd.diag_overflow : logs[g].overflow[c];
      int unsigned fails = cmd.diag_started ? cmd.diag_fails : logs[g].fails[c];
      bit          answered = (rec[43] == overflow) && (rec[42:27] == fails);
      bit          unanswered = (rec[43] == 1'b0) && (rec[42:27] == 0);
      if (rec[51:44] != cmd.diag_got_entries)
        tb_error($sformatf("DIAG of mem %0d aborted after %0d DIAG_ENTRY records, its completion counts %0d",
                           mem, cmd.diag_got_entries, rec[51:44]));
      if (!(answered || (unanswered && cmd.diag_got_entries == 0)))
        tb_error($sformatf("DIAG of mem %0d aborted as %s, expected overflow %0d and %0d fails%s", mem,
                           rec_text(rec), overflow, fails,
                           cmd.diag_got_entries == 0 ? ", or zero before the first answer" : ""));
      if (result_known[mem] && rec[26:23] != 4'(result_outcome[mem]))
        tb_error($sformatf("DIAG of mem %0d aborted with outcome %0d, expected %0d", mem, rec[26:23],
                           result_outcome[mem]));

      // Bit 22 follows the first SIGNATURE record written, and bit 21 comes with it
      if (rec[22] != (cmd.diag_sig_records != 0) ||
          rec[21] != (cmd.diag_sig_records != 0 && sig_last_matched[mem]))
        tb_error($sformatf("DIAG of mem %0d aborted after %0d SIGNATURE records with payload bits 22 and 21 of %b%b",
                           mem, cmd.diag_sig_records, rec[22], rec[21]));
      tb_note($sformatf("DIAG of mem %0d aborted after %0d entries and %0d SIGNATURE records", mem,
                        cmd.diag_got_entries, cmd.diag_sig_records));
    endfunction

    function void check_run(run_rec run, word64_t rec);
      int unsigned tested = 0;
      int unsigned failed = 0;
      int unsigned not_tested = 0;
      bit any_over = 0;
      bit any_refused = 0;
      rcode_e code;
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        int unsigned g = group_of(m);
        if (!run.selected[m]) continue;
        if (run.over[m]) begin
          any_over = 1;
          not_tested++;
          if (run.started[m]) tb_error($sformatf("RUN %0d: mem %0d over budget was tested", run.id, m));
          result_outcome[m] = MO_OVER_BUDGET;
        end else if (run.refuse_forever[m] || run.skipped[m]) begin
          any_refused = 1;
          not_tested++;
          result_outcome[m] = MO_NOT_TESTED;
          if (run.skipped[m] && run.started[m])
            tb_error($sformatf("RUN %0d: mem %0d without compare data ran a transparent job", run.id, m));
        end else if (run.sig_mode[m] && run.finished[m] && run.complete[m] &&
                     run.sig_outcome[m] == JR_NO_SIGNATURE) begin
          any_refused = 1;
          not_tested++;
          result_outcome[m] = MO_NOT_TESTED;
          if (logs[g].run_id < run.id) begin
            logs[g].clear();
            logs[g].run_id = run.id;
          end
        end else begin
          tested++;
          if (!run.started[m] || !run.finished[m])
            tb_error($sformatf("RUN %0d: mem %0d was never tested", run.id, m));
          else if (!run.complete[m] && !light)
            tb_error($sformatf("RUN %0d: mem %0d ran an incomplete job", run.id, m));
          if (run.failed[m]) failed++;
          result_outcome[m] = run.failed[m] ? MO_FAIL : MO_PASS;
          if (logs[g].run_id < run.id) begin
            logs[g].clear();
            logs[g].run_id = run.id;
          end
        end
        result_fails[m]    = run.log_kept[m] ? run.log_fails[m] : logs[g].fails[collar_of(m)];
        result_overflow[m] = run.log_kept[m] ? run.log_overflow[m] : logs[g].overflow[collar_of(m)];
        result_known[m]    = 1;
        result_full[m]     = !(run.over[m] || run.refuse_forever[m] || run.skipped[m]);
      end
      if (any_over) code = RC_OVER_BUDGET;
      else if (any_refused) code = RC_NOT_TESTED;
      else if (failed > 0) code = RC_FAIL;
      else code = RC_OK;
      if (rec != completion(OP_RUN, code, run_payload(tested, failed, not_tested)))
        tb_error($sformatf("RUN %0d completed as %s, expected %s tested %0d failed %0d not tested %0d",
                           run.id, rec_text(rec), code_name(code), tested, failed, not_tested));
      else
        tb_note($sformatf("RUN %0d completed: %s, %0d tested, %0d failed, %0d not tested", run.id,
                          code_name(code), tested, failed, not_tested));
      finish_run(run, 0);
    endfunction

    // Compare the RESULT registers with the model
    task automatic check_results();
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        logic [31:0] expected;
        logic [31:0] mask;
        if (!result_known[m]) continue;
        expected = {16'(result_fails[m]), 11'h0, result_overflow[m], 4'(result_outcome[m])};
        mask     = result_full[m] ? 32'hFFFF_001F : 32'h0000_000F;
        apb.expect_read(REG_RESULT_BASE + 12'(4 * m), expected, 0, mask);
      end
      check_signature_registers();
    endtask

    // SIG[m]: the flag and the setting of the last failing signature job,
    // which the register keeps after the flag is cleared
    task automatic check_signature_registers();
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        logic [31:0] expected;
        logic [31:0] mask;
        if (!sig_reg_known[m]) continue;
        expected = {15'h0, sig_fail[m], sig_setting_known[m] ? sig_setting[m] : 16'h0};
        mask     = sig_setting_known[m] ? 32'hFFFF_FFFF : 32'hFFFF_0000;
        apb.expect_read(REG_SIG_BASE + 12'(4 * m), expected, 0, mask);
      end
    endtask

    // -------------------------------------------------------------------------
    // DIAG
    // -------------------------------------------------------------------------

    function void prepare_diag(cmd_rec cmd);
      log_item_t   found[$];
      int unsigned index[$];
      int unsigned mem = cmd.diag_mem;
      if (cmd.diag_started) return;
      cmd.diag_started = 1;
      logs[group_of(mem)].entries_of(collar_of(mem), found, index);
      foreach (found[i]) begin
        cmd.diag_expected.push_back(diag_entry_record(mem, found[i], index[i]));
        for (int unsigned c = 0; c < MAP_CHUNKS; c++)
          cmd.diag_expected.push_back(diag_map_record(mem, found[i].map, c));
      end
      cmd.diag_entries  = found.size();
      cmd.diag_fails    = logs[group_of(mem)].fails[collar_of(mem)];
      cmd.diag_overflow = logs[group_of(mem)].overflow[collar_of(mem)];

      // The last signature follows the entries, chunk 0 first
      cmd.diag_sig_known = sig_last_known[mem];
      cmd.diag_streamed  = sig_last_valid[mem];
      cmd.diag_matched   = sig_last_valid[mem] && sig_last_matched[mem];
      for (int unsigned c = 0; c < SIGNATURE_CHUNKS; c++) begin
        if (!sig_last_known[mem]) cmd.diag_sig_optional.push_back(signature_record(mem, c, sig_last[mem]));
        else if (sig_last_valid[mem]) cmd.diag_expected.push_back(signature_record(mem, c, sig_last[mem]));
      end
    endfunction

    // Keep what DIAG reported, for the fault locator
    function void capture_diag(word64_t rec);
      int unsigned mem = int'(rec[59:53]);
      if (mem >= NUM_MEMS) return;
      if (rec_kind(rec) == REC_DIAG_ENTRY) begin
        diag_point_t point;
        point.address = pack_addr(mem, int'(rec[52:51]), int'(rec[50:39]), int'(rec[38:35]));
        point.map     = '0;
        diag_points[mem].push_back(point);
      end else if (diag_points[mem].size() > 0) begin
        logic [143:0] wide = 144'(diag_points[mem][$].map);
        wide[int'(rec[52:51])*MAP_CHUNK_W+:MAP_CHUNK_W] = rec[47:0];
        diag_points[mem][$].map = wide[MAX_WIDTH-1:0];
      end
    endfunction

    function void diag_record(word64_t rec);
      cmd_rec cmd = null;
      capture_diag(rec);
      foreach (cmd_q[i]) begin
        if (!cmd_q[i].is_abort) begin
          cmd = cmd_q[i];
          break;
        end
      end
      if (cmd == null || cmd.diag_mem < 0) begin
        tb_error($sformatf("DIAG record with no DIAG running: %s", rec_text(rec)));
        return;
      end
      prepare_diag(cmd);
      if (rec_kind(rec) == REC_DIAG_ENTRY) cmd.diag_got_entries++;
      if (rec_kind(rec) == REC_SIGNATURE) cmd.diag_sig_records++;
      if (cmd.diag_expected.size() == 0 && rec_kind(rec) == REC_SIGNATURE &&
          cmd.diag_sig_got < cmd.diag_sig_optional.size()) begin
        if (rec != cmd.diag_sig_optional[cmd.diag_sig_got])
          tb_error($sformatf("DIAG of mem %0d: record %s, expected %s", cmd.diag_mem, rec_text(rec),
                             rec_text(cmd.diag_sig_optional[cmd.diag_sig_got])));
        cmd.diag_sig_got++;
        return;
      end
      if (cmd.diag_expected.size() == 0) begin
        tb_error($sformatf("DIAG of mem %0d: extra record %s", cmd.diag_mem, rec_text(rec)));
        return;
      end
      if (rec != cmd.diag_expected[0])
        tb_error($sformatf("DIAG of mem %0d: record %s, expected %s", cmd.diag_mem, rec_text(rec),
                           rec_text(cmd.diag_expected[0])));
      void'(cmd.diag_expected.pop_front());
    endfunction

    function void check_diag_completion(cmd_rec cmd, word64_t rec);
      int unsigned mem = cmd.diag_mem;
      int unsigned g = group_of(mem);
      int unsigned c = collar_of(mem);
      word64_t expected;
      prepare_diag(cmd);
      if (cmd.diag_expected.size() != 0)
        tb_error($sformatf("DIAG of mem %0d completed with %0d records missing, next %s", mem,
                           cmd.diag_expected.size(), rec_text(cmd.diag_expected[0])));
      if (!cmd.diag_sig_known) begin
        if (cmd.diag_sig_got != 0 && cmd.diag_sig_got != SIGNATURE_CHUNKS)
          tb_error($sformatf("DIAG of mem %0d streamed %0d of %0d SIGNATURE records", mem,
                             cmd.diag_sig_got, SIGNATURE_CHUNKS));
        cmd.diag_streamed = (cmd.diag_sig_got != 0);
        cmd.diag_matched  = cmd.diag_streamed && sig_last_matched[mem];
        tb_note($sformatf("DIAG of mem %0d: the last signature, open after a stop, was %sstreamed", mem,
                          cmd.diag_streamed ? "" : "not "));
      end
      expected = completion(OP_DIAG, RC_OK,
                            diag_payload(cmd.diag_entries, cmd.diag_overflow, cmd.diag_fails,
                                         result_known[mem] ? result_outcome[mem] : 0,
                                         cmd.diag_streamed, cmd.diag_matched));
      if (!result_known[mem]) begin
        expected[26:23] = rec[26:23];
      end
      if (rec != expected)
        tb_error($sformatf("DIAG of mem %0d completed as %s, expected %s", mem, rec_text(rec),
                           rec_text(expected)));
      else
        tb_note($sformatf("DIAG of mem %0d: %0d entries, %0d fails, overflow %0d", mem,
                          cmd.diag_entries, cmd.diag_fails, cmd.diag_overflow));
    endfunction

    // -------------------------------------------------------------------------
    // Status
    // -------------------------------------------------------------------------

    // Fault that the status word must show while a safety test holds one
    bit          status_fault      = 0;
    logic [3:0]  status_fault_code = '0;

    function void check_status_word(logic [31:0] bits, string where);
      status_word_t status = status_of(bits);
      if (!repair_busy && !repair_settling) begin
        if (status.repair_ready !== 1'b1) tb_error($sformatf("%s: repair_ready clear", where));
        if (status.repair_error !== rep.load_failed)
          tb_error($sformatf("%s: repair_error %0d, expected %0d", where, status.repair_error,
                             rep.load_failed));
      end
      if (status.fault !== status_fault || (status_fault && status.fault_code !== status_fault_code))
        tb_error($sformatf("%s: fault %b code %0d, expected %0d code %0d", where, status.fault,
                           status.fault_code, status_fault, status_fault_code));
      if (status.res_level > RES_DEPTH) tb_error($sformatf("%s: res_level %0d", where, status.res_level));
      if (status.cmd_level > CMD_DEPTH) tb_error($sformatf("%s: cmd_level %0d", where, status.cmd_level));
      if (!infield.status_matches(status.infield))
        tb_error($sformatf("%s: infield %0d, expected %0d", where, status.infield, infield.engaged));
      // A popped word shows its opcode as written, so while busy an invalid
      // word can show any opcode, 0 included, until its completion is written
      if (!status.busy && status.opcode != 0)
        tb_error($sformatf("%s: opcode %0d while not busy", where, status.opcode));
      if (status.unreachable != 0 && !allow_unreachable)
        tb_error($sformatf("%s: groups 0x%02h unreachable", where, status.unreachable));
    endfunction

    // -------------------------------------------------------------------------
    // Waiting
    // -------------------------------------------------------------------------

    // Wait until every outstanding command has completed
    task automatic drain(longint unsigned limit_cycles, string what = "commands");
      longint unsigned start = cycle;
      bit was_on = collector_on;
      collector_on = 1;
      while (cmd_q.size() > 0 || status_pending > 0) begin
        @(posedge apb.vif.clk);
        if (cycle - start > limit_cycles) begin
          tb_error($sformatf("%s not complete after %0d cycles: %0d commands, %0d STATUS outstanding",
                             what, limit_cycles, cmd_q.size(), status_pending));
          if (cmd_q.size() > 0) tb_error($sformatf("oldest outstanding command 0x%016h", cmd_q[0].word));
          cmd_q.delete();
          status_pending = 0;
          break;
        end
      end
      collector_on = was_on;
    endtask

    // Wait for a quiet result FIFO and check that nothing else arrives
    task automatic expect_quiet(int unsigned cycles);
      word64_t rec;
      bit was_on = collector_on;
      collector_on = 0;
      repeat (cycles) @(posedge apb.vif.clk);
      fetch(rec);
      if (rec_kind(rec) != REC_EMPTY) tb_error($sformatf("unexpected record %s", rec_text(rec)));
      collector_on = was_on;
    endtask

    // Issue, wait for the completion and check the result table
    task automatic run_and_check(run_args_t args, longint unsigned limit_cycles = 2_000_000,
                                 bit via_jtag = 0);
      cmd_rec cmd;
      issue_run(args, cmd, via_jtag);
      drain(limit_cycles, "RUN");
      check_results();
    endtask

    task automatic diag_and_check(int unsigned mem, longint unsigned limit_cycles = 50_000);
      cmd_rec cmd;
      issue(diag_word(mem), cmd);
      drain(limit_cycles, "DIAG");
    endtask

    // Write microcode entries through APB and keep the shadow
    task automatic load_program(int unsigned start, program_t prog);
      foreach (prog[i]) begin
        logic [17:0] entry = prog[i];
        if (i == prog.size() - 1) entry[17] = 1'b1;
        write_microcode(start + i, entry);
      end
    endtask

    // Write one microcode entry through APB exactly as given
    task automatic write_microcode(int unsigned entry, logic [17:0] bits);
      apb.write_ok(REG_UCODE_BASE + 12'(4 * entry), {14'h0, bits});
      ucode[entry]         = bits;
      ucode_written[entry] = 1;
      microcode_written();
    endtask

    // Every microcode write drops the keys of the user algorithm, and counts
    // against the failing settings of alg 3
    function void microcode_written();
      sig_pushed.microcode_written();
      rep.ucode_writes++;
    endfunction

    // A microcode CONFIG that completed ABORTED wrote nothing
    function void microcode_uncounted(cmd_rec cmd);
      if (!cmd.ucode_counted) return;
      cmd.ucode_counted = 0;
      rep.ucode_writes--;
    endfunction

    // Take the SIG register of a memory whose flag a stop left open. A flag
    // of alg 3 may come from a job before or after a microcode write, so its
    // count stays open.
    function void signature_register_taken(int unsigned m, logic [31:0] bits);
      sig_fail[m]          = bits[16];
      sig_setting[m]       = bits[15:0];
      sig_setting_known[m] = 1;
      sig_reg_known[m]     = 1;
      sig_writes_known[m]  = !(bits[16] && bits[15:14] == 2'd3);
    endfunction

    // -------------------------------------------------------------------------
    // Expected signatures
    // -------------------------------------------------------------------------

    // Signature of a job of the setting on the memory as it stands: the
    // operations run on a copy of its reference memory, and every read word,
    // through the port's scramble and masked to the width, is folded in
    // order. fault_free runs it on the copy without its faults. Retention
    // faults follow the copy's own clock, which does not advance, so they are
    // not predicted.
    function signature_t predict_signature(int unsigned mem, setting_t setting,
                                           bit fault_free = 0);
      ref_memory   twin = agents[mem].refmem.copy();
      program_t    prog;
      int unsigned bgs[$];
      march_iter   iter;
      march_op_t   op;
      signature_t  value = '0;
      if (fault_free) twin.clear_faults();
      prog = (setting[15:14] == 2'd3) ? user_program(int'(setting[13:9])) :
          rom_program(int'(setting[15:14]));
      for (int unsigned b = 0; b < NUM_BG; b++) if (setting[b]) bgs.push_back(b);
      iter = new(mem, prog, bgs);
      while (iter.next(op)) begin
        if (op.write) twin.write(op.addr, op.data);
        else value = signature_fold(value, (twin.read(op.addr) ^ agents[mem].scramble(op.addr)) &
                                            mem_mask(mem));
      end
      return value;
    endfunction

    // Write an expected signature and its key by SIGNATURE, chunk 0 first
    task automatic write_signature(int unsigned mem, setting_t setting, signature_t value,
                                   bit wait_done = 1);
      cmd_rec cmd;
      for (int unsigned c = 0; c < SIGNATURE_CHUNKS; c++)
        issue(signature_word(mem, c, signature_chunk(value, c)), cmd);
      issue(key_word(mem, setting), cmd);
      if (wait_done) drain(20_000, "SIGNATURE");
    endtask

    // Setting of a RUN's jobs
    function setting_t run_setting(run_args_t args);
      return setting_of(args.alg, args.start, args.bg_all ? every_background() :
                        (args.bg_mask & every_background()));
    endfunction

    // Whether a RUN puts a memory in signature mode
    function bit runs_in_signature(run_args_t args, int unsigned mem);
      bit selected;
      if (args.by_mem) selected = (mem == args.mem);
      else selected = (args.groups == 8'hFF) || args.groups[group_of(mem)];
      return selected && args.alg != ALG_TRANSPARENT && (args.misr || !mem_compare(mem));
    endfunction

    // Write the predicted signature of every memory that a RUN runs in
    // signature mode, so that a fault-free memory passes it
    task automatic sign_run(run_args_t args, bit fault_free = 0);
      setting_t setting = run_setting(args);
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        if (!runs_in_signature(args, m)) continue;
        write_signature(m, setting, predict_signature(m, setting, fault_free));
      end
    endtask

    // Sign, then issue the RUN and check it
    task automatic signed_run_and_check(run_args_t args, longint unsigned limit_cycles = 2_000_000,
                                        bit via_jtag = 0);
      sign_run(args);
      run_and_check(args, limit_cycles, via_jtag);
    endtask

    task automatic set_weight(int unsigned mem, int unsigned weight);
      weights[mem] = weight;
      apb.write_ok(REG_WEIGHT_BASE + 12'(4 * (mem / 8)), weight_word(mem / 8));
    endtask

    task automatic set_budget(int unsigned budget);
      budget_reg = budget;
      apb.write_ok(REG_BUDGET, 32'(budget));
    endtask

    // Write WATCHDOG through APB, which answers pslverr and keeps its value
    // for a setting below 64
    task automatic write_watchdog(logic [31:0] data);
      bit error;
      bit refused = !watchdog_setting_valid(data);
      apb.write(REG_WATCHDOG, data, error);
      if (error != refused)
        tb_error($sformatf("APB write of 0x%08h to WATCHDOG: pslverr %0d, expected %0d", data,
                           error, refused));
      if (!refused) watchdog_reg = data[23:0];
    endtask

    // Forget every shadow word of the memories, for example after faults
    function void forget_all();
      foreach (agents[m]) agents[m].forget();
    endfunction

    function int worst_element_overhead(output string text);
      int worst = -1000000;
      text = "no element measured";
      foreach (agents[m]) begin
        if (agents[m].elements_measured > 0 && agents[m].worst_overhead > worst) begin
          worst = agents[m].worst_overhead;
          text  = agents[m].worst_text;
        end
      end
      return worst;
    endfunction

    // -------------------------------------------------------------------------
    // Repair image, analysis and fuses
    // -------------------------------------------------------------------------

    function void fuse_timing(int unsigned addr, logic [31:0] data);
      if (addr == REG_FUSE_PROG) fuse_prog_reg = data[15:0];
      else if (addr == REG_FUSE_SENSE) fuse_sense_reg = data[15:0];
      else fuse_retry_reg = data;
      efuse_registry.prog_cycles  = fuse_prog_reg;
      efuse_registry.sense_cycles = fuse_sense_reg;
    endfunction

    // Loads allowed after a CRC failure, at least one
    function int unsigned fuse_loads();
      return (fuse_retry_reg[7:4] == 0) ? 1 : int'(fuse_retry_reg[7:4]);
    endfunction

    // Fuse words as the loader will read them
    function void fuse_contents(output logic [15:0] words[FUSE_WORDS]);
      foreach (words[a]) words[a] = efuse_registry.steady(a);
    endfunction

    function void fuse_cells(output logic [15:0] words[FUSE_WORDS]);
      foreach (words[a]) words[a] = efuse_registry.cells[a];
    endfunction

    function void check_port(int unsigned mem, string where);
      repair_port_t expected;
      expected = port_of(rep.collar[mem]);
      if (!port_matches(port_seen[mem], expected))
        tb_error($sformatf("%s: repair port of mem %0d is%s, expected%s", where, mem,
                           port_text(port_seen[mem]), port_text(expected)));
    endfunction

    function void check_all_ports(string where);
      for (int unsigned m = 0; m < NUM_MEMS; m++) check_port(m, where);
    endfunction

    // Called at every rising edge with the repair ports just before it. The
    // memories access through the new port at this edge, so words moved by
    // por_n are taken now, ahead of the accesses of this edge.
    function void repair_tick(repair_port_t ports[NUM_MEMS]);
      foreach (ports[m]) begin
        if (ports[m] !== port_seen[m]) begin
          repair_port_t old_port = port_seen[m];
          if (armed && !repair_busy)
            tb_error($sformatf("repair port of mem %0d changed to%s with no repair operation running",
                               m, port_text(ports[m])));
          if (armed && agents[m].busy && !fuse_reloading)
            tb_error($sformatf("repair port of mem %0d changed in test mode", m));
          port_seen[m] = ports[m];
          agents[m].refmem.set_repair(ports[m]);
          if (fuse_reloading) spare_words_moved(m, old_port, ports[m]);
        end
        if (agents[m].analysis_due && !agents[m].reads_pending()) begin
          agents[m].analysis_due = 0;
          job_analysed(agents[m]);
        end
      end
    endfunction

    // A finished job of a RUN or of a re-test, once its last read is checked
    function void job_analysed(mem_agent agent);
      int unsigned m = agent.mem;
      run_rec run = agent.run;
      if (run == null) return;
      if (!run.retest && image_at_result) begin
        if (agent.result_early) begin
          agent.result_early = 0;
          if (agent.result_counts) image_job_done(agent, run, agent.job_points);
          return;
        end
        agent.image_waiting = 1;
        agent.image_run     = run;
        agent.image_points  = agent.job_points;
        return;
      end
      if (!run.retest) begin
        image_job_done(agent, run, agent.job_points);
        return;
      end
      rep.soft_job_done(m, agent.job_points);
      tb_note($sformatf("mem %0d: re-test of %s pause %0d %s (%0d fail points)", m,
                        setting_text(run.job_setting[m]), run.job_pause[m],
                        agent.job_points.size() == 0 ? "passed" : "failed",
                        agent.job_points.size()));
      foreach (run.selected[n]) if (run.selected[n] && !run.finished[n]) return;
      run.done = 1;
      foreach (runs[i]) if (runs[i] == run) begin
        runs.delete(i);
        break;
      end
      foreach (soft_runs[i]) if (soft_runs[i] == run) begin
        soft_runs.delete(i);
        break;
      end
      if (soft_runs.size() == 0) retest_pass();
    endfunction

    function void image_job_done(mem_agent agent, run_rec run, point_t points[$]);
      int unsigned m = agent.mem;
      int unsigned bg_mask = 0;
      foreach (run.bgs[i]) bg_mask |= 1 << run.bgs[i];
      rep.run_job_done(m, points, run.args.alg, bg_mask, run.args.start, run.pause,
                       run.ucode_writes);
      if (points.size() > 0)
        tb_note($sformatf("mem %0d: %0d fail points, verdict now %s, allocation%s", m,
                          points.size(), rep.image[m].verdict.name(),
                          alloc_text(rep.image[m].alloc)));
    endfunction

    // Start the next re-test pass of REPAIR SOFT. The passes of a round are
    // March C, slot 0 and slot 1, each over the memories of the round that
    // hold that setting and have not failed a re-test of the round.
    int unsigned soft_next_pass = 0;

    function void retest_pass();
      while (1) begin
        while (soft_next_pass < 1 + RETEST_SLOTS) begin
          run_rec      run = null;
          int unsigned pass = soft_next_pass++;
          string       text = "";
          for (int unsigned m = 0; m < NUM_MEMS; m++) begin
            retest_slot_t setting;
            if (!rep.soft_retest[m] || rep.soft_failed[m]) continue;
            if (!rep.retest_setting(m, pass, setting)) continue;
            if (run == null) begin
              run = new(next_run_id++);
              run.retest     = 1;
              run.binds      = 1;
              run.args       = run_mem(m, setting.alg, 0, setting.bg_mask, 0, setting.pause,
                                       setting.start);
              run.push_cycle = cycle;
              run.budget     = budget_reg;
            end
            run.job_alg[m]     = setting.alg;
            run.job_pause[m]   = setting.pause;
            run.job_setting[m] = setting_of(setting.alg, setting.start, setting.bg_mask);
            run.job_prog[m]    = (setting.alg == ALG_USER) ? user_program(setting.start) :
                rom_program(setting.alg);
            for (int unsigned b = 0; b < NUM_BG; b++) if (setting.bg_mask[b]) run.job_bgs[m].push_back(b);
            run.selected[m] = 1;
            result_known[m] = 0;
            text = {text, $sformatf(", mem %0d %s pause %0d", m, setting_text(run.job_setting[m]),
                                    setting.pause)};
          end
          if (run != null) begin
            runs.push_back(run);
            soft_runs.push_back(run);
            tb_note($sformatf("REPAIR SOFT round %0d: re-test pass %s%s", rep.soft_round,
                              pass == 0 ? "March C" : $sformatf("slot %0d", pass - 1), text));
            return;
          end
        end

        // Round over
        if (!rep.soft_round_done()) return;
        soft_next_pass = 0;
      end
    endfunction

    // Predict a command of the repair unit when it is pushed
    function void repair_issue(cmd_rec cmd);
      logic [15:0] words[FUSE_WORDS];
      cmd.repair_op = 1;
      if (cmd_q.size() != 0)
        tb_error($sformatf("testbench: command 0x%016h pushed behind others, the model needs it alone",
                           cmd.word));
      case (cmd.opcode)
        OP_REPAIR_SOFT: begin
          repair_busy  = 1;
          soft_running = 1;
          foreach (soft_before[m]) soft_before[m] = rep.collar[m];
          foreach (soft_flagged[m]) begin
            if (!sig_reg_known[m])
              tb_error($sformatf("testbench: REPAIR SOFT while the signature-fail flag of mem %0d is open",
                                 m));
            soft_flagged[m]          = sig_fail[m] && rep.image[m].analysed;
            rep.soft_excluded[m] = sig_fail[m];
          end
          rep.soft_begin();
          soft_next_pass = 0;
          retest_pass();
        end
        OP_FUSE_PROGRAM: begin
          int unsigned records;
          fuse_cells(words);
          efuse_registry.allowed = 1;
          cmd.fuse_pulse_mark = efuse_registry.pulse_address.size();
          cmd.fuse_first = nmb_ref_pkg::list_end(words);
          rep.segment_words(cmd.fuse_words, records);
          if (cmd.fuse_fail_expected || fuse_fail_next) begin
            cmd.fuse_fail_expected = 1;
            fuse_fail_next = 0;
          end
        end
        OP_FUSE_LOAD: begin
          repair_busy = 1;
          efuse_registry.allowed = 1;
          fuse_contents(words);
          rep.load(words, fuse_failed_loads, fuse_loads());
          fuse_failed_loads = 0;
        end
        default: ;
      endcase
    endfunction

    // The next FUSE PROGRAM must fail its verify
    bit fuse_fail_next = 0;

    function void repair_record(word64_t rec);
      cmd_rec cmd = null;
      foreach (cmd_q[i]) begin
        if (!cmd_q[i].is_abort) begin
          cmd = cmd_q[i];
          break;
        end
      end
      if (cmd == null || !(cmd.opcode inside {OP_ANALYZE, OP_REPAIR_SOFT})) begin
        tb_error($sformatf("%s record with no ANALYZE or REPAIR SOFT running: 0x%016h",
                           rec_kind(rec) == REC_VERDICT ? "VERDICT" : "SPARE", rec));
        return;
      end
      cmd.repair_records.push_back(rec);
    endfunction

    // Compare received records with expected ones, bits set in the mask
    function void compare_records(string what, word64_t seen[$], word64_t expected[$],
                                  word64_t masks[$]);
      if (seen.size() != expected.size())
        tb_error($sformatf("%s: %0d records, expected %0d", what, seen.size(), expected.size()));
      foreach (expected[i]) begin
        if (i >= seen.size()) break;
        if ((seen[i] & masks[i]) !== (expected[i] & masks[i]))
          tb_error($sformatf("%s: record %0d is 0x%016h, expected 0x%016h (mask 0x%016h)", what, i,
                             seen[i], expected[i], masks[i]));
      end
    endfunction

    function void repair_completion(cmd_rec cmd, word64_t rec);
      case (cmd.opcode)
        OP_ANALYZE:      analyze_completion(cmd, rec);
        OP_REPAIR_SOFT:  soft_completion(cmd, rec);
        OP_FUSE_PROGRAM: program_completion(cmd, rec);
        default:         load_completion(cmd, rec);
      endcase
    endfunction

    // An analysis, repair or fuse command stopped by ABORT
    // The last-program-failed bit after an aborted FUSE PROGRAM is the
    // design's choice, so it is not compared until the next program ends
    bit program_status_known = 1;

    function void repair_aborted(cmd_rec cmd);
      if (cmd.opcode == OP_FUSE_PROGRAM) program_status_known = 0;
      if (cmd.opcode inside {OP_FUSE_LOAD, OP_REPAIR_SOFT}) repair_busy = 0;
      if (cmd.opcode == OP_REPAIR_SOFT) begin
        soft_running = 0;
        foreach (soft_runs[i]) soft_runs[i].done = 1;
        soft_runs.delete();
      end
    endfunction

    function void analyze_completion(cmd_rec cmd, word64_t rec);
      logic [7:0]  groups = cmd.word[CF_GROUPS_LSB+:8];
      int unsigned counts[4];
      alloc_t      reported[NUM_MEMS];
      word64_t     expected[$];
      word64_t     masks[$];
      logic [51:0] payload;
      rcode_e      code;

      // Adopt the design's choice where the analysis allowed several
      foreach (reported[m]) reported[m] = '0;
      foreach (cmd.repair_records[i]) begin
        word64_t     item = cmd.repair_records[i];
        int unsigned m = int'(item[59:53]);
        int unsigned s = item[52] ? SPARE_ROWS + int'(item[51]) : int'(item[51]);
        if (rec_kind(item) != REC_SPARE || m >= NUM_MEMS || s >= NUM_SPARES) continue;
        reported[m].used[s]      = item[50];
        reported[m].defective[s] = item[49];
        reported[m].line[s]      = item[13:0];
      end
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        if (groups != 8'hFF && !groups[group_of(m)]) continue;
        if (!rep.adopt(m, reported[m]))
          tb_error($sformatf("ANALYZE: mem %0d reports allocation%s, the analysis allows%s", m,
                             alloc_text(reported[m]), alloc_text(rep.image[m].alloc)));
        if (!sig_reg_known[m])
          tb_error($sformatf("testbench: ANALYZE while the signature-fail flag of mem %0d is open", m));
        expected.push_back(signature_verdict(rep.verdict_record(m, 0), m));
        masks.push_back('1);
        for (int unsigned s = 0; s < NUM_SPARES; s++) begin
          if (!rep.spare_reported(m, s)) continue;
          expected.push_back(rep.spare_record(m, s));
          masks.push_back('1);
        end
      end
      rep.analyze(groups, counts);
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        if ((groups != 8'hFF && !groups[group_of(m)]) || !sig_fail[m]) continue;
        counts[rep.image[m].verdict]--;
        counts[VD_UNREPAIRABLE]++;
      end
      compare_records("ANALYZE", cmd.repair_records, expected, masks);
      payload = '0;
      payload[51:44] = 8'(counts[VD_CLEAN]);
      payload[43:36] = 8'(counts[VD_REPAIRABLE]);
      payload[35:28] = 8'(counts[VD_EXHAUSTED]);
      payload[27:20] = 8'(counts[VD_UNREPAIRABLE]);
      code = (counts[VD_EXHAUSTED] + counts[VD_UNREPAIRABLE] > 0) ? RC_FAIL : RC_OK;
      if (rec != completion(OP_ANALYZE, code, payload))
        tb_error($sformatf("ANALYZE completed as %s, expected %s", rec_text(rec),
                           rec_text(completion(OP_ANALYZE, code, payload))));
      else
        tb_note($sformatf("ANALYZE completed: %0d clean, %0d repairable, %0d exhausted, %0d unrepairable",
                          counts[0], counts[1], counts[2], counts[3]));
    endfunction

    // A memory with its signature-fail flag set reads unrepairable, with the
    // signature bit
    function word64_t signature_verdict(word64_t rec, int unsigned mem);
      if (!sig_fail[mem]) return rec;
      rec[52:51] = 2'(VD_UNREPAIRABLE);
      rec[34]    = 1'b1;
      return rec;
    endfunction

    function void soft_completion(cmd_rec cmd, word64_t rec);
      word64_t     expected[$];
      word64_t     masks[$];
      int unsigned repaired = 0;
      int unsigned failed = 0;
      int unsigned not_run = 0;
      logic [51:0] payload;
      rcode_e      code;
      repair_busy  = 0;
      soft_running = 0;
      if (soft_runs.size() != 0) begin
        tb_error($sformatf("REPAIR SOFT completed with %0d re-test runs not finished", soft_runs.size()));
        foreach (soft_runs[i]) soft_runs[i].done = 1;
        soft_runs.delete();
      end

      // One VERDICT record per member, and per analysed memory with its
      // signature-fail flag set, which counts as not repaired. Only a
      // repaired memory has defined tested and analysed flags (both clear).
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        word64_t mask = '1;
        bit      member = 0;
        foreach (rep.soft_members[i]) if (rep.soft_members[i] == m) member = 1;
        if (!member && !soft_flagged[m]) continue;
        if (!member) begin
          mask[50:49] = 2'b00;
          expected.push_back(signature_verdict(rep.verdict_record(m, 0), m));
          masks.push_back(mask);
          failed++;
          continue;
        end
        expected.push_back(rep.verdict_record(m, rep.soft_repaired[m]));
        if (!rep.soft_repaired[m]) mask[50:49] = 2'b00;
        else mask[50] = 1'b0;
        masks.push_back(mask);
        if (rep.soft_repaired[m]) repaired++;
        else if (rep.soft_not_run[m]) not_run++;
        else failed++;
      end
      compare_records("REPAIR SOFT", cmd.repair_records, expected, masks);
      payload = '0;
      payload[51:44] = 8'(repaired);
      payload[43:36] = 8'(failed);
      payload[35:28] = 8'(not_run);
      if (not_run > 0) code = RC_NOT_TESTED;
      else if (failed > 0) code = RC_FAIL;
      else code = RC_OK;
      if (rec != completion(OP_REPAIR_SOFT, code, payload))
        tb_error($sformatf("REPAIR SOFT completed as %s, expected %s", rec_text(rec),
                           rec_text(completion(OP_REPAIR_SOFT, code, payload))));
      else
        tb_note($sformatf("REPAIR SOFT completed: %0d repaired, %0d not repaired in %0d rounds",
                          repaired, failed, rep.soft_round));
      check_all_ports("after REPAIR SOFT");
    endfunction

    function void program_completion(cmd_rec cmd, word64_t rec);
      logic [15:0] words[FUSE_WORDS];
      int unsigned records = (cmd.fuse_words.size() == 0) ? 0 : (cmd.fuse_words.size() - 3) / 2;
      int unsigned first = cmd.fuse_first;
      logic [51:0] payload = '0;
      efuse_registry.allowed = 0;
      program_status_known = 1;
      fuse_cells(words);

      // Nothing to burn, or no room
      if (records == 0 || first + cmd.fuse_words.size() > FUSE_WORDS) begin
        rcode_e code = (records == 0) ? RC_OK : RC_FUSE_ERROR;
        if (efuse_registry.pulse_address.size() != cmd.fuse_pulse_mark)
          tb_error("FUSE PROGRAM pulsed a fuse with nothing to burn or no room");
        if (rec_code(rec) != code || rec_opcode(rec) != OP_FUSE_PROGRAM || rec[51:44] != 0)
          tb_error($sformatf("FUSE PROGRAM completed as %s, expected %s", rec_text(rec),
                             rec_text(completion(OP_FUSE_PROGRAM, code, payload))));
        if (code == RC_FUSE_ERROR) rep.program_failed = 1;
        return;
      end

      // A verify that never passes leaves the segment uncommitted
      if (cmd.fuse_fail_expected) begin
        if (rec_code(rec) != RC_FUSE_ERROR)
          tb_error($sformatf("FUSE PROGRAM completed as %s, expected FUSE_ERROR", rec_text(rec)));
        check_uncommitted(cmd, "failed FUSE PROGRAM");
        rep.program_failed = 1;
        rep.first_free     = first + cmd.fuse_words.size();
        return;
      end

      payload[51:44] = 8'(records);
      payload[43:35] = 9'(first + cmd.fuse_words.size());
      if (rec != completion(OP_FUSE_PROGRAM, RC_OK, payload))
        tb_error($sformatf("FUSE PROGRAM completed as %s, expected %s", rec_text(rec),
                           rec_text(completion(OP_FUSE_PROGRAM, RC_OK, payload))));
      foreach (cmd.fuse_words[i])
        if (words[first+i] !== cmd.fuse_words[i])
          tb_error($sformatf("FUSE PROGRAM: word %0d is 0x%04h, expected 0x%04h", first + i,
                             words[first+i], cmd.fuse_words[i]));
      check_program_order(cmd);
      rep.program_done();
      rep.program_failed = 0;
      rep.first_free     = first + cmd.fuse_words.size();
      tb_note($sformatf("FUSE PROGRAM completed: %0d records at word %0d", records, first));
    endfunction

    // Header first with bit 15 last, then records and CRC, commit bits last
    function void check_program_order(cmd_rec cmd);
      int unsigned first = cmd.fuse_first;
      int unsigned last = first + cmd.fuse_words.size() - 1;
      int unsigned previous = first;
      bit          marked = 0;
      for (int i = cmd.fuse_pulse_mark; i < efuse_registry.pulse_address.size(); i++) begin
        int unsigned address = efuse_registry.pulse_address[i];
        int unsigned bit_index = efuse_registry.pulse_bit[i];
        if (address < first || address > last) begin
          tb_error($sformatf("FUSE PROGRAM pulsed word %0d outside its segment", address));
          continue;
        end
        if (!cmd.fuse_words[address-first][bit_index])
          tb_error($sformatf("FUSE PROGRAM pulsed word %0d bit %0d, which is a zero", address, bit_index));
        if (address < previous)
          tb_error($sformatf("FUSE PROGRAM went back from word %0d to word %0d", previous, address));
        if (address == first && marked && bit_index != 15)
          tb_error("FUSE PROGRAM pulsed a record count bit after header bit 15");
        if (address == first && bit_index == 15) marked = 1;
        previous = address;
      end
    endfunction

    function void check_uncommitted(cmd_rec cmd, string where);
      logic [15:0] words[FUSE_WORDS];
      int unsigned first = cmd.fuse_first;
      fuse_cells(words);
      if (words[first] !== cmd.fuse_words[0])
        tb_error($sformatf("%s: header 0x%04h, expected 0x%04h", where, words[first],
                           cmd.fuse_words[0]));
      if (words[first+cmd.fuse_words.size()-1] !== 16'h0)
        tb_error($sformatf("%s: commit word 0x%04h, expected uncommitted", where,
                           words[first+cmd.fuse_words.size()-1]));
    endfunction

    function logic [51:0] load_payload();
      logic [51:0] payload = '0;
      payload[51:44] = 8'(rep.applied);
      payload[43:36] = 8'(rep.skipped);
      payload[35:34] = 2'(rep.loads_made);
      payload[33:25] = 9'(rep.first_free);
      return payload;
    endfunction

    function void load_completion(cmd_rec cmd, word64_t rec);
      word64_t expected;
      repair_busy = 0;
      efuse_registry.allowed = 0;
      expected = completion(OP_FUSE_LOAD, rep.load_failed ? RC_FUSE_ERROR : RC_OK, load_payload());
      if (rep.load_failed) expected[33:25] = rec[33:25];
      if (rec != expected)
        tb_error($sformatf("FUSE LOAD completed as %s, expected %s", rec_text(rec), rec_text(expected)));
      else
        tb_note($sformatf("FUSE LOAD completed: %0d applied, %0d skipped, %0d loads%s", rep.applied,
                          rep.skipped, rep.loads_made, rep.load_failed ? ", failed" : ""));
      check_all_ports("after FUSE LOAD");
    endfunction

    // por_n alone, at the edge where the units enter reset. The collars
    // drop their repairs and saved words, so the word that a transparent
    // test holds keeps the value of its last write.
    function void por_entered();
      fuse_reloading  = 1;
      repair_busy     = 1;
      repair_settling = 0;
      if (efuse_registry != null) efuse_registry.allowed = 1;
      foreach (agents[m])
        if (agents[m].iter != null && agents[m].iter.transparent)
          infield.exempt_word(m, agents[m].iter.save_addr);
    endfunction

    // Whether a spare of the repair port covers a word
    function bit spare_covers(int unsigned mem, repair_port_t port, int unsigned addr);
      if (port.col_en != '0) return 1;
      for (int unsigned s = 0; s < SPARE_ROWS; s++)
        if (port.row_en[s] && row_line(cfg_geom(mem), addr) == int'(port.row_addr[s])) return 1;
      return 0;
    endfunction

    // A repair that por_n changed moves words between a spare and the
    // memory's own cells, whose contents no write of the test defined. The
    // reference takes them from the memory, and the functional shadows and
    // in-field contents drop them.
    function void spare_words_moved(int unsigned mem, repair_port_t old_port, repair_port_t new_port);
      if (!sram_registry.exists(mem)) return;
      for (int unsigned i = 0; i < mem_words(mem); i++) begin
        int unsigned addr = linear_addr(mem, i, 0);
        if (!spare_covers(mem, old_port, addr) && !spare_covers(mem, new_port, addr)) continue;
        agents[mem].refmem.write(addr, sram_registry[mem].peek_through(new_port, addr));
        agents[mem].shadow.delete(addr);
        infield.exempt_word(mem, addr);
      end
    endfunction

    // The image rebuilt after rst_n stopped REPAIR SOFT comes from the
    // allocation that each collar holds
    function void soft_cut_settled();
      foreach (port_seen[m])
        if (!port_matches(port_seen[m], port_of(rep.collar[m])) &&
            port_matches(port_seen[m], port_of(soft_before[m])))
          rep.collar[m] = soft_before[m];
      rep.rebuild();
      soft_cut    = 0;
      repair_busy = 0;
    endfunction

    // The fuse load after por_n alone has ended with repair_ready
    function void por_load_done();
      fuse_reloading = 0;
      soft_cut       = 0;
      power_up_load();
      check_all_ports("after por_n");
      if (efuse_registry != null) efuse_registry.allowed = 0;
      repair_busy = 0;
    endfunction

    // Power-up: the load that follows por_n
    function void power_up_load();
      logic [15:0] words[FUSE_WORDS];
      fuse_contents(words);
      rep.load(words, fuse_failed_loads, fuse_loads());
      fuse_failed_loads = 0;
    endfunction

    // FUSE_STATUS after a load or a program
    task automatic check_fuse_status(string where);
      logic [31:0] expected = '0;
      logic [31:0] mask = 32'h1FFF_FFFF;
      expected[7:0]   = 8'(rep.applied);
      expected[15:8]  = 8'(rep.skipped);
      expected[17:16] = 2'(rep.loads_made);
      expected[18]    = rep.load_failed;
      expected[19]    = rep.program_failed;
      expected[28:20] = 9'(rep.first_free);
      if (rep.load_failed) mask[28:20] = '0;
      if (!program_status_known) mask[19] = 1'b0;
      apb.expect_read(REG_FUSE_STATUS, expected, 0, mask);
    endtask
  endclass

  // Print a target line
  function automatic void report_target(string name, string value, string limit, bit pass);
    $display("TARGET %s: %s (limit %s) %s", name, value, limit, pass ? "PASS" : "FAIL");
    if (!pass) error_count++;
  endfunction

`include "tb_top_infield.svh"

endpackage
