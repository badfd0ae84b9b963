// Central safety unit

module nmb_safe_central
  import nmb_cfg::*;
  import nmb_pkg::*;
#(
    parameter int unsigned LOCK_W = 64
) (
    input logic clk,
    input logic rst_n,

    // Scheduler copies
    input logic [LOCK_W-1:0] primary,
    input logic [LOCK_W-1:0] shadow,
    input logic              cmd_start,

    // Fault lines from the last group, and the link centre's protocol error
    input logic [NUM_GROUPS-1:0][FAULT_W-1:0] group_fault,
    input logic                               link_error,

    // Fault state
    input  logic   fault_clear,
    output logic   fault,
    output fault_e fault_code,
    output fault_e primary_fault_code,
    output fault_e shadow_fault_code,
    output logic   fault_abort
);

  localparam int unsigned CHECK_DELAY = 3;
  localparam int unsigned CODES = 1 << FAULT_W;

  logic                     mismatch;
  logic   [CHECK_DELAY-1:0] expected;
  logic   [      CODES-1:0] seen;
  logic                     detected;
  fault_e                   first_code;

  // Compare the copies, forcing a mismatch at every command start
  nmb_safe_compare #(
      .WIDTH(LOCK_W)
  ) u_compare (
      .clk     (clk),
      .rst_n   (rst_n),
      .primary (primary),
      .shadow  (shadow),
      .inject  (cmd_start),
      .mismatch(mismatch)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected <= '0;
    end else begin
      expected <= {expected[CHECK_DELAY-2:0], cmd_start};
    end
  end

  // Collect the codes found in this cycle
  always_comb begin
    seen = '0;
    seen[FAULT_LOCKSTEP_SCHD] = mismatch && !expected[CHECK_DELAY-1];
    seen[FAULT_CHECK_MISSED] = expected[CHECK_DELAY-1] && !mismatch;
    seen[FAULT_LINK_PROTOCOL] = link_error;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      seen[group_fault[g]] = 1'b1;
    end
    seen[FAULT_NONE] = 1'b0;
  end

  logic serious;

  assign detected = |seen;
  assign serious  = |(seen & ~(CODES'(1) << FAULT_MEMORY));

  // Take the lowest code other than MEMORY when several arrive together, so
  // that an in-field fail never hides a fault that aborts
  always_comb begin
    first_code = seen[FAULT_MEMORY] ? FAULT_MEMORY : FAULT_NONE;
    for (int code = CODES - 1; code > 0; code--) begin
      if (seen[code] && code != int'(FAULT_MEMORY)) first_code = fault_e'(code);
    end
  end

  // Latch the first fault until software clears it. A fault in the cycle of
  // the clear is latched after it. Any other fault replaces a latched MEMORY
  // code, which only reports a failing memory.
  logic latch;
  logic unlatch;

  assign latch   = detected && (!fault || fault_clear || (serious && fault_code == FAULT_MEMORY));
  assign unlatch = fault_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault      <= 1'b0;
      fault_code <= FAULT_NONE;
    end else if (latch) begin
      fault      <= 1'b1;
      fault_code <= first_code;
    end else if (unlatch) begin
      fault      <= 1'b0;
      fault_code <= FAULT_NONE;
    end
  end

  // Give each scheduler copy a code register of its own. Synthesis must keep
  // them apart from the code at the port, because one register that drove
  // every reader missed the clock at the scheduler's border.
  (* keep *)fault_e primary_code_q;
  (* keep *)fault_e shadow_code_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      primary_code_q <= FAULT_NONE;
      shadow_code_q  <= FAULT_NONE;
    end else if (latch) begin
      primary_code_q <= first_code;
      shadow_code_q  <= first_code;
    end else if (unlatch) begin
      primary_code_q <= FAULT_NONE;
      shadow_code_q  <= FAULT_NONE;
    end
  end

  assign primary_fault_code = primary_code_q;
  assign shadow_fault_code  = shadow_code_q;

  // Abort on every fault but MEMORY, the first and every later one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_abort <= 1'b0;
    end else begin
      fault_abort <= serious;
    end
  end

endmodule
