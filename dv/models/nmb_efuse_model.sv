// eFuse array model

module nmb_efuse_model
  import nmb_pkg::*;
  import nmb_fault_pkg::*;
#(
    parameter longint unsigned SEED = 1
) (
    input  logic                       clk,
    input  logic [        FUSE_AW-1:0] fuse_addr,
    input  logic [$clog2(FUSE_DW)-1:0] fuse_bit,
    input  logic                       fuse_prog,
    input  logic                       fuse_sense,
    output logic [        FUSE_DW-1:0] fuse_rdata
);

  efuse_store store = new("", SEED);

  int unsigned prog_count = 0;
  int unsigned sense_count = 0;
  logic [FUSE_AW-1:0] op_addr;
  logic [$clog2(FUSE_DW)-1:0] op_bit;
  logic [FUSE_DW-1:0] held;
  bit held_valid = 1'b0;
  bit verify_due = 1'b0;
  logic [FUSE_AW-1:0] verify_addr;

  initial begin
    store.name = $sformatf("%m");
    if (efuse_registry != null) $error("%m: a second eFuse model registered");
    efuse_registry = store;
  end

  // Sensed data is driven only in the last cycle of the sense pulse
`ifdef VERILATOR
  assign fuse_rdata = (fuse_sense === 1'b1 && held_valid) ? held : FUSE_DW'($urandom);
`else
  assign fuse_rdata = (fuse_sense === 1'b1 && held_valid) ? held : 'x;
`endif

  always @(posedge clk) begin
    if (!store.allowed) verify_due = 1'b0;

    // Ignore the outputs until the testbench arms the model after reset,
    // because they are random before the first reset edge
    if (!store.armed) begin
      prog_count  = 0;
      sense_count = 0;
      verify_due  = 1'b0;
      held_valid <= 1'b0;
    end else begin
      if ($isunknown({fuse_prog, fuse_sense}))
        store.flag("fuse_prog or fuse_sense unknown");
      else if (fuse_prog && fuse_sense) store.flag("fuse_prog and fuse_sense high together");
      if ((fuse_prog === 1'b1 || fuse_sense === 1'b1) && !store.allowed)
        store.flag($sformatf("fuse access to word %0d with no fuse operation running", fuse_addr));
    end

    // Program pulse
    if (store.armed && fuse_prog === 1'b1) begin
      if (prog_count == 0) begin
        op_addr = fuse_addr;
        op_bit  = fuse_bit;
        if (verify_due)
          store.flag($sformatf("pulse on word %0d before the previous pulse on word %0d was verified",
                               fuse_addr, verify_addr));
      end else if (fuse_addr !== op_addr || fuse_bit !== op_bit) begin
        store.flag($sformatf("address or bit changed during a pulse on word %0d bit %0d", op_addr,
                             op_bit));
      end
      prog_count++;
    end else if (prog_count > 0) begin
      if (prog_count < store.prog_cycles)
        store.flag($sformatf("pulse on word %0d bit %0d lasted %0d cycles, expected %0d (not programmed)",
                             op_addr, op_bit, prog_count, store.prog_cycles));
      else if (prog_count > store.prog_cycles)
        store.flag($sformatf("pulse on word %0d bit %0d lasted %0d cycles, expected %0d", op_addr,
                             op_bit, prog_count, store.prog_cycles));
      if (prog_count >= store.prog_cycles) store.program_bit(int'(op_addr), int'(op_bit));
      verify_due  = 1'b1;
      verify_addr = op_addr;
      prog_count  = 0;
    end

    // Sense pulse
    if (store.armed && fuse_sense === 1'b1) begin
      if (sense_count == 0) begin
        op_addr = fuse_addr;
        if (store.sense_cycles < 2) store.flag("sense time below two cycles is not modelled");
        if (verify_due && fuse_addr === verify_addr) verify_due = 1'b0;
      end else if (fuse_addr !== op_addr) begin
        store.flag($sformatf("address changed during a sense of word %0d", op_addr));
      end
      sense_count++;
      if (sense_count == store.sense_cycles - 1) begin
        held       <= store.sense(int'(op_addr));
        held_valid <= 1'b1;
      end
    end else if (sense_count > 0) begin
      if (sense_count != store.sense_cycles)
        store.flag($sformatf("sense of word %0d lasted %0d cycles, expected %0d", op_addr,
                             sense_count, store.sense_cycles));
      sense_count = 0;
      held_valid <= 1'b0;
    end
  end

endmodule
