// Group safety unit

module nmb_safe_group
  import nmb_cfg::*;
  import nmb_pkg::*;
#(
    parameter int unsigned GROUP  = 0,
    parameter int unsigned LOCK_W = 64
) (
    input logic clk,
    input logic rst_n,

    // Engine copies
    input  logic [LOCK_W-1:0] primary,
    input  logic [LOCK_W-1:0] shadow,
    input  logic              job_start,
    input  logic              job_open,
    input  logic              progress,
    input  logic              check_error,
    input  logic              memory_fail,
    input  logic              link_error,
    input  logic [WATCHDOG_W-1:0] watchdog,
    output logic              give_up,

    // Signature compare check
    nmb_sig_if.safe sig,

    // Fault lines, one code per group, registered at every group
    input  logic [NUM_GROUPS-1:0][FAULT_W-1:0] fault_in,
    output logic [NUM_GROUPS-1:0][FAULT_W-1:0] fault_out
);

  localparam int unsigned CHECK_DELAY = 3;
  localparam int unsigned CHUNK_COUNT_W = $clog2(SIG_CHUNKS + 2);

  logic                     mismatch;
  logic   [CHECK_DELAY-1:0] expected;
  logic   [           23:0] limit;
  logic   [           23:0] remaining;
  logic                     expire;
  fault_e                   fault_now;

  // Compare the copies, forcing a mismatch at every job start
  nmb_safe_compare #(
      .WIDTH(LOCK_W)
  ) u_compare (
      .clk     (clk),
      .rst_n   (rst_n),
      .primary (primary),
      .shadow  (shadow),
      .inject  (job_start),
      .mismatch(mismatch)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected <= '0;
    end else begin
      expected <= {expected[CHECK_DELAY-2:0], job_start};
    end
  end

  // Count cycles without progress while a job is open. The limit is static
  // configuration, so it is registered here at the group. The counter takes
  // the port value in reset, because a job can already be open in the first
  // cycle after it.
  always_ff @(posedge clk) begin
    limit <= watchdog;
  end

  assign expire = job_open && !progress && (remaining <= 24'd1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining <= watchdog;
    end else if (!job_open || progress || expire) begin
      remaining <= limit;
    end else begin
      remaining <= remaining - 1'b1;
    end
  end

  assign give_up = expire;

  // Check the signature compare chunk by chunk: a signature against its own
  // inverse must differ in every bit below MISR_W. The chunk checks are
  // counted from the job's finish, and a result without all of them is a
  // missed check too.
  logic [CHUNK_COUNT_W-1:0] chunks_seen;
  logic [CHUNK_COUNT_W-1:0] chunks_next;
  logic                     chunk_bad;
  logic                     sig_check_error;

  assign chunks_next = chunks_seen + CHUNK_COUNT_W'(sig.check_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunks_seen <= '0;
    end else if (sig.start || sig.finish) begin
      chunks_seen <= '0;
    end else if (chunks_seen != CHUNK_COUNT_W'(SIG_CHUNKS)) begin
      chunks_seen <= chunks_next;
    end
  end

  assign chunk_bad = sig.check_valid && !(&(sig.check_diff | ~sig.check_mask));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sig_check_error <= 1'b0;
    end else begin
      sig_check_error <= chunk_bad || (sig.done && chunks_next < CHUNK_COUNT_W'(SIG_CHUNKS));
    end
  end

  assign sig.check_error = sig_check_error;

  // Report the lowest code found in this cycle
  always_comb begin
    if (mismatch && !expected[CHECK_DELAY-1]) begin
      fault_now = FAULT_LOCKSTEP_ENG;
    end else if ((expected[CHECK_DELAY-1] && !mismatch) || check_error || sig_check_error) begin
      fault_now = FAULT_CHECK_MISSED;
    end else if (expire) begin
      fault_now = FAULT_WATCHDOG;
    end else if (link_error) begin
      fault_now = FAULT_LINK_PROTOCOL;
    end else if (memory_fail) begin
      fault_now = FAULT_MEMORY;
    end else begin
      fault_now = FAULT_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_out <= '0;
    end else begin
      fault_out        <= fault_in;
      fault_out[GROUP] <= fault_now;
    end
  end

endmodule
