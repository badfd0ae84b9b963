// Central safety unit testbench

module nmb_safe_central_tb;

  import nmb_cfg::*;
  import nmb_pkg::*;

  localparam int unsigned LOCK_W = 64;
  localparam int unsigned CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   cycle = 0;

  always #1 clk = ~clk;

  logic [LOCK_W-1:0] primary;
  logic [LOCK_W-1:0] shadow;
  logic cmd_start;
  logic [NUM_GROUPS-1:0][FAULT_W-1:0] group_fault;
  logic link_error;
  logic fault_clear;
  logic fault;
  fault_e fault_code;
  fault_e primary_fault_code;
  fault_e shadow_fault_code;
  logic fault_abort;

  nmb_safe_central #(
      .LOCK_W(LOCK_W)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .primary           (primary),
      .shadow            (shadow),
      .cmd_start         (cmd_start),
      .group_fault       (group_fault),
      .link_error        (link_error),
      .fault_clear       (fault_clear),
      .fault             (fault),
      .fault_code        (fault_code),
      .primary_fault_code(primary_fault_code),
      .shadow_fault_code (shadow_fault_code),
      .fault_abort       (fault_abort)
  );

  function automatic void error(string msg);
    errors++;
    $display("ERROR %0d: %s", cycle, msg);
  endfunction

  // Model of the latch, written from the fault rules
  logic expect_fault = 1'b0;
  fault_e expect_code = FAULT_NONE;
  logic expect_abort = 1'b0;
  int memory_replaced = 0;
  int memory_kept = 0;
  int memory_latched = 0;
  int memory_beside = 0;
  int link_latched = 0;

  // The comparator reports a difference three cycles after it is driven
  bit differ_line[$] = '{0, 0, 0};

  // The lowest code other than MEMORY is latched, and MEMORY only when it arrives alone
  task automatic step(fault_e codes[$], bit clear, bit differ = 1'b0, bit link = 1'b0);
    fault_e lowest = FAULT_NONE;
    bit serious = 1'b0;
    bit memory = 1'b0;
    logic [NUM_GROUPS-1:0][FAULT_W-1:0] lines;
    fault_e found[$];
    found = codes;
    differ_line.push_back(differ);
    if (link) found.push_back(FAULT_LINK_PROTOCOL);
    if (differ_line.pop_front()) found.push_back(FAULT_LOCKSTEP_SCHD);
    foreach (found[i]) begin
      if (found[i] == FAULT_MEMORY) begin
        memory = 1'b1;
      end else if (found[i] != FAULT_NONE) begin
        if (lowest == FAULT_NONE || found[i] < lowest) lowest = found[i];
        serious = 1'b1;
      end
    end
    if (memory && serious) memory_beside++;
    if (memory && !serious) lowest = FAULT_MEMORY;

    // Drive the lines for one cycle
    lines = '0;
    foreach (codes[i]) lines[i] = codes[i];
    group_fault <= lines;
    link_error  <= link;
    fault_clear <= clear;
    shadow <= differ ? ~primary : primary;
    @(posedge clk);
    group_fault <= '0;
    link_error  <= 1'b0;
    fault_clear <= 1'b0;
    shadow <= primary;

    // Work out the next state
    if (lowest != FAULT_NONE &&
        (!expect_fault || clear || (serious && expect_code == FAULT_MEMORY))) begin
      if (expect_fault && !clear && expect_code == FAULT_MEMORY) memory_replaced++;
      if (lowest == FAULT_MEMORY) memory_latched++;
      if (lowest == FAULT_LINK_PROTOCOL) link_latched++;
      expect_fault = 1'b1;
      expect_code  = lowest;
    end else if (clear) begin
      expect_fault = 1'b0;
      expect_code  = FAULT_NONE;
    end else if (lowest == FAULT_MEMORY && expect_fault) begin
      memory_kept++;
    end
    expect_abort = serious;

    @(negedge clk);
    cycle++;
    if (fault !== expect_fault || fault_code !== expect_code || fault_abort !== expect_abort)
      error($sformatf(
            "fault %0b code %0d abort %0b, expected %0b %0d %0b",
            fault,
            fault_code,
            fault_abort,
            expect_fault,
            expect_code,
            expect_abort
            ));
    if (primary_fault_code !== expect_code || shadow_fault_code !== expect_code)
      error($sformatf(
            "scheduler codes %0d %0d, expected %0d",
            primary_fault_code,
            shadow_fault_code,
            expect_code
            ));
  endtask

  task automatic idle(int n);
    fault_e none[$];
    repeat (n) step(none, 1'b0);
  endtask

  function automatic fault_e random_code();
    int roll = $urandom_range(99);
    if (roll < 90) return FAULT_NONE;
    if (roll < 96) return FAULT_MEMORY;
    return fault_e'($urandom_range(6, 1));
  endfunction

  initial begin
    fault_e codes[$];
    $display("central safety unit: MEMORY latched without abort, replaced by other codes");
    primary = '0;
    shadow = '0;
    cmd_start = 1'b0;
    group_fault = '0;
    link_error = 1'b0;
    fault_clear = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    // MEMORY alone latches and aborts nothing, a second MEMORY changes nothing
    $display("  MEMORY alone, then again");
    step('{FAULT_MEMORY}, 1'b0);
    idle(4);
    step('{FAULT_NONE, FAULT_MEMORY}, 1'b0);
    idle(4);

    // Another code replaces MEMORY and aborts, MEMORY then leaves it alone
    $display("  WATCHDOG over MEMORY, MEMORY over WATCHDOG");
    step('{FAULT_WATCHDOG}, 1'b0);
    idle(2);
    step('{FAULT_MEMORY}, 1'b0);
    idle(2);
    step('{FAULT_NONE}, 1'b1);
    idle(2);

    // Several in one cycle: the lowest code, and an abort if any is not MEMORY
    $display("  MEMORY and CHECK_MISSED in one cycle");
    step('{FAULT_MEMORY, FAULT_CHECK_MISSED}, 1'b0);
    step('{FAULT_NONE}, 1'b1);
    idle(2);

    // A link protocol error is never hidden by MEMORY in the same cycle
    $display("  MEMORY and LINK_PROTOCOL in one cycle, from a group and from the link centre");
    step('{FAULT_MEMORY, FAULT_LINK_PROTOCOL}, 1'b0);
    if (fault_code != FAULT_LINK_PROTOCOL) error("MEMORY hid a group's link protocol error");
    step('{FAULT_NONE}, 1'b1);
    idle(2);
    step('{FAULT_LINK_PROTOCOL, FAULT_MEMORY}, 1'b0);
    step('{FAULT_NONE}, 1'b1);
    idle(2);
    begin
      fault_e memory_only[$] = '{FAULT_MEMORY};
      step(memory_only, 1'b0, 1'b0, 1'b1);
    end
    if (fault_code != FAULT_LINK_PROTOCOL) error("MEMORY hid the centre's link protocol error");
    step('{FAULT_NONE}, 1'b1);
    idle(2);

    // LINK_PROTOCOL replaces a latched MEMORY, and WATCHDOG then leaves it alone
    $display("  LINK_PROTOCOL over MEMORY");
    step('{FAULT_MEMORY}, 1'b0);
    idle(2);
    begin
      fault_e none[$];
      step(none, 1'b0, 1'b0, 1'b1);
    end
    step('{FAULT_WATCHDOG}, 1'b0);
    if (fault_code != FAULT_LINK_PROTOCOL) error("a later fault replaced LINK_PROTOCOL");
    step('{FAULT_NONE}, 1'b1);
    idle(2);

    // MEMORY in the cycle of the clear is latched after it
    $display("  MEMORY in the cycle of a clear");
    step('{FAULT_MEMORY}, 1'b0);
    step('{FAULT_MEMORY}, 1'b1);
    idle(2);

    // A scheduler lockstep mismatch replaces MEMORY after the comparator's three cycles
    $display("  scheduler mismatch over MEMORY");
    primary = 64'h0123_4567_89AB_CDEF;
    idle(4);
    step('{FAULT_MEMORY}, 1'b0);
    begin
      fault_e none[$];
      step(none, 1'b0, 1'b1);
    end
    idle(6);
    if (fault_code != FAULT_LOCKSTEP_SCHD) error("lockstep mismatch did not replace MEMORY");
    step('{FAULT_NONE}, 1'b1);
    idle(2);

    // Random codes on every group line and random clears against the model
    $display("  %0d random cycles", CYCLES);
    for (int c = 0; c < CYCLES; c++) begin
      codes.delete();
      for (int g = 0; g < NUM_GROUPS; g++) codes.push_back(random_code());
      step(codes, $urandom_range(99) < 3, $urandom_range(999) < 3, $urandom_range(999) < 5);
    end
    $display("  MEMORY latched %0d times, replaced %0d times, ignored with a fault latched %0d times",
             memory_latched, memory_replaced, memory_kept);
    $display("  MEMORY beside another fault %0d times, LINK_PROTOCOL latched %0d times",
             memory_beside, link_latched);
    if (memory_latched == 0 || memory_replaced == 0 || memory_kept == 0 || memory_beside == 0
        || link_latched == 0)
      error("a MEMORY or LINK_PROTOCOL case was never reached");

    if (errors == 0) begin
      $display("PASS: central safety unit testbench");
      $finish;
    end else begin
      $display("FAIL: central safety unit testbench, %0d errors", errors);
      $fatal(1, "central safety unit testbench failed");
    end
  end

endmodule
