// User microcode store

module nmb_march_ucode
  import nmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Load port
    input logic      wr_valid,
    input ucode_wr_t wr,

    // Read port
    input  logic   [   UCODE_AW-1:0] rd_entry,
    output instr_t                   rd_instr,
    output logic   [UCODE_DEPTH-1:0] last_flags
);

  instr_t entries[UCODE_DEPTH];

  // Reset to zero so that no entry carries a last flag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < UCODE_DEPTH; i++) entries[i] <= '0;
    end else if (wr_valid) begin
      entries[wr.entry] <= wr.instr;
    end
  end

  assign rd_instr = entries[rd_entry];

  for (genvar i = 0; i < UCODE_DEPTH; i++) begin : g_last
    assign last_flags[i] = entries[i].last;
  end

endmodule
