// Fail log testbench

module tb_diag;

  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_log_model_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 400_000;
  localparam int unsigned HISTORY_KEEP = 1024;
  localparam int unsigned READOUT_CYCLES = 4;

  logic clk;
  logic rst_n;
  logic busy;

  nmb_fail_if fail_if ();
  nmb_diag_if diag_if ();

  nmb_diag u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .fail_in(fail_if),
      .diag   (diag_if),
      .busy   (busy)
  );

  log_model model;
  log_model history[longint];
  log_model cleared[longint];
  longint edges;
  longint cycle;
  longint last_clear;
  int unsigned errors;
  int unsigned readouts;
  int unsigned window_checks;
  int unsigned off_time;
  longint worst_readout;
  bit reader_on;
  bit reader_done;

  // Keys driven in recent cycles, for repeats at a chosen distance
  bit recent_valid[4];
  fail_t recent_fail[4];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Edge counter, read before its update by every process woken at the edge
  initial edges = 0;
  always @(posedge clk) edges <= edges + 1;

  // Follow what the log samples at every edge
  initial begin
    model = new();
    cycle = 0;
    last_clear = -1000;
    history[0] = model.copy();
    forever begin
      @(posedge clk);
      cycle = edges + 1;
      // A fail that comes with a clear is the first of the new log, so the empty
      // log in between is a state that a read-out may see as well
      if (!rst_n || fail_if.clear) begin
        model.clear();
        last_clear = cycle;
        cleared[cycle] = model.copy();
      end
      if (rst_n && fail_if.valid) begin
        model.apply(fail_if.fail);
      end
      if (!rst_n || fail_if.clear || fail_if.valid || !history.exists(cycle - 1)) begin
        history[cycle] = model.copy();
      end else begin
        history[cycle] = history[cycle-1];
      end
      if (history.exists(cycle - HISTORY_KEEP)) history.delete(cycle - HISTORY_KEEP);
      if (cleared.exists(cycle - HISTORY_KEEP)) cleared.delete(cycle - HISTORY_KEEP);
    end
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "FAIL tb_diag: time-out after %0d cycles", TIMEOUT_CYCLES);
  end

  function automatic string show(diag_rsp_t rsp);
    return $sformatf(
        "found %0d index %0d collar %0d addr %0h map %0h count %0d element %0d bg %0d fails %0d overflow %0d",
        rsp.found,
        rsp.index,
        rsp.entry.collar,
        rsp.entry.addr,
        rsp.entry.map,
        rsp.entry.count,
        rsp.entry.element,
        rsp.entry.bg,
        rsp.fails,
        rsp.overflow
    );
  endfunction

  function automatic void error(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  // Drive one cycle of the fail stream
  task automatic drive(bit valid, fail_t fail, bit clear);
    fail_if.valid <= valid;
    fail_if.fail  <= fail;
    fail_if.clear <= clear;
    for (int d = 3; d > 0; d--) begin
      recent_valid[d] = recent_valid[d-1];
      recent_fail[d]  = recent_fail[d-1];
    end
    recent_valid[0] = valid;
    recent_fail[0]  = fail;
    @(posedge clk);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) drive(1'b0, '0, 1'b0);
  endtask

  function automatic fail_t random_fail(int unsigned addr_range);
    fail_t fail;
    fail.collar = COLLAR_W'($urandom_range(COLLARS_PER_GROUP - 1));
    fail.addr = maddr_t'($urandom_range(addr_range - 1));
    fail.map = '0;
    if ($urandom_range(1)) begin
      fail.map[$urandom_range(MAX_WIDTH-1)] = 1'b1;
    end else begin
      for (int b = 0; b < MAX_WIDTH; b += 32) fail.map[b+:32] = $urandom();
    end
    fail.element = ELEM_W'($urandom_range(12));
    fail.bg = BG_W'($urandom_range(NUM_BG - 1));
    return fail;
  endfunction

  // Same key as a recent fail, new map and tag
  function automatic fail_t repeat_fail(fail_t old, int unsigned addr_range);
    fail_t fail = random_fail(addr_range);
    fail.collar = old.collar;
    fail.addr   = old.addr;
    return fail;
  endfunction

  // Random stream with repeats at distance 1, 2 and 3
  task automatic random_stream(int unsigned cycles, int unsigned addr_range,
                               int unsigned clear_per_mille);
    for (int unsigned c = 0; c < cycles; c++) begin
      int unsigned pick = $urandom_range(99);
      int unsigned distance = $urandom_range(3, 1);
      bit clear = ($urandom_range(999) < clear_per_mille);
      if (pick < 25) begin
        drive(1'b0, '0, clear);
      end else if (pick < 65 && recent_valid[distance-1]) begin
        drive(1'b1, repeat_fail(recent_fail[distance-1], addr_range), clear);
      end else begin
        drive(1'b1, random_fail(addr_range), clear);
      end
    end
    drive(1'b0, '0, 1'b0);
  endtask

  // One read-out, checked against the snapshots it may have seen. The answer
  // must come READOUT_CYCLES after the request, whatever the fail stream does.
  task automatic readout(diag_req_t req, output diag_rsp_t rsp);
    longint accepted;
    longint answered;
    bit matched;
    diag_if.req_valid <= 1'b1;
    diag_if.req <= req;
    do @(posedge clk); while (!diag_if.req_ready);
    accepted = edges + 1;
    diag_if.req_valid <= 1'b0;
    do @(posedge clk); while (!diag_if.rsp_valid);
    rsp = diag_if.rsp;
    answered = edges + 1;
    @(negedge clk);
    readouts++;
    if (answered - accepted > worst_readout) worst_readout = answered - accepted;
    if (answered - accepted != READOUT_CYCLES) begin
      off_time++;
      error($sformatf(
            "read-out of collar %0d from %0d answered after %0d cycles, expected %0d",
            req.collar,
            req.from,
            answered - accepted,
            READOUT_CYCLES
            ));
    end
    if (last_clear >= accepted && last_clear < answered) begin
      if (rsp.found) error($sformatf("read-out across a clear returned %s", show(rsp)));
      return;
    end
    matched = 0;
    for (longint k = accepted - 6; k < answered; k++) begin
      if (history.exists(k) && history[k].lookup(req) == rsp) matched = 1;
      if (cleared.exists(k) && cleared[k].lookup(req) == rsp) matched = 1;
    end
    window_checks++;
    if (!matched) begin
      error($sformatf(
            "read-out collar %0d from %0d gave %s, model %s",
            req.collar,
            req.from,
            show(
                rsp
            ),
            show(
                history[answered-1].lookup(req)
            )
            ));
    end
  endtask

  // Reader running beside the fail stream
  initial begin
    diag_rsp_t rsp;
    diag_req_t req;
    reader_done = 0;
    forever begin
      @(posedge clk);
      if (reader_on) begin
        req.collar = COLLAR_W'($urandom_range(COLLARS_PER_GROUP - 1));
        req.from   = LOG_AW'($urandom_range(LOG_DEPTH - 1) & ($urandom_range(1) ? 'h3f : 'h7));
        readout(req, rsp);
        repeat ($urandom_range(6)) @(posedge clk);
      end
      reader_done = !reader_on;
    end
  end

  task automatic stop_reader();
    reader_on = 0;
    @(posedge clk);
    wait (reader_done);
  endtask

  task automatic drain();
    drive(1'b0, '0, 1'b0);
    while (busy) drive(1'b0, '0, 1'b0);
    idle(2);
  endtask

  // Walk the whole log of every collar and compare counts and flags
  task automatic check_log(string phase);
    diag_rsp_t   rsp;
    diag_req_t   req;
    int unsigned walked;
    drain();
    for (int c = 0; c < COLLARS_PER_GROUP; c++) begin
      walked = 0;
      req.collar = COLLAR_W'(c);
      req.from = '0;
      forever begin
        diag_rsp_t expected = model.lookup(req);
        readout(req, rsp);
        if (rsp != expected) begin
          error($sformatf(
                "%s: collar %0d from %0d gave %s, model %s",
                phase,
                c,
                req.from,
                show(
                    rsp
                ),
                show(
                    expected
                )
                ));
          break;
        end
        if (!rsp.found) break;
        walked++;
        if (rsp.index == LOG_AW'(LOG_DEPTH - 1)) break;
        req.from = rsp.index + 1'b1;
      end
      if (walked != model.count_of(COLLAR_W'(c))) begin
        error($sformatf(
              "%s: collar %0d walked %0d entries, model %0d",
              phase,
              c,
              walked,
              model.count_of(
                  COLLAR_W'(c)
              )
              ));
      end
      if (diag_if.fails[c] != model.fails[c]) begin
        error($sformatf(
              "%s: collar %0d fail count %0d, model %0d", phase, c, diag_if.fails[c], model.fails[c]
              ));
      end
      if (diag_if.overflow[c] != model.overflow[c]) begin
        error($sformatf(
              "%s: collar %0d overflow %0d, model %0d",
              phase,
              c,
              diag_if.overflow[c],
              model.overflow[c]
              ));
      end
    end
    $display("[%0d] %s: %0d entries checked", cycle, phase, model.entries.size());
  endtask

  // Behavioural March run on one memory with one stuck bit, one operation per cycle
  typedef struct {
    bit descending;
    int unsigned ops;
    bit write[4];
    bit polarity[4];
  } element_t;

  task automatic march_stuck(string name, element_t elements[$], int unsigned words,
                             int unsigned width, int unsigned bgs, int unsigned stuck_addr,
                             int unsigned stuck_bit, bit stuck_value, logic [COLLAR_W-1:0] collar);
    word_t memory[];
    word_t mask;
    int unsigned expected_fails;
    diag_rsp_t rsp;
    diag_req_t req;
    memory = new[words];
    mask = word_t'((64'd1 << width) - 1);
    expected_fails = 0;
    drive(1'b0, '0, 1'b1);
    for (int unsigned bg = 0; bg < bgs; bg++) begin
      word_t pattern = '0;
      for (int b = 0; b < width; b++) pattern[b] = (bg == 0) ? 1'b0 : 1'((b >> (bg - 1)) & 1);
      foreach (elements[e]) begin
        for (int unsigned step = 0; step < words; step++) begin
          int unsigned addr = elements[e].descending ? words - 1 - step : step;
          for (int unsigned o = 0; o < elements[e].ops; o++) begin
            word_t value = elements[e].polarity[o] ? ~pattern & mask : pattern;
            if (elements[e].write[o]) begin
              memory[addr] = value;
              drive(1'b0, '0, 1'b0);
            end else begin
              word_t read = memory[addr];
              if (addr == stuck_addr) read[stuck_bit] = stuck_value;
              if ((read ^ value) != '0) begin
                fail_t fail;
                fail.collar = collar;
                fail.addr = maddr_t'(addr);
                fail.map = read ^ value;
                fail.element = ELEM_W'(e);
                fail.bg = BG_W'(bg);
                expected_fails++;
                drive(1'b1, fail, 1'b0);
              end else begin
                drive(1'b0, '0, 1'b0);
              end
            end
          end
        end
      end
    end
    drain();
    req.collar = collar;
    req.from   = '0;
    readout(req, rsp);
    if (!rsp.found || rsp.index != 0 || rsp.entry.addr != maddr_t'(stuck_addr) ||
        rsp.entry.map != (word_t'(1) << stuck_bit) ||
        rsp.entry.count != LOG_COUNT_W'(expected_fails) || rsp != model.lookup(
            req
        )) begin
      error($sformatf(
            "%s: entry %s, expected %0d fails at %0h bit %0d",
            name,
            show(
                rsp
            ),
            expected_fails,
            stuck_addr,
            stuck_bit
            ));
    end
    if (model.entries.size() != 1) begin
      error($sformatf("%s: model holds %0d entries", name, model.entries.size()));
    end
    $display("[%0d] %s: one entry, count %0d, map bit %0d", cycle, name, rsp.entry.count,
             stuck_bit);
    req.from = 1;
    readout(req, rsp);
    if (rsp.found) error($sformatf("%s: second entry %s", name, show(rsp)));
  endtask

  function automatic element_t element(bit descending, string ops);
    element_t e;
    e.descending = descending;
    e.ops = ops.len() / 2;
    for (int o = 0; o < e.ops; o++) begin
      e.write[o] = (ops[2*o] == "w");
      e.polarity[o] = (ops[2*o+1] == "1");
    end
    return e;
  endfunction

  task automatic directed_dr1();
    element_t march_c[$];
    element_t double_read[$];
    int unsigned words = 64;
    int unsigned width = 16;
    march_c = '{
        element(0, "w0"),
        element(0, "r0w1"),
        element(0, "r1w0"),
        element(1, "r0w1"),
        element(1, "r1w0"),
        element(0, "r0")
    };
    double_read = '{element(0, "w0"), element(0, "r0r0")};
    march_stuck("DR-1 March C, stuck-at-1 at address 0", march_c, words, width, 2, 0, 3, 1'b1, 2);
    march_stuck("DR-1 March C, stuck-at-0 at address N-1", march_c, words, width, 3, words - 1,
                width - 1, 1'b0, 5);
    march_stuck("DR-1 March C, stuck-at-1 at address N-1", march_c, words, width, 1, words - 1, 0,
                1'b1, 7);
    march_stuck("DR-1 up(r0,r0), stuck-at-1 at address 0", double_read, words, width, 1, 0, 9, 1'b1,
                1);
    march_stuck("DR-1 up(r0,r0), stuck-at-1 at address N-1", double_read, words, width, 1,
                words - 1, 15, 1'b1, 0);
  endtask

  // Fails in consecutive cycles at new keys, at every spacing
  task automatic directed_spacing();
    fail_t base = random_fail(64);
    drive(1'b0, '0, 1'b1);
    for (int unsigned gap = 0; gap < 5; gap++) begin
      for (int unsigned shape = 0; shape < 3; shape++) begin
        fail_t first = random_fail(1 << 12);
        first.addr = maddr_t'(gap * 16 + shape);
        drive(1'b1, first, 1'b0);
        idle(gap);
        drive(1'b1, repeat_fail(first, 64), 1'b0);
        if (shape > 0) begin
          idle(shape - 1);
          drive(1'b1, repeat_fail(first, 64), 1'b0);
        end
      end
    end
    drive(1'b1, base, 1'b0);
    check_log("spacing");
  endtask

  // Fill the log, then hit stored entries and overflow with new ones
  task automatic directed_full();
    fail_t stored[$];
    drive(1'b0, '0, 1'b1);
    for (int i = 0; i < LOG_DEPTH; i++) begin
      fail_t fail = random_fail(1 << 12);
      fail.addr = maddr_t'(i * 3);
      stored.push_back(fail);
      drive(1'b1, fail, 1'b0);
    end
    for (int i = 0; i < 200; i++) begin
      if ($urandom_range(1)) begin
        drive(1'b1, repeat_fail(stored[$urandom_range(LOG_DEPTH-1)], 64), 1'b0);
      end else begin
        fail_t fail = random_fail(1 << 12);
        fail.addr = maddr_t'(i * 3 + 1);
        drive(1'b1, fail, 1'b0);
      end
    end
    check_log("full log and overflow");
    if (model.entries.size() != LOG_DEPTH || diag_if.overflow == '0) begin
      error("full log phase did not overflow");
    end
  endtask

  // Clear in the same cycle as a fail, and clear under a full pipeline
  task automatic directed_clear();
    fail_t fail = random_fail(64);
    drive(1'b1, random_fail(64), 1'b0);
    drive(1'b1, fail, 1'b0);
    drive(1'b1, repeat_fail(fail, 64), 1'b1);
    drive(1'b1, repeat_fail(fail, 64), 1'b0);
    check_log("clear with a fail in the same cycle");
    drive(1'b1, fail, 1'b0);
    drive(1'b1, repeat_fail(fail, 64), 1'b0);
    drive(1'b1, repeat_fail(fail, 64), 1'b0);
    drive(1'b0, '0, 1'b1);
    drive(1'b1, repeat_fail(fail, 64), 1'b0);
    check_log("clear behind three fails");
  endtask

  // Count and fail-count saturation
  task automatic directed_saturation();
    fail_t fail = random_fail(64);
    drive(1'b0, '0, 1'b1);
    for (int i = 0; i < 300; i++) drive(1'b1, repeat_fail(fail, 64), 1'b0);
    check_log("count saturation");
    for (int i = 0; i < (1 << JOB_FAILS_W) + 10; i++) begin
      drive(1'b1, repeat_fail(fail, 64), 1'b0);
    end
    check_log("fail count saturation");
  endtask

  // Read-outs while a read-heavy element fails at a stored word in every cycle,
  // so that the fail pipeline reads its RAM in every cycle
  task automatic directed_busy_readout();
    localparam int unsigned WORDS = 32;
    localparam int unsigned STREAM_CYCLES = 600;
    fail_t stored[WORDS];
    diag_rsp_t rsp;
    diag_req_t req;
    int unsigned off_before = off_time;
    int unsigned found = 0;
    drive(1'b0, '0, 1'b1);
    for (int unsigned word = 0; word < WORDS; word++) begin
      stored[word] = random_fail(64);
      stored[word].collar = 3;
      stored[word].addr = maddr_t'(word);
      drive(1'b1, stored[word], 1'b0);
    end
    idle(4);
    fork
      begin
        for (int unsigned c = 0; c < STREAM_CYCLES; c++) begin
          drive(1'b1, repeat_fail(stored[c%WORDS], 64), 1'b0);
        end
        drive(1'b0, '0, 1'b0);
      end
      begin
        repeat (8) @(posedge clk);
        for (int unsigned k = 0; k < 24; k++) begin
          req.collar = (k % 3 == 2) ? COLLAR_W'(5) : COLLAR_W'(3);
          req.from   = LOG_AW'(k);
          readout(req, rsp);
          if (rsp.found) found++;
          if (req.collar == 3 && rsp.fails == '0) begin
            error($sformatf("read-out %0d of collar 3 carries no fail count", k));
          end
        end
      end
    join
    check_log("read-out under a fail in every cycle");
    if (found != 16) error($sformatf("%0d of 16 read-outs of collar 3 found an entry", found));
    $display("[%0d] read-outs under a fail in every cycle: %0d answered off time", cycle,
             off_time - off_before);
  endtask

  // Reset under traffic, then a fail and a read-out in the first cycle after it
  task automatic directed_reset();
    diag_rsp_t rsp;
    diag_req_t req;
    fail_t fail = random_fail(64);
    for (int i = 0; i < 20; i++) drive(1'b1, random_fail(64), 1'b0);
    rst_n <= 1'b0;
    drive(1'b1, random_fail(64), 1'b0);
    drive(1'b1, random_fail(64), 1'b0);
    rst_n <= 1'b1;
    req.collar = fail.collar;
    req.from   = '0;
    fork
      drive(1'b1, fail, 1'b0);
      readout(req, rsp);
    join
    if (rsp.found) error($sformatf("read-out right after reset gave %s", show(rsp)));
    check_log("reset under traffic");
  endtask

  initial begin
    diag_rsp_t rsp;
    diag_req_t req;
    errors = 0;
    readouts = 0;
    window_checks = 0;
    off_time = 0;
    worst_readout = 0;
    reader_on = 0;
    rst_n = 1'b0;
    fail_if.valid = 1'b0;
    fail_if.fail = '0;
    fail_if.clear = 1'b0;
    diag_if.req_valid = 1'b0;
    diag_if.req = '0;
    foreach (recent_valid[d]) recent_valid[d] = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    $display("[%0d] reset released", cycle);

    // Read-out in the first cycle after reset
    req = '0;
    readout(req, rsp);
    if (rsp.found || diag_if.fails != '0 || diag_if.overflow != '0) begin
      error("log not empty after reset");
    end

    directed_dr1();
    directed_spacing();
    directed_clear();
    directed_full();
    directed_busy_readout();
    directed_reset();

    $display("[%0d] random streams with read-outs", cycle);
    for (int round = 0; round < 6; round++) begin
      reader_on = 1;
      random_stream(3000, (round % 2) ? 48 : 4096, (round < 2) ? 0 : 2);
      stop_reader();
      check_log($sformatf("random round %0d", round));
      drive(1'b0, '0, 1'b1);
    end

    directed_saturation();

    $display(
        "[%0d] %0d read-outs, %0d checked inside a fail stream, slowest answer after %0d cycles",
        cycle, readouts, window_checks, worst_readout);
    if (errors != 0) begin
      $fatal(1, "FAIL tb_diag: %0d errors", errors);
    end
    $display("PASS tb_diag");
    $finish;
  end

endmodule
