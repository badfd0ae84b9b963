// Host testbench

module tb_host;

  import nmb_cfg::*;
  import nmb_pkg::*;
  import tb_host_pkg::*;

  logic clk;
  logic cmd_no_before;
  logic res_no_before;
  logic [31:0] cfg_mem[int];
  host_env env;

  tb_host_if pins (.clk(clk));
  nmb_cmd_if sched_if ();
  nmb_reg_if regs_if ();

  nmb_host u_dut (
      .clk         (clk),
      .rst_n       (pins.rst_n),
      .psel        (pins.psel),
      .penable     (pins.penable),
      .pwrite      (pins.pwrite),
      .paddr       (pins.paddr),
      .pwdata      (pins.pwdata),
      .pstrb       (pins.pstrb),
      .prdata      (pins.prdata),
      .pready      (pins.pready),
      .pslverr     (pins.pslverr),
      .tck         (pins.tck),
      .trst_n      (pins.trst_n),
      .tms         (pins.tms),
      .tdi         (pins.tdi),
      .tdo         (pins.tdo),
      .tdo_en      (pins.tdo_en),
      .irq         (pins.irq),
      .fault       (pins.fault),
      .fault_code  (pins.fault_code),
      .repair_ready(pins.repair_ready),
      .repair_error(pins.repair_error),
      .sched       (sched_if),
      .regs        (regs_if)
  );

  // Clock, cycle count and time-out
  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  initial pins.cycle = 0;
  always @(posedge clk) pins.cycle <= pins.cycle + 1;

  initial begin
    longint limit;
    if (!$value$plusargs("TIMEOUT=%d", limit)) limit = TIMEOUT_CYCLES;
    wait (pins.cycle >= limit);
    $fatal(1, "FAIL tb_host: time-out after %0d cycles", limit);
  end

  // Scheduler stand-in: pops and pushes at the rates the test sets. It also
  // counts crossing events inside the host, only to show that the tests
  // reached them.
  always @(posedge clk) begin
    cmd_no_before <= u_dut.u_cdc.answers.cmd_no;
    res_no_before <= u_dut.u_cdc.answers.res_no;
    if (pins.rst_n) begin
      if (sched_if.cmd_valid && sched_if.cmd_ready) env.on_pop(sched_if.cmd, sched_if.cmd_killed);
      if (sched_if.abort) env.abort_pulses++;
      if (sched_if.status_req) env.status_pulses++;
      if (sched_if.res_valid && sched_if.res_ready) begin
        env.on_record(sched_if.res);
        env.res_budget--;
      end
      if (u_dut.jtag_cmd_valid && u_dut.apb_cmd_write) env.collisions++;
      if (u_dut.jtag_res_give) begin
        if (u_dut.fifo_filled) env.records_taken++;
        else env.fetches_empty++;
      end
      if (u_dut.u_cdc.answers.cmd_no && !cmd_no_before) env.stale_cmd++;
      if (u_dut.u_cdc.answers.res_no && !res_no_before) env.stale_res++;
    end

    sched_if.cmd_ready <= pins.rst_n && $urandom_range(99) < env.pop_percent;
    if (!pins.rst_n) begin
      sched_if.res_valid <= 1'b0;
    end else if (!sched_if.res_valid || sched_if.res_ready) begin
      if (env.res_budget > 0 && $urandom_range(99) < env.res_percent) begin
        sched_if.res_valid <= 1'b1;
        sched_if.res <= rec_word(
            env.rec_next_seq,
            env.res_force_kind == 1 || (env.res_force_kind == 0 && $urandom_range(
                3) != 0)
        );
        env.rec_next_seq++;
      end else begin
        sched_if.res_valid <= 1'b0;
      end
    end
  end

  // Configuration register stand-in, which takes the address and data in the setup cycle
  logic [PADDR_W-1:0] cfg_addr;
  logic [31:0] cfg_data;

  always @(posedge clk) begin
    if (regs_if.setup) begin
      cfg_addr <= regs_if.setup_addr;
      cfg_data <= regs_if.setup_data;
    end
  end

  assign regs_if.wr_error = regs_if.wr_valid && !cfg_writable(cfg_addr, cfg_data);

  always @(posedge clk) begin
    if (pins.rst_n && regs_if.wr_valid) begin
      env.cfg_writes++;
      if (!regs_if.wr_error) cfg_mem[int'(cfg_addr)] = cfg_data;
    end
    if (pins.rst_n && regs_if.rd_valid) begin
      env.cfg_reads++;
      regs_if.rd_error <= !cfg_readable(cfg_addr);
      regs_if.rd_data <= cfg_readable(
          cfg_addr
      ) ? (cfg_mem.exists(
          int'(cfg_addr)
      ) ? cfg_mem[int'(cfg_addr)] : 32'h0) : 32'h0;
    end else begin
      regs_if.rd_error <= 1'($urandom);
      regs_if.rd_data  <= $urandom;
    end
  end

  // Start with rst_n low and tck stopped, and run every test
  initial begin
    pins.rst_n = 1'b0;
    pins.trst_n = 1'b1;
    pins.tck = 1'b0;
    pins.tms = 1'b1;
    pins.tdi = 1'b0;
    pins.psel = 1'b0;
    pins.penable = 1'b0;
    pins.pwrite = 1'b0;
    pins.paddr = '0;
    pins.pwdata = '0;
    pins.pstrb = '0;
    pins.fault = 1'b0;
    pins.fault_code = 4'h0;
    pins.repair_ready = 1'b1;
    pins.repair_error = 1'b0;
    sched_if.cmd_ready = 1'b0;
    sched_if.res_valid = 1'b0;
    sched_if.res = '0;
    sched_if.status = '0;
    env = new(pins, sched_if, regs_if);
    env.run();
  end

endmodule
