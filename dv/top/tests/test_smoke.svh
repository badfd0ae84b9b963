// Identification, registers and a first RUN

task automatic test_smoke();
  logic [31:0] code;
  logic [63:0] out;
  cmd_rec cmd;

  tb_note("smoke: identification");
  env.apb.expect_read(REG_ID, ID_VALUE);
  env.apb.expect_read(REG_BUILD, {4'(SPARE_COLS), 4'(SPARE_ROWS), 8'(MAX_WIDTH),
                                  8'(COLLARS_PER_GROUP), 8'(NUM_GROUPS)});
  env.jtag.read_idcode(code);
  if (code !== IDCODE_VALUE) tb_error($sformatf("IDCODE 0x%08h", code));

  tb_note("smoke: BYPASS and an unused instruction");
  env.jtag.scan(IR_BYPASS, 8, 64'hA5, out);
  if (out[7:0] !== 8'h4A) tb_error($sformatf("BYPASS shifted 0x%02h for 0xA5", out[7:0]));
  env.jtag.scan(4'h3, 8, 64'h5A, out);
  if (out[7:0] !== 8'hB4) tb_error($sformatf("instruction 0x3 shifted 0x%02h for 0x5A", out[7:0]));

  tb_note("smoke: STATUS through APB and JTAG");
  expect_idle_status("status register after reset");
  env.collector_on = 1;
  env.issue(op_word(OP_STATUS), cmd);
  env.drain(2000, "STATUS");
  env.issue(op_word(OP_STATUS), cmd, 1);
  env.drain(2000, "STATUS through JTAG");

  tb_note("smoke: SIGNATURE and RUN mem=5, two backgrounds, then DIAG");
  traffic(10);
  env.signed_run_and_check(run_mem(5, 0, 0, 'b11));
  env.diag_and_check(5);

  tb_note("smoke: RUN mem=9 through JTAG, results read through JTAG");
  env.use_reader(READ_JTAG);
  env.run_and_check(run_mem(9, 0, 0, 'b1), 100_000, 1);
  env.use_reader(READ_APB);
  traffic(0);
  wait_cycles(20);
  expect_idle_status("status register at the end");
  finish("smoke");
endtask

task automatic test_registers();
  bit error;
  cmd_rec cmd;
  logic [11:0] unmapped[$];
  logic [11:0] read_only[$];
  logic [11:0] writable[$];
  logic [31:0] masks[$];
  logic [31:0] watchdog_settings[$] = '{32'd0, 32'd1, 32'd63, 32'h0100_0000, 32'hFF00_003F, 32'd64};

  tb_note("registers: reset values");
  env.apb.expect_read(REG_STATUS, 32'h0008_0000);
  env.apb.expect_read(REG_IRQ_STATUS, 32'h0);
  env.apb.expect_read(REG_IRQ_ENABLE, 32'h0);
  env.apb.expect_read(REG_BUDGET, 32'd24, 0, 32'hFF);
  env.apb.expect_read(REG_PAUSE, 32'd2_000_000, 0, 32'hFF_FFFF);
  env.apb.expect_read(REG_WATCHDOG, 32'd65535, 0, 32'hFF_FFFF);
  env.apb.expect_read(REG_FUSE_PROG, 32'd2665, 0, 32'hFFFF);
  env.apb.expect_read(REG_FUSE_SENSE, 32'd54, 0, 32'hFFFF);
  env.apb.expect_read(REG_FUSE_RETRY, 32'h33, 0, 32'hFF);
  env.apb.expect_read(REG_FAULT, 32'h0);
  env.check_fuse_status("FUSE_STATUS after the power-up load");
  for (int w = 0; w < NUM_MEMS / 8; w++)
    env.apb.expect_read(REG_WEIGHT_BASE + 12'(4 * w), env.weight_word(w));
  for (int m = 0; m < NUM_MEMS; m++) env.apb.expect_read(REG_RESULT_BASE + 12'(4 * m), 32'h0);
  for (int e = 0; e < UCODE_DEPTH; e++) env.apb.expect_read(REG_UCODE_BASE + 12'(4 * e), 32'h0);
  for (int m = 0; m < NUM_MEMS; m++) env.apb.expect_read(REG_SIG_BASE + 12'(4 * m), 32'h0);

  tb_note("registers: empty result FIFO");
  env.apb.expect_read(REG_RES_LO, 32'h0, 1);
  env.apb.expect_read(REG_RES_HI, 32'h0, 1);

  tb_note("registers: unmapped addresses and read-only registers");
  unmapped = '{12'h044, 12'h0FC, 12'h100 + 12'(4 * (NUM_MEMS / 8)), 12'h200 + 12'(4 * NUM_MEMS),
               12'h480, REG_SIG_BASE + 12'(4 * NUM_MEMS), 12'h800, 12'hFFC};
  foreach (unmapped[i]) begin
    logic [11:0] addr = unmapped[i];
    env.apb.expect_read(addr, 32'h0, 1);
    env.apb.write(addr, 32'hFFFF_FFFF, error);
    if (!error) tb_error($sformatf("write to unmapped 0x%03h accepted", addr));
  end
  read_only = '{REG_ID, REG_BUILD, REG_RES_LO, REG_RES_HI, REG_STATUS, REG_RESULT_BASE,
               REG_FUSE_STATUS, REG_SIG_BASE, REG_SIG_BASE + 12'(4 * (NUM_MEMS - 1))};
  foreach (read_only[i]) begin
    logic [11:0] addr = read_only[i];
    env.apb.write(addr, 32'h1234_5678, error);
    if (!error) tb_error($sformatf("write to read-only 0x%03h accepted", addr));
  end
  env.apb.expect_read(REG_ID, ID_VALUE);
  env.apb.expect_read(REG_RESULT_BASE, 32'h0);

  tb_note("registers: partial strobes and zero weights are refused");
  env.apb.write(REG_BUDGET, 32'h11, error, 4'b0001);
  if (!error) tb_error("write with pstrb 0001 accepted");
  env.apb.expect_read(REG_BUDGET, 32'd24, 0, 32'hFF);
  env.apb.write(REG_WEIGHT_BASE, 32'h1111_1101, error);
  if (!error) tb_error("weight write with a zero field accepted");
  env.apb.expect_read(REG_WEIGHT_BASE, env.weight_word(0));

  tb_note("registers: read and write back");
  env.apb.write_ok(REG_CMD_LO, 32'hDEAD_BEEF);
  env.apb.expect_read(REG_CMD_LO, 32'hDEAD_BEEF);
  env.apb.write_ok(REG_CMD_LO, 32'h0);
  writable = '{REG_BUDGET, REG_PAUSE, REG_WATCHDOG, REG_FUSE_PROG, REG_FUSE_SENSE, REG_FUSE_RETRY};
  masks = '{32'hFF, 32'hFF_FFFF, 32'hFF_FFFF, 32'hFFFF, 32'hFFFF, 32'hF};
  foreach (writable[i]) begin
    logic [11:0] addr = writable[i];
    logic [31:0] mask = masks[i];
    logic [31:0] value;
    env.apb.read_ok(addr, value);
    env.apb.write_ok(addr, 32'h5A5A_5A5A & mask);
    env.apb.expect_read(addr, 32'h5A5A_5A5A & mask, 0, mask);
    env.apb.write_ok(addr, value);
  end
  env.set_weight(3, 7);
  env.apb.expect_read(REG_WEIGHT_BASE, env.weight_word(0));
  env.set_weight(3, mem_default_weight(3));
  env.apb.write_ok(REG_UCODE_BASE + 12'd8, 32'h0002_A5A5 & 32'h3FFFF);
  env.apb.expect_read(REG_UCODE_BASE + 12'd8, 32'h8002_A5A5 & 32'h8003_FFFF);
  env.ucode[2] = 18'h2A5A5;
  env.ucode_written[2] = 1;

  tb_note("registers: interrupt status and enables");
  env.apb.write_ok(REG_IRQ_ENABLE, 32'h1F);
  env.apb.expect_read(REG_IRQ_ENABLE, 32'h1F, 0, 32'h1F);
  if (irq !== 1'b0) tb_error("irq high with no cause");
  env.collector_on = 0;
  env.issue(config_word(REG_PAUSE, 32'd100), cmd);
  wait_cycles(200);
  env.apb.expect_read(REG_IRQ_STATUS, 32'h3, 0, 32'h1F);
  if (irq !== 1'b1) tb_error("irq low with result available and completion written");
  env.drain(1000, "CONFIG");
  env.apb.expect_read(REG_IRQ_STATUS, 32'h2, 0, 32'h1F);
  env.apb.write_ok(REG_IRQ_STATUS, 32'h2);
  env.apb.expect_read(REG_IRQ_STATUS, 32'h0, 0, 32'h1F);
  @(posedge clk);
  if (irq !== 1'b0) tb_error("irq high after the sticky bit was cleared");
  env.apb.expect_read(REG_PAUSE, 32'd100, 0, 32'hFF_FFFF);

  tb_note("registers: CONFIG writes every kind of configuration register");
  command_expect(config_word(REG_BUDGET, 32'd20));
  env.apb.expect_read(REG_BUDGET, 32'd20, 0, 32'hFF);
  command_expect(config_word(REG_WEIGHT_BASE + 4, 32'h2222_2222));
  env.apb.expect_read(REG_WEIGHT_BASE + 4, 32'h2222_2222);
  command_expect(config_word(REG_UCODE_BASE + 12'd12, 32'h0000_0302));
  env.apb.expect_read(REG_UCODE_BASE + 12'd12, 32'h8000_0302, 0, 32'h8003_FFFF);
  command_expect(config_word(REG_WATCHDOG, 32'd5000));
  env.apb.expect_read(REG_WATCHDOG, 32'd5000, 0, 32'hFF_FFFF);

  tb_note("registers: APB write racing a CONFIG command on BUDGET");
  begin
    bit apb_won = 0;
    for (int delay = 0; delay < 40; delay++) begin
      logic [31:0] final_value;
      env.issue(config_word(REG_BUDGET, 32'd30), cmd);
      wait_cycles(delay);
      env.apb.write_ok(REG_BUDGET, 32'd31);
      env.drain(1000, "CONFIG race");
      env.apb.read_ok(REG_BUDGET, final_value);
      if (final_value[7:0] == 8'd31) apb_won = 1;
      else if (final_value[7:0] == 8'd30) begin
        if (apb_won) tb_error($sformatf("CONFIG overwrote an APB write issued %0d cycles later", delay));
      end else tb_error($sformatf("BUDGET %0d after the race", final_value[7:0]));
      env.budget_reg = final_value[7:0];
    end
  end
  env.set_budget(24);

  tb_note("registers: WATCHDOG settings below 64 are refused and keep the register");
  env.write_watchdog(32'd1000);
  env.apb.expect_read(REG_WATCHDOG, 32'd1000, 0, 32'hFF_FFFF);
  foreach (watchdog_settings[i]) begin
    env.write_watchdog(watchdog_settings[i]);
    env.apb.expect_read(REG_WATCHDOG, 32'(env.watchdog_reg), 0, 32'hFF_FFFF);
  end
  if (env.watchdog_reg != 64) tb_error($sformatf("WATCHDOG shadow %0d, expected 64", env.watchdog_reg));

  tb_note("registers: RUNs under WATCHDOG 64 with traffic at 60 percent");
  traffic(60);
  env.run_and_check(run_mem(5, 1, 0, 'b1, 0, 200));
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b1));
  traffic(0);
  env.apb.expect_read(REG_FAULT, 32'h0);

  tb_note("registers: WATCHDOG at 65535 and at 64 with bits 31:24 set");
  env.write_watchdog(32'd65535);
  env.apb.expect_read(REG_WATCHDOG, 32'd65535, 0, 32'hFF_FFFF);
  env.write_watchdog(32'h0100_0040);
  env.apb.expect_read(REG_WATCHDOG, 32'd64, 0, 32'hFF_FFFF);
  env.write_watchdog(32'd65535);
  env.apb.expect_read(REG_WATCHDOG, 32'd65535, 0, 32'hFF_FFFF);
  finish("registers");
endtask
