// Redundancy analysis testbench

module tb_bira;

  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_bira_model_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 20_000_000;
  localparam int unsigned LINES = 1 << RADDR_W;
  localparam int unsigned COLS_PER_ROW = 1 << COL_W;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned TARGET_MAPS = 5000;

  // The unit's own bound on done after finish
  localparam int unsigned SOLVE_LIMIT = 2 * (SPARE_ROWS + SPARE_COLS) + SPARE_COLS + 8;

  typedef enum int {
    GAPS_NONE,
    GAPS_RANDOM,
    GAPS_MIXED
  } gaps_e;

  logic clk;
  logic rst_n;

  nmb_fail_if fail_if ();
  nmb_bira_if ctl ();

  nmb_bira #(
      .GROUP(0)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .fail_in(fail_if),
      .ctl    (ctl)
  );

  bira_model model;
  longint cycle;
  int unsigned errors;
  int unsigned jobs;
  int unsigned solve_cycles;
  int unsigned longest_solve;
  string test;
  logic [COLLAR_W-1:0] job_collar;

  // Output monitor state
  bit after_start;
  bit finish_seen;
  bit holding;
  verdict_e held_verdict;
  repair_t held_alloc;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "FAIL tb_bira: time-out after %0d cycles", TIMEOUT_CYCLES);
  end

  function automatic void error(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
    if (errors >= MAX_ERRORS) $fatal(1, "FAIL tb_bira: %0d errors, stopping", errors);
  endfunction

  // Check done around start and its hold until the next start
  always @(posedge clk) begin
    if (!rst_n) begin
      after_start = 0;
      finish_seen = 0;
      holding = 0;
    end else begin
      if (after_start && ctl.done) error("done still high in the cycle after start");
      if (holding && !ctl.start) begin
        if (!ctl.done) error("done fell before the next start");
        if (ctl.verdict != held_verdict || ctl.alloc != held_alloc) begin
          error($sformatf(
                "verdict or alloc changed while done was high: %s %s, was %s %s",
                verdict_name(
                    ctl.verdict
                ),
                repair_name(
                    ctl.alloc
                ),
                verdict_name(
                    held_verdict
                ),
                repair_name(
                    held_alloc
                )
                ));
        end
      end
      if (ctl.start) begin
        finish_seen = 0;
        holding = 0;
      end else if (finish_seen && ctl.done && !holding) begin
        holding = 1;
        held_verdict = ctl.verdict;
        held_alloc = ctl.alloc;
      end
      if (ctl.finish) finish_seen = 1;
      after_start = ctl.start;
    end
  end

  function automatic fail_t scrambled_fail();
    fail_t value;
    for (int b = 0; b < $bits(fail_t); b++) value[b] = 1'($urandom());
    return value;
  endfunction

  function automatic repair_t scrambled();
    repair_t value;
    for (int b = 0; b < REPAIR_W; b++) value[b] = 1'($urandom());
    return value;
  endfunction

  // Drive every input for one cycle, loaded and kept are valid only with start
  task automatic drive(bit start, bit finish, bit valid, fail_t fail,
                       logic [COLLAR_W-1:0] collar = '0, repair_t loaded = '0, repair_t kept = '0);
    ctl.start <= start;
    ctl.finish <= finish;
    ctl.collar <= start ? collar : COLLAR_W'($urandom());
    ctl.loaded <= start ? loaded : scrambled();
    ctl.kept <= start ? kept : scrambled();
    fail_if.valid <= valid;
    fail_if.fail <= valid ? fail : scrambled_fail();
    fail_if.clear <= 1'b0;
    @(posedge clk);
  endtask

  task automatic drive_idle(int unsigned cycles);
    repeat (cycles) drive(0, 0, 0, '0);
  endtask

  task automatic drive_start(logic [COLLAR_W-1:0] collar, repair_t loaded, repair_t kept);
    drive(1, 0, 0, '0, collar, loaded, kept);
    job_collar = collar;
    model.start(loaded, kept);
  endtask

  // Fails come from the memory under test
  task automatic drive_fail(fail_t fail);
    fail.collar = job_collar;
    drive(0, 0, 1, fail);
    model.add_fail(fail);
  endtask

  // Send a stream, with no gap, random gaps, or bursts and gaps
  task automatic drive_stream(const ref fail_t words[$], input gaps_e gaps);
    foreach (words[w]) begin
      case (gaps)
        GAPS_RANDOM: drive_idle($urandom_range(3));
        GAPS_MIXED:  if ($urandom_range(3) == 0) drive_idle($urandom_range(6, 1));
        default:     ;
      endcase
      drive_fail(words[w]);
    end
  endtask

  // Finish the job, wait for done and compare with the model
  task automatic finish_job(string name, output verdict_e seen, output repair_t alloc);
    int unsigned waited = 0;
    string problem;
    drive(0, 1, 0, '0);
    model.finish();
    do begin
      drive(0, 0, 0, '0);
      waited++;
    end while (!ctl.done && waited < solve_cycles + 4);
    jobs++;
    if (!ctl.done) begin
      error($sformatf("%s: done did not rise within %0d cycles after finish", name, solve_cycles));
      seen  = VD_CLEAN;
      alloc = '0;
      return;
    end
    if (waited > solve_cycles) begin
      error($sformatf("%s: done rose %0d cycles after finish, limit %0d", name, waited, solve_cycles
            ));
    end
    if (waited > longest_solve) longest_solve = waited;
    seen  = ctl.verdict;
    alloc = ctl.alloc;
    if (seen != model.verdict) begin
      error($sformatf(
            "%s: verdict %s, model %s (%0d points, %0d open, %0d left after must-repair)",
            name,
            verdict_name(
                seen
            ),
            verdict_name(
                model.verdict
            ),
            model.points.size(),
            model.open_count,
            model.remaining
            ));
      show_job();
      return;
    end
    problem = model.check_alloc(alloc);
    if (problem != "") begin
      error(
          $sformatf(
          "%s: alloc %s: %s (model %s)", name, repair_name(alloc), problem, repair_name(model.alloc)
          ));
      show_job();
    end
  endtask

  // Print the job's start state and points for a case report
  function automatic void show_job();
    string text = "";
    $display("  loaded %s", repair_name(model.loaded));
    $display("  kept   %s", repair_name(model.kept));
    foreach (model.points[p]) begin
      text = {text, $sformatf(" (%0d,%0d)", model.points[p].line, model.points[p].bit_index)};
      if (p % 12 == 11 || p == model.points.size() - 1) begin
        $display("  points%s", text);
        text = "";
      end
    end
  endfunction

  task automatic run_job(string name, repair_t loaded, repair_t kept, const ref fail_t words[$],
                         input gaps_e gaps, output verdict_e seen, output repair_t alloc);
    drive_start(COLLAR_W'($urandom_range(COLLARS_PER_GROUP - 1)), loaded, kept);
    drive_stream(words, gaps);
    if ($urandom_range(1)) drive_idle($urandom_range(3));
    finish_job(name, seen, alloc);
    drive_idle($urandom_range(3));
  endtask

  function automatic void expect_verdict(string name, verdict_e seen, verdict_e expected);
    if (seen != expected) begin
      error($sformatf(
            "%s: verdict %s, expected %s", name, verdict_name(seen), verdict_name(expected)));
    end
  endfunction

  function automatic void report(string name, verdict_e seen, repair_t alloc);
    $display("[%0d] %s: %s, alloc %s", cycle, name, verdict_name(seen), repair_name(alloc));
  endfunction

  // Fail words and spare settings
  function automatic fail_t fail_at(int unsigned line, int unsigned column, word_t map);
    fail_t fail;
    fail.collar = '0;
    fail.addr = maddr_t'({RADDR_W'(line), COL_W'(column)});
    fail.map = map;
    fail.element = ELEM_W'($urandom_range(12));
    fail.bg = BG_W'($urandom_range(NUM_BG - 1));
    return fail;
  endfunction

  function automatic word_t bit_word(int unsigned bit_index);
    return word_t'(1) << bit_index;
  endfunction

  function automatic void set_row(ref repair_t loaded, ref repair_t kept, input int unsigned s,
                                  spare_state_e state, int unsigned line);
    loaded.rows[s] = '0;
    kept.rows[s]   = '0;
    case (state)
      SP_LOADED: begin
        loaded.rows[s].used = 1'b1;
        loaded.rows[s].row = RADDR_W'(line);
        kept.rows[s] = loaded.rows[s];
      end
      SP_KEPT: begin
        kept.rows[s].used = 1'b1;
        kept.rows[s].row  = RADDR_W'(line);
      end
      SP_DEFECTIVE: begin
        loaded.rows[s].used = 1'($urandom_range(1));
        loaded.rows[s].defective = 1'b1;
        loaded.rows[s].row = RADDR_W'(line);
        kept.rows[s] = loaded.rows[s];
      end
      default: ;
    endcase
  endfunction

  function automatic void set_col(ref repair_t loaded, ref repair_t kept, input int unsigned s,
                                  spare_state_e state, int unsigned bit_index);
    loaded.cols[s] = '0;
    kept.cols[s]   = '0;
    case (state)
      SP_LOADED: begin
        loaded.cols[s].used = 1'b1;
        loaded.cols[s].bit_index = BIT_W'(bit_index);
        kept.cols[s] = loaded.cols[s];
      end
      SP_KEPT: begin
        kept.cols[s].used = 1'b1;
        kept.cols[s].bit_index = BIT_W'(bit_index);
      end
      SP_DEFECTIVE: begin
        loaded.cols[s].used = 1'($urandom_range(1));
        loaded.cols[s].defective = 1'b1;
        loaded.cols[s].bit_index = BIT_W'(bit_index);
        kept.cols[s] = loaded.cols[s];
      end
      default: ;
    endcase
  endfunction

  // Turn points into failing reads: random words per row line, random order, some repeats
  function automatic void stream_of(const ref point_t points[$], ref fail_t words[$]);
    word_t per_line[int unsigned];
    words.delete();
    foreach (points[p]) begin
      if (!per_line.exists(points[p].line)) per_line[points[p].line] = '0;
      per_line[points[p].line][points[p].bit_index] = 1'b1;
    end
    foreach (per_line[line]) begin
      int unsigned parts = $urandom_range(3, 1);
      word_t maps[] = new[parts];
      foreach (maps[m]) maps[m] = '0;
      for (int b = 0; b < MAX_WIDTH; b++) begin
        if (per_line[line][b]) begin
          maps[$urandom_range(parts-1)][b] = 1'b1;
          if ($urandom_range(7) == 0) maps[$urandom_range(parts-1)][b] = 1'b1;
        end
      end
      foreach (maps[m]) begin
        if (maps[m] != '0)
          words.push_back(fail_at(line, $urandom_range(COLS_PER_ROW - 1), maps[m]));
      end
    end

    // Shuffle, then repeat a few words in the next cycle at the same address
    for (int i = words.size() - 1; i > 0; i--) begin
      int j = $urandom_range(i);
      fail_t swap = words[i];
      words[i] = words[j];
      words[j] = swap;
    end
    for (int i = words.size() - 1; i >= 0; i--) begin
      if ($urandom_range(9) == 0) begin
        fail_t again = words[i];
        again.map = again.map | (words[i].map & word_t'({$urandom(), $urandom(), $urandom(),
                                                         $urandom(), $urandom()}));
        words.insert(i + 1, again);
      end
    end
  endfunction

  function automatic point_t point(int unsigned line, int unsigned bit_index);
    point_t p;
    p.line = line;
    p.bit_index = bit_index;
    return p;
  endfunction

  // A stuck I/O read by a March element over the first rows
  function automatic void stuck_io(int unsigned bit_index, int unsigned rows, ref fail_t words[$]);
    for (int unsigned line = 0; line < rows; line++) begin
      for (int unsigned column = 0; column < COLS_PER_ROW; column++) begin
        words.push_back(fail_at(line, column, bit_word(bit_index)));
      end
    end
  endfunction

  // -------------------------------------------------------------------------
  // Directed cases
  // -------------------------------------------------------------------------

  task automatic directed_clean();
    fail_t words[$];
    verdict_e seen;
    repair_t alloc;
    repair_t loaded = '0;
    repair_t kept = '0;
    run_job("no fail", loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict("no fail", seen, VD_CLEAN);
    report("no fail", seen, alloc);
    set_row(loaded, kept, 0, SP_LOADED, 5);
    set_col(loaded, kept, SPARE_COLS - 1, SP_KEPT, 3);
    run_job("no fail, spares in use", loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict("no fail, spares in use", seen, VD_CLEAN);
    report("no fail, spares in use", seen, alloc);
  endtask

  // DR-2: allocated lines mask later fails
  task automatic directed_stuck_io();
    fail_t words[$];
    verdict_e seen;
    repair_t alloc;
    repair_t loaded = '0;
    repair_t kept = '0;
    int unsigned io = MAX_WIDTH / 3;
    string name;

    name = "DR-2 stuck I/O alone";
    stuck_io(io, 64, words);
    run_job(name, loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict(name, seen, VD_REPAIRABLE);
    report(name, seen, alloc);

    name = "DR-2 stuck I/O plus three cells in later rows";
    words.delete();
    stuck_io(io, 64, words);
    words.push_back(fail_at(100, 1, bit_word(io) | bit_word(2)));
    words.push_back(fail_at(140, 2, bit_word(io) | bit_word(7)));
    words.push_back(fail_at(141, 3, bit_word(11)));
    run_job(name, loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict(name, seen, (SPARE_ROWS >= 2) ? VD_REPAIRABLE : VD_UNREPAIRABLE);
    report(name, seen, alloc);

    name = "DR-2 stuck I/O plus three cells in one later row";
    words.delete();
    stuck_io(io, 64, words);
    words.push_back(fail_at(200, 1, bit_word(io) | bit_word(2)));
    words.push_back(fail_at(200, 2, bit_word(io) | bit_word(7)));
    words.push_back(fail_at(200, 3, bit_word(11)));
    run_job(name, loaded, kept, words, GAPS_MIXED, seen, alloc);
    expect_verdict(name, seen, VD_REPAIRABLE);
    report(name, seen, alloc);

    name = "DR-2 stuck I/O with a column loaded from fuses";
    words.delete();
    set_col(loaded, kept, 0, SP_LOADED, 5);
    stuck_io(io, 64, words);
    run_job(name, loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict(name, seen, (SPARE_COLS >= 2) ? VD_REPAIRABLE : VD_EXHAUSTED);
    report(name, seen, alloc);

    name = "DR-2 stuck I/O on the loaded column's own bit";
    words.delete();
    stuck_io(5, 64, words);
    run_job(name, loaded, kept, words, GAPS_RANDOM, seen, alloc);
    expect_verdict(name, seen, (SPARE_COLS >= 2) ? VD_REPAIRABLE : VD_EXHAUSTED);
    if (SPARE_COLS >= 2 && !alloc.cols[0].defective) error({name, ": loaded column not replaced"});
    report(name, seen, alloc);
  endtask

  // Words with several new points in every cycle
  task automatic directed_bursts();
    fail_t words[$];
    verdict_e seen;
    repair_t alloc;
    repair_t loaded = '0;
    repair_t kept = '0;
    string name = "two stuck I/Os";
    stuck_io(3, 64, words);
    foreach (words[w]) words[w].map |= bit_word(MAX_WIDTH - 2);
    run_job(name, loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict(name, seen, (SPARE_COLS >= 2) ? VD_REPAIRABLE : VD_UNREPAIRABLE);
    report(name, seen, alloc);

    name = "two stuck I/Os and a failing wordline";
    for (int unsigned column = 0; column < COLS_PER_ROW; column++) begin
      words.push_back(fail_at(LINES - 5, column, {MAX_WIDTH{1'b1}}));
    end
    run_job(name, loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict(name, seen, (SPARE_COLS >= 2) ? VD_REPAIRABLE : VD_UNREPAIRABLE);
    report(name, seen, alloc);

    name = "two new bits in every word along a diagonal";
    words.delete();
    for (int unsigned line = 0; line < 40; line++) begin
      words.push_back(
          fail_at(
          line, line % COLS_PER_ROW, bit_word(line % MAX_WIDTH) | bit_word((line + 1) % MAX_WIDTH)
          ));
    end
    run_job(name, loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict(name, seen, VD_UNREPAIRABLE);
    report(name, seen, alloc);

    name = "failing wordlines back to back";
    words.delete();
    for (int unsigned line = 0; line < SPARE_ROWS + 1; line++) begin
      words.push_back(fail_at(100 + line, 0, {MAX_WIDTH{1'b1}}));
      words.push_back(fail_at(100 + line, 1, {MAX_WIDTH{1'b1}}));
    end
    run_job(name, loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict(name, seen, VD_UNREPAIRABLE);
    report(name, seen, alloc);
  endtask

  // R2-3: a failing wordline across a replaced column
  task automatic directed_wordline();
    fail_t words[$];
    verdict_e seen;
    repair_t alloc;
    repair_t loaded = '0;
    repair_t kept = '0;
    string name = "R2-3 row 7 fails in every bit across a loaded column";
    set_col(loaded, kept, 0, SP_LOADED, 9);
    for (int unsigned column = 0; column < COLS_PER_ROW; column++) begin
      words.push_back(fail_at(7, column, {MAX_WIDTH{1'b1}}));
    end
    run_job(name, loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict(name, seen, VD_REPAIRABLE);
    if (alloc.cols[0].defective) error({name, ": loaded column marked defective"});
    if (!alloc.rows[0].used || alloc.rows[0].row != RADDR_W'(7)) begin
      error({name, ": spare row not on row 7"});
    end
    report(name, seen, alloc);
  endtask

  // A loaded spare row whose own cells fail
  task automatic directed_defective_row();
    fail_t words[$];
    verdict_e seen;
    repair_t alloc;
    repair_t loaded = '0;
    repair_t kept = '0;
    int unsigned line = 300;
    string name = "defective loaded spare row";
    set_row(loaded, kept, 0, SP_LOADED, line);
    for (int unsigned b = 0; b <= SPARE_COLS; b++) begin
      words.push_back(fail_at(line, b, bit_word(4 + 9 * b)));
    end
    run_job(name, loaded, kept, words, GAPS_RANDOM, seen, alloc);
    if (SPARE_ROWS >= 2) begin
      expect_verdict(name, seen, VD_REPAIRABLE);
      if (!alloc.rows[0].defective || !alloc.rows[SPARE_ROWS-1].used ||
          alloc.rows[SPARE_ROWS-1].row != RADDR_W'(line))
        error({name, ": loaded row not replaced on its line"});
    end else begin
      expect_verdict(name, seen, VD_EXHAUSTED);
    end
    report(name, seen, alloc);

    // Every spare row already loaded
    name = "defective loaded spare row, no free row";
    for (int s = 0; s < SPARE_ROWS; s++) set_row(loaded, kept, s, SP_LOADED, line + s);
    run_job(name, loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict(name, seen, VD_EXHAUSTED);
    report(name, seen, alloc);

    // The spare row's cells fail in one bit only, so a column covers them
    name = "loaded spare row failing in one bit";
    words.delete();
    loaded = '0;
    kept   = '0;
    set_row(loaded, kept, 0, SP_LOADED, line);
    words.push_back(fail_at(line, 0, bit_word(13)));
    words.push_back(fail_at(line, 1, bit_word(13)));
    run_job(name, loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict(name, seen, VD_REPAIRABLE);
    if (alloc.rows[0].defective) error({name, ": loaded row marked defective"});
    report(name, seen, alloc);

    // A loaded column failing in as many rows as there are spare rows
    name = "loaded spare column failing in as many rows as spare rows";
    words.delete();
    loaded = '0;
    kept   = '0;
    set_col(loaded, kept, 0, SP_LOADED, 13);
    for (int unsigned r = 0; r < SPARE_ROWS; r++)
      words.push_back(fail_at(2035 + 97 * r, r, bit_word(13)));
    run_job(name, loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict(name, seen, VD_REPAIRABLE);
    if (alloc.cols[0].defective) error({name, ": loaded column marked defective"});
    report(name, seen, alloc);
  endtask

  // More independent points than the CAM holds
  task automatic directed_overflow();
    fail_t words[$];
    verdict_e seen;
    repair_t alloc;
    repair_t loaded = '0;
    repair_t kept = '0;
    string name;
    for (int unsigned p = 0; p <= CAM_DEPTH; p++)
      words.push_back(fail_at(10 + 3 * p, p, bit_word(p)));
    name = $sformatf("CAM overflow, %0d independent points", CAM_DEPTH + 1);
    run_job(name, loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict(name, seen, VD_UNREPAIRABLE);
    report(name, seen, alloc);

    // Exactly the CAM depth, with no must-repair line
    words.delete();
    for (int unsigned r = 0; r < SPARE_ROWS; r++) begin
      for (int unsigned c = 0; c < SPARE_COLS; c++) begin
        words.push_back(fail_at(20 + r, c, bit_word(40 + 4 * r + c)));
        words.push_back(fail_at(60 + 2 * c + r, r, bit_word(60 + c)));
      end
    end
    name = $sformatf("CAM full, %0d points", CAM_DEPTH);
    run_job(name, loaded, kept, words, GAPS_MIXED, seen, alloc);
    expect_verdict(name, seen, VD_REPAIRABLE);
    report(name, seen, alloc);
  endtask

  // Fails at the first and the last address
  task automatic directed_ends();
    fail_t words[$];
    verdict_e seen;
    repair_t alloc;
    repair_t loaded = '0;
    repair_t kept = '0;
    string name = "fails at address 0 and at the last address";
    words.push_back(fail_at(0, 0, bit_word(0)));
    words.push_back(fail_at(LINES - 1, COLS_PER_ROW - 1, bit_word(MAX_WIDTH - 1)));
    words.push_back(fail_at(LINES - 1, COLS_PER_ROW - 1, bit_word(MAX_WIDTH - 1)));
    words.push_back(fail_at(0, 0, bit_word(0)));
    run_job(name, loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict(name, seen, VD_REPAIRABLE);
    report(name, seen, alloc);

    name = "last row line in every bit, then address 0";
    words.delete();
    words.push_back(fail_at(LINES - 1, COLS_PER_ROW - 1, {MAX_WIDTH{1'b1}}));
    words.push_back(fail_at(0, 0, bit_word(MAX_WIDTH - 1)));
    words.push_back(fail_at(0, 1, bit_word(MAX_WIDTH - 1)));
    run_job(name, loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict(name, seen, VD_REPAIRABLE);
    report(name, seen, alloc);
  endtask

  // DR-1: one new address in consecutive cycles counts once
  task automatic directed_repeats();
    fail_t words[$];
    verdict_e seen;
    repair_t alloc;
    repair_t loaded = '0;
    repair_t kept = '0;
    string name;
    for (int unsigned gap = 0; gap < 4; gap++) begin
      words.delete();
      for (int r = 0; r < 3; r++) words.push_back(fail_at(33, 2, bit_word(17)));
      words.push_back(fail_at(34, 1, bit_word(20)));
      words.push_back(fail_at(34, 3, bit_word(20)));
      for (int r = 0; r < CAM_DEPTH; r++) words.push_back(fail_at(34, 1, bit_word(20)));
      name = $sformatf("DR-1 repeated points, gap %0d", gap);
      drive_start(1, loaded, kept);
      foreach (words[w]) begin
        drive_fail(words[w]);
        if (w % 3 == 2) drive_idle(gap);
      end
      finish_job(name, seen, alloc);
      expect_verdict(name, seen, VD_REPAIRABLE);
      report(name, seen, alloc);
    end

    // Finish in the cycle right after the first fail, which follows start at once
    name = "fail in the cycle after start, finish in the next";
    words.delete();
    drive_start(2, loaded, kept);
    drive_fail(fail_at(9, 0, bit_word(1) | bit_word(2)));
    finish_job(name, seen, alloc);
    expect_verdict(name, seen, VD_REPAIRABLE);
    report(name, seen, alloc);
  endtask

  // R2-2: fails only on kept lines are repairable, not clean
  task automatic directed_kept();
    fail_t words[$];
    verdict_e seen;
    repair_t alloc;
    repair_t loaded = '0;
    repair_t kept = '0;
    string name = "R2-2 fails only on kept lines";
    set_row(loaded, kept, 0, SP_KEPT, 77);
    set_col(loaded, kept, 0, SP_KEPT, 21);
    words.push_back(fail_at(77, 0, {MAX_WIDTH{1'b1}}));
    words.push_back(fail_at(12, 3, bit_word(21)));
    words.push_back(fail_at(500, 3, bit_word(21)));
    run_job(name, loaded, kept, words, GAPS_RANDOM, seen, alloc);
    expect_verdict(name, seen, VD_REPAIRABLE);
    report(name, seen, alloc);

    name = "R2-2 kept lines plus a point the free spares cannot take";
    words.push_back(fail_at(600, 0, bit_word(60) | bit_word(61)));
    run_job(name, loaded, kept, words, GAPS_NONE, seen, alloc);
    report(name, seen, alloc);
  endtask

  // A new start in mid-job drops the fails seen so far
  task automatic directed_restart();
    fail_t words[$];
    verdict_e seen;
    repair_t alloc;
    repair_t loaded = '0;
    repair_t kept = '0;
    string name = "new start in mid-job";
    drive_start(3, loaded, kept);
    for (int unsigned p = 0; p <= CAM_DEPTH + 2; p++) drive_fail(fail_at(40 + p, p, bit_word(p)));
    drive_start(4, loaded, kept);
    drive_fail(fail_at(90, 1, bit_word(30)));
    finish_job(name, seen, alloc);
    expect_verdict(name, seen, VD_REPAIRABLE);
    report(name, seen, alloc);

    name = "new start in mid-job, then no fail";
    drive_start(3, loaded, kept);
    for (int unsigned p = 0; p < 4; p++) drive_fail(fail_at(40 + p, p, bit_word(p)));
    drive_start(4, loaded, kept);
    drive_idle(2);
    finish_job(name, seen, alloc);
    expect_verdict(name, seen, VD_CLEAN);
    report(name, seen, alloc);
  endtask

  // Fails between jobs are ignored
  task automatic directed_outside();
    fail_t words[$];
    verdict_e seen;
    repair_t alloc;
    repair_t loaded = '0;
    repair_t kept = '0;
    string name = "fails before the first start after reset";
    rst_n <= 1'b0;
    drive_idle(2);
    rst_n <= 1'b1;
    for (int unsigned p = 0; p <= CAM_DEPTH; p++) drive_fail(fail_at(500 + p, p, bit_word(p)));
    run_job(name, loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict(name, seen, VD_CLEAN);
    report(name, seen, alloc);

    name = "fails after done, ignored";
    words.push_back(fail_at(70, 0, bit_word(5)));
    run_job(name, loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict(name, seen, VD_REPAIRABLE);
    for (int unsigned p = 0; p <= CAM_DEPTH; p++) drive_fail(fail_at(200 + p, p, bit_word(p)));
    drive_idle(2);
    report(name, seen, alloc);

    name = "no fail after fails outside a job";
    words.delete();
    run_job(name, loaded, kept, words, GAPS_NONE, seen, alloc);
    expect_verdict(name, seen, VD_CLEAN);
    report(name, seen, alloc);
  endtask

  // A start while the last job is being solved
  task automatic directed_early_start();
    verdict_e seen;
    repair_t alloc;
    repair_t loaded = '0;
    repair_t kept = '0;
    string name = "start two cycles after finish";
    drive_start(1, loaded, kept);
    for (int unsigned p = 0; p <= CAM_DEPTH; p++) drive_fail(fail_at(300 + p, p, bit_word(p)));
    drive(0, 1, 0, '0);
    drive_idle(1);
    drive_start(2, loaded, kept);
    drive_fail(fail_at(400, 0, bit_word(9)));
    finish_job(name, seen, alloc);
    expect_verdict(name, seen, VD_REPAIRABLE);
    report(name, seen, alloc);
  endtask

  // rst_n in mid-job, then a job from the first cycle after it
  task automatic directed_reset();
    fail_t words[$];
    verdict_e seen;
    repair_t alloc;
    repair_t loaded = '0;
    repair_t kept = '0;
    string name = "job right after a reset in mid-job";
    drive_start(5, loaded, kept);
    for (int unsigned p = 0; p < 4; p++) drive_fail(fail_at(40 + p, p, bit_word(p)));
    rst_n <= 1'b0;
    drive_fail(fail_at(50, 0, bit_word(0)));
    drive_idle(1);
    rst_n <= 1'b1;
    if (ctl.done) error("done high in reset");
    set_row(loaded, kept, 0, SP_KEPT, 8);
    drive_start(6, loaded, kept);
    drive_fail(fail_at(8, 0, bit_word(3)));
    finish_job(name, seen, alloc);
    expect_verdict(name, seen, VD_REPAIRABLE);
    report(name, seen, alloc);
  endtask

  // -------------------------------------------------------------------------
  // Random jobs
  // -------------------------------------------------------------------------

  // Draw a line from the pool that no other spare of the kind holds
  function automatic int unsigned unused(const ref int unsigned pool[$], ref int unsigned taken[$],
                                         input int unsigned limit);
    int unsigned line = pool[$urandom_range(pool.size()-1)];
    for (int tries = 0; tries < 8; tries++) begin
      int unsigned same[$] = taken.find_first with (item == line);
      if (same.size() == 0) break;
      line = (tries < 4) ? pool[$urandom_range(pool.size()-1)] : (line + 1) % limit;
    end
    taken.push_back(line);
    return line;
  endfunction

  function automatic void random_job(ref repair_t loaded, ref repair_t kept, ref point_t points[$]);
    int unsigned line_pool[$];
    int unsigned bit_pool[$];
    int unsigned taken_lines[$];
    int unsigned taken_bits[$];
    bit fresh = $urandom_range(9) < 6;
    loaded = '0;
    kept   = '0;
    points.delete();
    repeat ($urandom_range(8, 1)) line_pool.push_back($urandom_range(LINES - 1));
    repeat ($urandom_range(8, 1)) bit_pool.push_back($urandom_range(MAX_WIDTH - 1));
    if ($urandom_range(9) == 0) begin
      line_pool.push_back(($urandom_range(1)) ? LINES - 1 : 0);
      bit_pool.push_back(($urandom_range(1)) ? MAX_WIDTH - 1 : 0);
    end

    // Spare states on distinct lines, taken from the pools so that fails meet them
    for (int s = 0; s < SPARE_ROWS; s++) begin
      if (!fresh)
        set_row(loaded, kept, s, spare_state_e'($urandom_range(3)), unused(
                line_pool, taken_lines, LINES));
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      if (!fresh)
        set_col(loaded, kept, s, spare_state_e'($urandom_range(3)), unused(
                bit_pool, taken_bits, MAX_WIDTH));
    end
    if ($urandom_range(19) == 0) return;

    // Fails on the lines of loaded and kept spares
    for (int s = 0; s < SPARE_ROWS; s++) begin
      if (kept.rows[s].used && !kept.rows[s].defective && $urandom_range(1)) begin
        repeat ($urandom_range(3, 1)) begin
            points.push_back(point(kept.rows[s].row, bit_pool[$urandom_range(bit_pool.size()-1)]));
            end
      end
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      if (kept.cols[s].used && !kept.cols[s].defective && $urandom_range(1)) begin
        repeat ($urandom_range(
            3, 1
        )) begin
          points.push_back(point(
                           line_pool[$urandom_range(line_pool.size()-1)], kept.cols[s].bit_index));
        end
      end
    end

    // Cells, failing wordlines and stuck I/Os
    repeat ($urandom_range(
        CAM_DEPTH + 4
    )) begin
      points.push_back(
          point(
          line_pool[$urandom_range(line_pool.size()-1)], bit_pool[$urandom_range(bit_pool.size()-1)]
          ));
    end
    repeat ($urandom_range(
        2
    )) begin
      if ($urandom_range(1)) begin
        int unsigned line = line_pool[$urandom_range(line_pool.size()-1)];
        repeat ($urandom_range(12, 2)) points.push_back(point(line, $urandom_range(MAX_WIDTH - 1)));
      end else begin
        int unsigned b = bit_pool[$urandom_range(bit_pool.size()-1)];
        repeat ($urandom_range(8, 2)) points.push_back(point($urandom_range(LINES - 1), b));
      end
    end
  endfunction

  task automatic random_jobs(int unsigned count);
    int unsigned tally[4] = '{0, 0, 0, 0};
    $display("[%0d] %0d random jobs", cycle, count);
    for (int unsigned n = 0; n < count; n++) begin
      repair_t loaded;
      repair_t kept;
      point_t points[$];
      fail_t words[$];
      verdict_e seen;
      repair_t alloc;
      random_job(loaded, kept, points);
      stream_of(points, words);
      run_job($sformatf("random job %0d", n), loaded, kept, words, gaps_e'($urandom_range(2)), seen,
              alloc);
      tally[seen]++;
      if (n % 100 == 99) $display("[%0d] %0d random jobs done", cycle, n + 1);
    end
    $display(
        "[%0d] random verdicts: clean %0d, repairable %0d, spares exhausted %0d, unrepairable %0d",
        cycle, tally[0], tally[1], tally[2], tally[3]);
  endtask

  // -------------------------------------------------------------------------
  // Target: verdicts against the exhaustive search
  // -------------------------------------------------------------------------

  function automatic int read_int(int fd, string what);
    int value;
    if ($fscanf(fd, "%d", value) != 1) begin
      $fatal(1, "FAIL tb_bira: cannot read %s", what);
    end
    return value;
  endfunction

  task automatic run_target();
    string maps_path;
    string expected_path;
    int maps_fd;
    int expected_fd;
    int unsigned limit;
    int unsigned agree = 0;
    int unsigned model_differs = 0;
    int unsigned alloc_differs = 0;
    int unsigned misses[4][4];
    int unsigned first_misses[$];
    real percent;

    if (!$value$plusargs(
            "maps=%s", maps_path
        ) || !$value$plusargs(
            "expected=%s", expected_path
        )) begin
      $fatal(1, "FAIL tb_bira: target needs +maps= and +expected=");
    end
    limit = TARGET_MAPS;
    void'($value$plusargs("target_maps=%d", limit));
    maps_fd = $fopen(maps_path, "r");
    expected_fd = $fopen(expected_path, "r");
    if (maps_fd == 0 || expected_fd == 0) begin
      $fatal(1, "FAIL tb_bira: cannot open %s or %s", maps_path, expected_path);
    end
    foreach (misses[e, s]) misses[e][s] = 0;
    $display("[%0d] target: %0d maps from %s", cycle, limit, maps_path);

    for (int unsigned n = 0; n < limit; n++) begin
      repair_t loaded = '0;
      repair_t kept = '0;
      point_t points[$];
      fail_t words[$];
      verdict_e seen;
      verdict_e expected;
      repair_t alloc;
      int index;
      int count;
      string problem;

      // Read one map and its verdict
      index = read_int(maps_fd, "a map index");
      if (index != int'(n)) $fatal(1, "FAIL tb_bira: map %0d found where %0d was due", index, n);
      if (read_int(
              maps_fd, "spare rows"
          ) != SPARE_ROWS || read_int(
              maps_fd, "spare columns"
          ) != SPARE_COLS) begin
        $fatal(1, "FAIL tb_bira: map %0d is drawn for another build", index);
      end
      for (int s = 0; s < SPARE_ROWS; s++) begin
        int state = read_int(maps_fd, "a spare state");
        set_row(loaded, kept, s, spare_state_e'(state), read_int(maps_fd, "a spare line"));
      end
      for (int s = 0; s < SPARE_COLS; s++) begin
        int state = read_int(maps_fd, "a spare state");
        set_col(loaded, kept, s, spare_state_e'(state), read_int(maps_fd, "a spare bit"));
      end
      count = read_int(maps_fd, "a point count");
      for (int p = 0; p < count; p++) begin
        int line = read_int(maps_fd, "a point line");
        points.push_back(point(line, read_int(maps_fd, "a point bit")));
      end
      if (read_int(expected_fd, "an expected index") != index) begin
        $fatal(1, "FAIL tb_bira: expected verdicts out of step at map %0d", index);
      end
      expected = verdict_e'(read_int(expected_fd, "an expected verdict"));

      // Run it back to back, checked by the verdict of the search
      stream_of(points, words);
      drive_start(COLLAR_W'($urandom_range(COLLARS_PER_GROUP - 1)), loaded, kept);
      drive_stream(words, GAPS_NONE);
      finish_quiet(seen, alloc);
      if (seen == expected) begin
        agree++;
      end else begin
        misses[expected][seen]++;
        if (first_misses.size() < 10) begin
          $display("[%0d] miss: map %0d expected %s, seen %s", cycle, index, verdict_name(expected
                   ), verdict_name(seen));
          show_job();
          first_misses.push_back(index);
        end
      end
      if (model.verdict != expected) model_differs++;
      problem = (seen == model.verdict) ? model.check_alloc(alloc) : "";
      if (problem != "") begin
        alloc_differs++;
        if (alloc_differs <= 10) begin
          $display("[%0d] map %0d: alloc %s: %s", cycle, index, repair_name(alloc), problem);
        end
      end
      drive_idle($urandom_range(1));
      if (n % 500 == 499) $display("[%0d] target: %0d maps run, %0d agree", cycle, n + 1, agree);
    end
    $fclose(maps_fd);
    $fclose(expected_fd);

    $display("[%0d] model and search differ on %0d maps, alloc outside the rules on %0d maps",
             cycle, model_differs, alloc_differs);
    $display("[%0d] longest solve %0d cycles after finish", cycle, longest_solve);
    foreach (misses[e, s]) begin
      if (misses[e][s] != 0) begin
        $display("missed: expected %s, seen %s: %0d maps", verdict_name(verdict_e'(e)),
                 verdict_name(verdict_e'(s)), misses[e][s]);
      end
    end
    percent = 100.0 * agree / limit;
    $display("TARGET bira_verdicts: %0d of %0d agree (%0.2f%%), at least 98%% required", agree,
             limit, percent);
    if (agree * 100 < limit * 98) error("bira_verdicts below 98%");
  endtask

  // Finish without comparing, for the target
  task automatic finish_quiet(output verdict_e seen, output repair_t alloc);
    int unsigned waited = 0;
    drive(0, 1, 0, '0);
    model.finish();
    do begin
      drive(0, 0, 0, '0);
      waited++;
    end while (!ctl.done && waited < solve_cycles + 4);
    jobs++;
    if (!ctl.done || waited > solve_cycles) begin
      error($sformatf("done rose %0d cycles after finish, limit %0d", waited, solve_cycles));
    end
    if (waited > longest_solve) longest_solve = waited;
    seen  = ctl.verdict;
    alloc = ctl.alloc;
  endtask

  initial begin
    int unsigned random_count;
    errors = 0;
    jobs = 0;
    longest_solve = 0;
    model = new();
    solve_cycles = SOLVE_LIMIT;
    void'($value$plusargs("solve_cycles=%d", solve_cycles));
    random_count = 400;
    void'($value$plusargs("jobs=%d", random_count));
    if (!$value$plusargs("test=%s", test)) test = "directed";

    rst_n = 1'b0;
    fail_if.valid = 1'b0;
    fail_if.fail = '0;
    fail_if.clear = 1'b0;
    ctl.start = 1'b0;
    ctl.collar = '0;
    ctl.loaded = '0;
    ctl.kept = '0;
    ctl.finish = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    if (ctl.done) error("done high after reset");
    $display("[%0d] reset released, %0d spare rows, %0d spare columns, CAM of %0d points", cycle,
             SPARE_ROWS, SPARE_COLS, CAM_DEPTH);

    if (test == "target") begin
      run_target();
    end else if (test == "outside") begin
      directed_outside();
    end else begin
      directed_clean();
      directed_stuck_io();
      directed_bursts();
      directed_wordline();
      directed_defective_row();
      directed_overflow();
      directed_ends();
      directed_repeats();
      directed_kept();
      directed_restart();
      directed_early_start();
      directed_reset();
      random_jobs(random_count);
    end

    drive_idle(4);
    if (test != "target") begin
      $display("[%0d] %0d jobs, longest solve %0d cycles after finish", cycle, jobs, longest_solve);
    end
    if (errors != 0) $fatal(1, "FAIL tb_bira: %0d errors", errors);
    $display("PASS tb_bira %s", test);
    $finish;
  end

endmodule
