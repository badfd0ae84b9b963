// Per-memory result table

module nmb_sched_result
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // One memory
    input logic                       wr_en,
    input logic     [      MEM_W-1:0] wr_mem,
    input outcome_e                   wr_outcome,
    input logic                       wr_overflow,
    input logic     [JOB_FAILS_W-1:0] wr_fails,

    // Several memories of one group
    input logic                             clr_en,
    input logic     [          GROUP_W-1:0] clr_group,
    input logic     [COLLARS_PER_GROUP-1:0] clr_mask,
    input outcome_e                         clr_outcome,

    // Signature-fail flag of one memory: set with the job's setting, cleared, or cleared when
    // a compare job's setting covers the failing one
    input logic                 sig_en,
    input logic     [MEM_W-1:0] sig_mem,
    input logic                 sig_set,
    input logic                 sig_compare,
    input sig_key_t             sig_key,

    // Reads
    input  logic       [   MEM_W-1:0] rd_a_mem,
    output result_t                   rd_a,
    input  logic       [   MEM_W-1:0] rd_sig_mem,
    output sig_entry_t                rd_sig,
    input  logic       [   MEM_W-1:0] rd_b_mem,
    output outcome_e                  rd_b_outcome,
    output logic       [NUM_MEMS-1:0] sig_fail,

    // Microcode writes
    input logic ucode_write
);

  result_t table_q[NUM_MEMS];
  sig_entry_t sig_q[NUM_MEMS];

  // Take every write through a register, so that a late decision in the dispatcher reaches one
  // port register rather than every entry
  logic wr_en_q;
  logic [MEM_W-1:0] wr_mem_q;
  outcome_e wr_outcome_q;
  logic wr_overflow_q;
  logic [JOB_FAILS_W-1:0] wr_fails_q;
  logic clr_en_q;
  logic [GROUP_W-1:0] clr_group_q;
  logic [COLLARS_PER_GROUP-1:0] clr_mask_q;
  outcome_e clr_outcome_q;
  logic sig_en_q;
  logic [MEM_W-1:0] sig_mem_q;
  logic sig_set_q;
  logic sig_compare_q;
  sig_key_t sig_key_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_en_q  <= 1'b0;
      clr_en_q <= 1'b0;
      sig_en_q <= 1'b0;
    end else begin
      wr_en_q  <= wr_en;
      clr_en_q <= clr_en;
      sig_en_q <= sig_en;
    end
    wr_mem_q      <= wr_mem;
    wr_outcome_q  <= wr_outcome;
    wr_overflow_q <= wr_overflow;
    wr_fails_q    <= wr_fails;
    clr_group_q   <= clr_group;
    clr_mask_q    <= clr_mask;
    clr_outcome_q <= clr_outcome;
    sig_mem_q     <= sig_mem;
    sig_set_q     <= sig_set;
    sig_compare_q <= sig_compare;
    sig_key_q     <= sig_key;
  end

  // Take the microcode write through a register, so that the APB write path ends at one flop
  logic ucode_write_q;

  always_ff @(posedge clk) begin
    if (!rst_n) ucode_write_q <= 1'b0;
    else ucode_write_q <= ucode_write;
  end

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    localparam int unsigned GROUP = m / COLLARS_PER_GROUP;
    localparam int unsigned COLLAR = m % COLLARS_PER_GROUP;

    logic single;
    logic cleared;
    logic flagged;
    logic covered;
    logic code_stale;
    logic code_stale_user;

    assign single  = wr_en_q && (wr_mem_q == MEM_W'(m));
    assign cleared = clr_en_q && (clr_group_q == GROUP_W'(GROUP)) && clr_mask_q[COLLAR];
    assign flagged = sig_en_q && (sig_mem_q == MEM_W'(m));
    assign covered = sig_covered(sig_q[m].key, sig_key_q) && !code_stale_user;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        table_q[m] <= '{fails: '0, overflow: 1'b0, outcome: MO_NONE};
      end else if (single) begin
        table_q[m] <= '{fails: wr_fails_q, overflow: wr_overflow_q, outcome: wr_outcome_q};
      end else if (cleared) begin
        table_q[m] <= '{fails: '0, overflow: 1'b0, outcome: clr_outcome_q};
      end
    end

    // Keep the failing setting when the flag clears, so that the register still shows it
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sig_q[m] <= '0;
      end else if (flagged) begin
        if (sig_set_q) sig_q[m] <= '{fail: 1'b1, key: sig_key_q};
        else if (!sig_compare_q || covered) sig_q[m].fail <= 1'b0;
      end
    end

    // Mark the failing setting's code stale at a microcode write, until a failing signature job
    // sets the flag again. A job that finds the flag set replaces the setting but keeps the
    // mark. A stale setting of alg 3 is never covered.
    always_ff @(posedge clk) begin
      if (!rst_n) code_stale <= 1'b0;
      else if (ucode_write_q) code_stale <= 1'b1;
      else if (flagged && sig_set_q && !sig_q[m].fail) code_stale <= 1'b0;
    end

    assign code_stale_user = code_stale && (sig_q[m].key.alg == ALG_USER);

    assign sig_fail[m] = sig_q[m].fail;
  end

  assign rd_a = table_q[rd_a_mem];
  assign rd_sig = sig_q[rd_sig_mem];
  assign rd_b_outcome = table_q[rd_b_mem].outcome;

endmodule
