// Safety unit checks

module nmb_safe_chk
  import nmb_cfg::*;
  import nmb_pkg::*;
#(
    parameter bit CENTRAL = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Comparator and its forced mismatch
    input logic inject,
    input logic mismatch,

    // Watchdog, group units only
    input logic        job_open,
    input logic        progress,
    input logic        give_up,
    input logic [23:0] watchdog,
    input logic [23:0] limit,

    // Link protocol error and in-field fail reported in this cycle
    input logic link_error,
    input logic memory,

    // Fault found in this cycle, one other than MEMORY, and the latch of the central unit.
    // A group unit gives the code it sends as fault_code.
    input logic   found,
    input logic   serious,
    input logic   fault,
    input fault_e fault_code,
    input logic   fault_clear,
    input logic   fault_abort
);

  // Every forced mismatch reaches the comparator output three cycles later
  a_inject_seen :
  assert property (@(posedge clk) disable iff (!rst_n) inject |-> ##3 mismatch);

  // A forced mismatch is never a fault by itself
  c_inject :
  cover property (@(posedge clk) disable iff (!rst_n) inject ##3 mismatch && !found);

  if (!CENTRAL) begin : g_group
    // The watchdog gives up only on an open job without progress
    a_give_up_stalled :
    assert property (@(posedge clk) disable iff (!rst_n) give_up |-> job_open && !progress);

    a_give_up_reported :
    assert property (@(posedge clk) disable iff (!rst_n) give_up |-> found);

    c_give_up :
    cover property (@(posedge clk) disable iff (!rst_n) give_up);

    // Count each run of open-job cycles without progress against the limit
    // it started with, a limit of 0 acting as 1
    logic        stall;
    logic [24:0] quiet;
    logic [24:0] allowed;

    assign stall = job_open && !progress;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        quiet   <= '0;
        allowed <= (watchdog == '0) ? 25'd1 : 25'(watchdog);
      end else if (!stall || give_up) begin
        quiet   <= '0;
        allowed <= (limit == '0) ? 25'd1 : 25'(limit);
      end else begin
        quiet <= quiet + 1'b1;
      end
    end

    // No wait without progress outlasts its limit, and the give-up comes at it
    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) stall |-> quiet < allowed);

    a_give_up_at_limit :
    assert property (@(posedge clk) disable iff (!rst_n) give_up == (stall && quiet + 1'b1 == allowed));
    // A link protocol error is always sent, and an in-field fail never hides it
    a_link_reported :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_error |-> found && fault_code != FAULT_MEMORY);

    c_link_with_memory :
    cover property (@(posedge clk) disable iff (!rst_n) link_error && memory);
  end else begin : g_central
    // A fault is latched in the cycle after it is found
    a_found_latched :
    assert property (@(posedge clk) disable iff (!rst_n) found |=> fault && fault_code != FAULT_NONE);

    // Abort on every fault but MEMORY
    a_found_aborts :
    assert property (@(posedge clk) disable iff (!rst_n) serious |=> fault_abort);

    a_abort_found :
    assert property (@(posedge clk) disable iff (!rst_n) fault_abort |-> $past(serious));

    // The first fault holds its code until the clear, unless a serious one replaces MEMORY
    a_first_wins :
    assert property (@(posedge clk) disable iff (!rst_n)
      fault && !fault_clear && !(serious && fault_code == FAULT_MEMORY)
      |=> fault && $stable(
        fault_code
    ));

    a_memory_replaced :
    assert property (@(posedge clk) disable iff (!rst_n)
      fault && fault_code == FAULT_MEMORY && serious |=> fault_code != FAULT_MEMORY);

    c_memory_replaced :
    cover property (@(posedge clk) disable iff (!rst_n)
      fault && fault_code == FAULT_MEMORY && serious);

    // MEMORY is latched only when it arrives alone
    a_memory_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
      serious && (!fault || fault_clear || fault_code == FAULT_MEMORY) |=> fault_code != FAULT_MEMORY);

    c_memory_beside_serious :
    cover property (@(posedge clk) disable iff (!rst_n) memory && serious && (!fault || fault_clear));

    a_link_aborts :
    assert property (@(posedge clk) disable iff (!rst_n) link_error |=> fault && fault_abort);

    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
      fault_clear && !found |=> !fault && fault_code == FAULT_NONE);

    a_code_with_fault :
    assert property (@(posedge clk) disable iff (!rst_n) fault == (fault_code != FAULT_NONE));

    c_clear :
    cover property (@(posedge clk) disable iff (!rst_n) fault && fault_clear);
  end

endmodule

bind nmb_safe_group nmb_safe_chk #(
    .CENTRAL(1'b0)
) u_safe_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .inject     (job_start),
    .mismatch   (mismatch),
    .job_open   (job_open),
    .progress   (progress),
    .give_up    (give_up),
    .watchdog   (watchdog),
    .limit      (limit),
    .link_error (link_error),
    .memory     (memory_fail),
    .found      (fault_now != FAULT_NONE),
    .serious    (1'b0),
    .fault      (1'b0),
    .fault_code (fault_now),
    .fault_clear(1'b0),
    .fault_abort(1'b0)
);

bind nmb_safe_central nmb_safe_chk #(
    .CENTRAL(1'b1)
) u_safe_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .inject     (cmd_start),
    .mismatch   (mismatch),
    .job_open   (1'b0),
    .progress   (1'b0),
    .give_up    (1'b0),
    .watchdog   ('0),
    .limit      ('0),
    .link_error (link_error),
    .memory     (seen[FAULT_MEMORY]),
    .found      (detected),
    .serious    (serious),
    .fault      (fault),
    .fault_code (fault_code),
    .fault_clear(fault_clear),
    .fault_abort(fault_abort)
);
