// Group safety unit testbench

module tb_safe_group;
  import nmb_cfg::*;
  import nmb_pkg::*;

  localparam int unsigned GROUP = NUM_GROUPS - 1;
  localparam int unsigned LOCK_W = 64;
  localparam int unsigned MISMATCH_DELAY = 3;
  localparam int unsigned RANDOM_CYCLES = 40_000;
  localparam longint unsigned TEST_TIMEOUT = 200_000;

  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Design
  logic [LOCK_W-1:0] primary;
  logic [LOCK_W-1:0] shadow;
  logic job_start;
  logic job_open;
  logic progress;
  logic check_error;
  logic memory_fail;
  logic link_error;
  logic [23:0] watchdog;
  logic give_up;
  logic [NUM_GROUPS-1:0][FAULT_W-1:0] fault_in;
  logic [NUM_GROUPS-1:0][FAULT_W-1:0] fault_out;

  nmb_sig_if sig ();

  nmb_safe_group #(
      .GROUP (GROUP),
      .LOCK_W(LOCK_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .primary    (primary),
      .shadow     (shadow),
      .job_start  (job_start),
      .job_open   (job_open),
      .progress   (progress),
      .check_error(check_error),
      .memory_fail(memory_fail),
      .link_error (link_error),
      .watchdog   (watchdog),
      .give_up    (give_up),
      .sig        (sig.safe),
      .fault_in   (fault_in),
      .fault_out  (fault_out)
  );

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model, written from the specification
  // ---------------------------------------------------------------------------

  // Cycles without progress of the open job, and the limit of this run, taken
  // from the port two cycles before it starts or in the last cycle of reset
  int unsigned stalled = 0;
  int unsigned limit = 0;
  int unsigned watchdog_before = 0;
  logic [MISMATCH_DELAY-1:0] lockstep_due = '0;
  logic [NUM_GROUPS-1:0][FAULT_W-1:0] fault_expected = '0;
  int unsigned give_ups = 0;
  bit out_of_reset = 1'b0;
  int unsigned faults_seen[fault_e];

  // Signature compare check: chunk checks counted from the finish, and the
  // check error one cycle after a bad chunk or a done without every chunk
  int unsigned chunks_seen = 0;
  bit sig_error_expected = 1'b0;
  int unsigned sig_errors = 0;
  int unsigned sig_results = 0;

  function automatic bit chunk_good(logic [SIG_CHUNK_W-1:0] diff, logic [SIG_CHUNK_W-1:0] mask);
    for (int i = 0; i < SIG_CHUNK_W; i++) if (mask[i] && !diff[i]) return 1'b0;
    return 1'b1;
  endfunction

  // A group sends one code per cycle: the lowest, and MEMORY only alone
  function automatic fault_e lowest(bit lockstep, bit check_missed, bit expired, bit link, bit memory);
    if (lockstep) return FAULT_LOCKSTEP_ENG;
    if (check_missed) return FAULT_CHECK_MISSED;
    if (expired) return FAULT_WATCHDOG;
    if (link) return FAULT_LINK_PROTOCOL;
    if (memory) return FAULT_MEMORY;
    return FAULT_NONE;
  endfunction

  // Compare with the model at every edge, with the inputs and outputs just before it
  always @(posedge clk) begin
    bit expired;
    bit lockstep_now;

    if (out_of_reset && fault_out !== fault_expected)
      fail($sformatf("fault lines %h, expected %h", fault_out, fault_expected));

    if (out_of_reset && sig.check_error !== sig_error_expected)
      fail($sformatf("signature check error %b, expected %b", sig.check_error, sig_error_expected));

    if (!rst_n) begin
      out_of_reset   = 1'b1;
      stalled        = 0;
      lockstep_due   = '0;
      fault_expected = '0;
      limit          = watchdog;
      chunks_seen    = 0;
      sig_error_expected = 1'b0;
      if (give_up !== 1'b0) fail("give_up during reset");
    end else begin
      // Watchdog count
      expired = 1'b0;
      if (job_open && !progress) begin
        stalled++;
        if (stalled == limit) expired = 1'b1;
      end else begin
        stalled = 0;
        limit   = watchdog_before;
      end
      if (give_up !== expired) begin
        fail($sformatf("give_up %b after %0d cycles without progress, limit %0d", give_up,
                       stalled, limit));
      end
      if (give_up === 1'b1) begin
        give_ups++;
        stalled = 0;
      end

      // Lockstep difference, hidden in the cycle of a forced mismatch
      lockstep_now = lockstep_due[MISMATCH_DELAY-1];
      lockstep_due = {lockstep_due[MISMATCH_DELAY-2:0], (primary !== shadow) && !job_start};

      // Fault lines one cycle later
      fault_expected        = fault_in;
      fault_expected[GROUP] = lowest(lockstep_now, check_error || sig_error_expected,
                                     give_up === 1'b1, link_error, memory_fail);
      if (fault_expected[GROUP] != FAULT_NONE) faults_seen[fault_e'(fault_expected[GROUP])]++;

      // Signature compare check of this cycle, seen at the next
      if (sig.done) sig_results++;
      sig_error_expected = (sig.check_valid && !chunk_good(sig.check_diff, sig.check_mask)) ||
          (sig.done && chunks_seen + int'(sig.check_valid) < SIG_CHUNKS);
      if (sig_error_expected) sig_errors++;
      if (sig.start || sig.finish) chunks_seen = 0;
      else if (sig.check_valid) chunks_seen++;
    end
    watchdog_before = watchdog;
  end

  always @(posedge clk) begin
    if (cycle == TEST_TIMEOUT) $fatal(1, "safe_group: cycle watchdog, %0d cycles", cycle);
  end

  // ---------------------------------------------------------------------------
  // Stimulus, driven at the falling edge
  // ---------------------------------------------------------------------------

  task automatic quiet();
    primary     = '0;
    shadow      = '0;
    job_start   = 1'b0;
    job_open    = 1'b0;
    progress    = 1'b0;
    check_error = 1'b0;
    memory_fail = 1'b0;
    link_error  = 1'b0;
    fault_in    = '0;
    sig.start       = 1'b0;
    sig.finish      = 1'b0;
    sig.abort       = 1'b0;
    sig.done        = 1'b0;
    sig.check_valid = 1'b0;
    sig.check_diff  = '0;
    sig.check_mask  = '0;
  endtask

  // Bits of chunk k below MISR_W
  function automatic logic [SIG_CHUNK_W-1:0] chunk_mask(int unsigned k);
    logic [SIG_CHUNK_W-1:0] mask;
    for (int i = 0; i < SIG_CHUNK_W; i++) mask[i] = (k * SIG_CHUNK_W + i < MISR_W);
    return mask;
  endfunction

  // One signature job as the signature unit runs it: start, finish, the
  // chunk checks, then done. wrong_bit flips one difference bit of chunk
  // wrong_chunk, and chunks limits the checks sent.
  task automatic signature_job(int unsigned chunks, int wrong_chunk, int wrong_bit);
    sig.start = 1'b1;
    @(negedge clk);
    sig.start = 1'b0;
    repeat ($urandom_range(2, 6)) @(negedge clk);
    sig.finish = 1'b1;
    @(negedge clk);
    sig.finish = 1'b0;
    @(negedge clk);
    for (int unsigned k = 0; k < chunks; k++) begin
      sig.check_valid = 1'b1;
      sig.check_mask  = chunk_mask(k);
      sig.check_diff  = chunk_mask(k) | (SIG_CHUNK_W'($urandom) & ~chunk_mask(k));
      if (int'(k) == wrong_chunk) sig.check_diff[wrong_bit] = ~sig.check_diff[wrong_bit];
      @(negedge clk);
    end
    sig.check_valid = 1'b0;
    sig.check_diff  = '0;
    sig.check_mask  = '0;
    repeat ($urandom_range(0, 4)) @(negedge clk);
    sig.done = 1'b1;
    @(negedge clk);
    sig.done = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  task automatic reset(int unsigned cycles);
    @(negedge clk);
    quiet();
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Open a job and hold it without progress for a number of cycles
  task automatic stall(int unsigned cycles);
    for (int unsigned c = 0; c < cycles; c++) begin
      job_open = 1'b1;
      progress = 1'b0;
      @(negedge clk);
    end
  endtask

  task automatic idle(int unsigned cycles);
    job_open = 1'b0;
    progress = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic expect_give_ups(string step, int unsigned first, int unsigned count);
    if (give_ups != first + count)
      fail($sformatf("%s: %0d give-ups, expected %0d", step, give_ups - first, count));
  endtask

  initial begin
    int unsigned first;

    rst_n    = 1'b0;
    watchdog = 24'd100;
    quiet();
    reset(4);

    // Job open from the first cycle after reset, give-up in its 100th cycle
    $display("safe_group: job open in the first cycle after reset, WATCHDOG 100");
    reset(4);
    first = give_ups;
    stall(99);
    expect_give_ups("open after reset, 99 cycles", first, 0);
    stall(1);
    expect_give_ups("open after reset, 100 cycles", first, 1);
    idle(2);
    stall(100);
    expect_give_ups("open after reset, then idle", first, 2);

    // Job open in the second cycle after a reset that brought a new limit
    $display("safe_group: job open in the second cycle after reset, WATCHDOG 80");
    watchdog = 24'd80;
    reset(2);
    idle(1);
    first = give_ups;
    stall(79);
    expect_give_ups("open in the second cycle, 79 cycles", first, 0);
    stall(1);
    expect_give_ups("open in the second cycle, 80 cycles", first, 1);
    idle(1);
    watchdog = 24'd100;
    idle(2);

    // Count restarts at every give-up and at every progress
    $display("safe_group: give-up and restart");
    idle(2);
    first = give_ups;
    stall(250);
    expect_give_ups("250 cycles stalled", first, 2);
    idle(1);
    first = give_ups;
    for (int unsigned round = 0; round < 5; round++) begin
      stall(99);
      progress = 1'b1;
      @(negedge clk);
    end
    expect_give_ups("progress every 100 cycles", first, 0);
    idle(1);

    // New limit at the next count
    $display("safe_group: WATCHDOG 64");
    watchdog = 24'd64;
    idle(2);
    first = give_ups;
    stall(64);
    expect_give_ups("WATCHDOG 64", first, 1);
    idle(1);

    // Reset in the middle of a stalled job, job still open after it
    $display("safe_group: reset in mid-job");
    stall(40);
    reset(3);
    first = give_ups;
    stall(63);
    expect_give_ups("stalled after reset in mid-job, 63 cycles", first, 0);
    stall(1);
    expect_give_ups("stalled after reset in mid-job, 64 cycles", first, 1);
    idle(1);

    // Lockstep difference, comparator check error and the other groups' lines
    $display("safe_group: lockstep difference, check error and fault lines");
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
    job_open  = 1'b1;
    progress  = 1'b1;
    repeat (6) @(negedge clk);
    shadow[17] = 1'b1;
    @(negedge clk);
    shadow[17] = 1'b0;
    repeat (6) @(negedge clk);
    check_error = 1'b1;
    @(negedge clk);
    check_error = 1'b0;
    repeat (2) @(negedge clk);

    // Link protocol error alone, with an in-field fail, and below a check error
    $display("safe_group: link protocol error beside MEMORY and CHECK_MISSED");
    link_error = 1'b1;
    @(negedge clk);
    memory_fail = 1'b1;
    @(negedge clk);
    link_error = 1'b0;
    @(negedge clk);
    memory_fail = 1'b0;
    link_error  = 1'b1;
    check_error = 1'b1;
    @(negedge clk);
    link_error  = 1'b0;
    check_error = 1'b0;
    repeat (2) @(negedge clk);
    for (int unsigned g = 0; g < NUM_GROUPS; g++) fault_in[g] = FAULT_W'(g + 1);
    @(negedge clk);
    fault_in = '0;
    repeat (6) @(negedge clk);
    idle(1);

    // Signature compare checks: good, a bit that does not differ, a bit
    // above MISR_W, too few chunks, and an abort in the middle
    $display("safe_group: signature compare checks");
    first = sig_errors;
    signature_job(SIG_CHUNKS, -1, 0);
    if (sig_errors != first) fail("good signature check gave an error");
    signature_job(SIG_CHUNKS, SIG_CHUNKS - 1, (MISR_W - 1) % SIG_CHUNK_W);
    if (sig_errors != first + 1) fail("missed difference in the last chunk gave no error");
    signature_job(SIG_CHUNKS, 0, 0);
    if (sig_errors != first + 2) fail("missed difference in the first chunk gave no error");
    if (MISR_W % SIG_CHUNK_W != 0) begin
      signature_job(SIG_CHUNKS, SIG_CHUNKS - 1, SIG_CHUNK_W - 1);
      if (sig_errors != first + 2) fail("a bit above MISR_W gave an error");
    end
    signature_job(SIG_CHUNKS - 1, -1, 0);
    if (sig_errors != first + 3) fail("a missing chunk check gave no error");
    signature_job(0, -1, 0);
    if (sig_errors != first + 4) fail("a result without checks gave no error");
    sig.start = 1'b1;
    @(negedge clk);
    sig.start = 1'b0;
    sig.abort = 1'b1;
    @(negedge clk);
    sig.abort = 1'b0;
    repeat (4) @(negedge clk);
    if (sig_errors != first + 4) fail("an aborted signature job gave an error");

    // Random traffic with rare differences, checks, stalls and resets
    $display("safe_group: %0d random cycles", RANDOM_CYCLES);
    for (int unsigned c = 0; c < RANDOM_CYCLES; c++) begin
      if ($urandom_range(4999) == 0) begin
        if ($urandom_range(1)) watchdog = 24'($urandom_range(64, 160));
        reset($urandom_range(1, 4));
      end
      if (!job_open && $urandom_range(9) == 0) begin
        job_open  = 1'b1;
        job_start = 1'b1;
      end else begin
        job_start = 1'b0;
        if (job_open && $urandom_range(299) == 0) job_open = 1'b0;
      end
      if (!job_open && $urandom_range(19) == 0) begin
        watchdog = 24'($urandom_range(64, 160));
        idle(2);
      end
      progress    = job_open && ($urandom_range(199) < 2);
      check_error = ($urandom_range(999) == 0);
      link_error  = ($urandom_range(999) == 0);
      memory_fail = ($urandom_range(199) == 0);
      primary     = {$urandom, $urandom};
      shadow      = primary;
      if (!job_start && $urandom_range(499) == 0) shadow[$urandom_range(LOCK_W-1)] ^= 1'b1;
      fault_in = '0;
      if ($urandom_range(99) == 0)
        fault_in[$urandom_range(NUM_GROUPS - 1)] = FAULT_W'($urandom_range(1, 6));
      sig.start       = ($urandom_range(199) == 0);
      sig.finish      = !sig.start && ($urandom_range(199) == 0);
      sig.done        = ($urandom_range(149) == 0);
      sig.check_valid = ($urandom_range(49) == 0);
      sig.check_mask  = chunk_mask($urandom_range(SIG_CHUNKS - 1));
      sig.check_diff  = sig.check_mask;
      if ($urandom_range(9) == 0) sig.check_diff[$urandom_range(SIG_CHUNK_W - 1)] ^= 1'b1;
      @(negedge clk);
    end
    quiet();
    repeat (4) @(negedge clk);

    foreach (faults_seen[code]) $display("safe_group: %0d cycles with %s", faults_seen[code], code.name());
    if (give_ups < 20) fail($sformatf("only %0d give-ups in the whole run", give_ups));
    if (!faults_seen.exists(FAULT_LINK_PROTOCOL)) fail("no link protocol error was sent");
    $display("safe_group: %0d signature results, %0d signature check errors", sig_results,
             sig_errors);
    if (errors != 0) $fatal(1, "safe_group tb failed with %0d errors", errors);
    $display("PASS: safe_group tb, %0d cycles, %0d give-ups", cycle, give_ups);
    $finish;
  end

endmodule
