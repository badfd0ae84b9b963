// Top-level testbench

module tb_top;

  timeunit 1ns; timeprecision 1ps;

  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_fault_pkg::*;
  import tb_top_model_pkg::*;
  import tb_top_env_pkg::*;
  import nmb_ref_pkg::port_of;
  import nmb_ref_pkg::point_t;
  import nmb_ref_pkg::alloc_t;
  import nmb_ref_pkg::alloc_text;
  import nmb_ref_pkg::job_analysis;
  import nmb_ref_pkg::analyse_job;
  import nmb_ref_pkg::fuse_crc;
  import nmb_ref_pkg::fuse_walk;
  import nmb_ref_pkg::walk_segments;
  import nmb_ref_pkg::BYPASS_COUNT_LIMIT;

  localparam realtime ClkHalf = 0.938;

  // Clock and resets
  logic clk = 1'b0;
  logic rst_n;
  logic por_n;
  bit   clk_running = 1;

  always begin
    #(ClkHalf);
    if (clk_running) clk = ~clk;
  end

  // Reset tree of the clk domain. Every unit sees rst_n and por_n
  // RESET_DELAY edges late, so it is in reset at an edge where these
  // flops are low.
  localparam int unsigned RESET_DELAY = 2;
  logic [RESET_DELAY-1:0] unit_rst_tree = '0;
  logic [RESET_DELAY-1:0] unit_por_tree = '0;
  always @(posedge clk) begin
    unit_rst_tree <= {unit_rst_tree[RESET_DELAY-2:0], rst_n === 1'b1};
    unit_por_tree <= {unit_por_tree[RESET_DELAY-2:0], por_n === 1'b1};
  end
  wire unit_rst_n = unit_rst_tree[RESET_DELAY-1];
  wire unit_por_n = unit_por_tree[RESET_DELAY-1];
  wire units_in_reset = !(unit_rst_n && unit_por_n);

  // Bus agents
  tb_apb_if apb (.clk(clk));
  tb_jtag_if jtag ();

  // SoC and fuse signals
  logic irq;
  logic fault;
  logic [3:0] fault_code;
  logic repair_ready;
  logic repair_error;
  logic [FUSE_AW-1:0] fuse_addr;
  logic [$clog2(FUSE_DW)-1:0] fuse_bit;
  logic fuse_prog;
  logic fuse_sense;
  logic [FUSE_DW-1:0] fuse_rdata;

  // Memory side
  logic [NUM_MEMS-1:0] func_req;
  logic [NUM_MEMS-1:0] func_we;
  logic [NUM_MEMS-1:0][ADDR_W-1:0] func_addr;
  logic [NUM_MEMS-1:0][MAX_WIDTH-1:0] func_wdata;
  logic [NUM_MEMS-1:0][MAX_WIDTH-1:0] func_rdata;
  logic [NUM_MEMS-1:0] func_busy;
  logic [NUM_MEMS-1:0] mem_ce;
  logic [NUM_MEMS-1:0] mem_we;
  logic [NUM_MEMS-1:0][ADDR_W-1:0] mem_addr;
  logic [NUM_MEMS-1:0][MAX_WIDTH-1:0] mem_wdata;
  logic [NUM_MEMS-1:0][MAX_WIDTH-1:0] mem_rdata;
  logic [NUM_MEMS-1:0][SPARE_ROWS-1:0] rep_row_en;
  logic [NUM_MEMS-1:0][SPARE_ROWS-1:0][RADDR_W-1:0] rep_row_addr;
  logic [NUM_MEMS-1:0][SPARE_COLS-1:0] rep_col_en;
  logic [NUM_MEMS-1:0][SPARE_COLS-1:0][BIT_W-1:0] rep_col_bit;

  nmb_top dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .por_n       (por_n),
      .psel        (apb.psel),
      .penable     (apb.penable),
      .pwrite      (apb.pwrite),
      .paddr       (apb.paddr),
      .pwdata      (apb.pwdata),
      .pstrb       (apb.pstrb),
      .pprot       (apb.pprot),
      .prdata      (apb.prdata),
      .pready      (apb.pready),
      .pslverr     (apb.pslverr),
      .tck         (jtag.tck),
      .trst_n      (jtag.trst_n),
      .tms         (jtag.tms),
      .tdi         (jtag.tdi),
      .tdo         (jtag.tdo),
      .tdo_en      (jtag.tdo_en),
      .irq         (irq),
      .fault       (fault),
      .fault_code  (fault_code),
      .repair_ready(repair_ready),
      .repair_error(repair_error),
      .fuse_addr   (fuse_addr),
      .fuse_bit    (fuse_bit),
      .fuse_prog   (fuse_prog),
      .fuse_sense  (fuse_sense),
      .fuse_rdata  (fuse_rdata),
      .func_req    (func_req),
      .func_we     (func_we),
      .func_addr   (func_addr),
      .func_wdata  (func_wdata),
      .func_rdata  (func_rdata),
      .func_busy   (func_busy),
      .mem_ce      (mem_ce),
      .mem_we      (mem_we),
      .mem_addr    (mem_addr),
      .mem_wdata   (mem_wdata),
      .mem_rdata   (mem_rdata),
      .rep_row_en  (rep_row_en),
      .rep_row_addr(rep_row_addr),
      .rep_col_en  (rep_col_en),
      .rep_col_bit (rep_col_bit)
  );

  // One SRAM model per memory
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    nmb_sram_model #(
        .MEM     (m),
        .SCRAMBLE(!GEOM[m].compare)
    ) u_sram (
        .clk         (clk),
        .mem_ce      (mem_ce[m]),
        .mem_we      (mem_we[m]),
        .mem_addr    (mem_addr[m]),
        .mem_wdata   (mem_wdata[m]),
        .mem_rdata   (mem_rdata[m]),
        .rep_row_en  (rep_row_en[m]),
        .rep_row_addr(rep_row_addr[m]),
        .rep_col_en  (rep_col_en[m]),
        .rep_col_bit (rep_col_bit[m])
    );
  end

  // eFuse array
  nmb_efuse_model u_efuse (
      .clk       (clk),
      .fuse_addr (fuse_addr),
      .fuse_bit  (fuse_bit),
      .fuse_prog (fuse_prog),
      .fuse_sense(fuse_sense),
      .fuse_rdata(fuse_rdata)
  );

  tb_env env;

  // Monitors and functional masters, sampled just before each edge. The
  // repair ports go first, so that every memory access of this edge sees
  // them in the reference memories too.
  always @(posedge clk) begin
    repair_port_t ports[NUM_MEMS];
    cycle++;
    if (env != null) begin
      for (int m = 0; m < NUM_MEMS; m++)
        ports[m] = {rep_row_en[m], rep_row_addr[m], rep_col_en[m], rep_col_bit[m]};
      env.repair_tick(ports);
      for (int m = 0; m < NUM_MEMS; m++) begin
        env.agents[m].sample(!units_in_reset, func_busy[m], func_req[m], func_we[m], func_addr[m],
                             func_wdata[m], mem_ce[m], mem_we[m], mem_addr[m], mem_wdata[m],
                             mem_rdata[m], func_rdata[m]);
        func_req[m]   <= env.agents[m].req;
        func_we[m]    <= env.agents[m].we;
        func_addr[m]  <= ADDR_W'(env.agents[m].addr);
        func_wdata[m] <= env.agents[m].wdata;
      end
      env.power_tick();
      link_monitor();
      mix_monitor();
    end
  end

  // No APB transfer completes while the units are in reset
  always @(posedge clk) begin
    if (env != null && env.armed && units_in_reset && apb.pready !== 1'b0)
      tb_error("pready high while the clk domain is in reset");
  end

  // The model loses every command at the edge where the units enter reset.
  // After por_n the fuses are loaded again before repair_ready rises.
  always @(posedge units_in_reset) begin
    if (env != null && env.armed) begin
      env.lose_commands();
      if (!unit_por_n) env.por_entered();
    end
  end

  // SoC outputs from the second edge after the units leave reset
  int unsigned rst_high_edges = 0;
  longint unsigned settle_start = 0;
  longint unsigned load_start = 0;

  // Set by the safety tests while they expect a fault
  bit fault_allowed = 0;

  always @(posedge clk) begin
    rst_high_edges <= units_in_reset ? 0 : rst_high_edges + 1;
    if (env != null && env.armed && rst_high_edges >= 1 && !units_in_reset) begin
      if (fault !== 1'b0 && !fault_allowed) tb_error($sformatf("fault raised with code %0d", fault_code));
      if ($isunknown({irq, fault, repair_ready, repair_error, func_busy}))
        tb_error("unknown bits on irq, fault, repair or func_busy outputs");
      if (!env.repair_busy && !env.repair_settling &&
          (repair_ready !== 1'b1 || repair_error !== env.rep.load_failed))
        tb_error($sformatf("repair_ready %b repair_error %b, expected 1 and %0d", repair_ready,
                           repair_error, env.rep.load_failed));
    end
  end

  // rst_n alone keeps every repair: the image is rebuilt from the chain, with
  // no fuse access and no change at the repair ports. por_n alone clears
  // the repair ports and loads the fuses again.
  always @(posedge clk) begin
    if (env != null && env.armed) begin
      if (!unit_rst_n && unit_por_n && !env.repair_settling) begin
        env.repair_settling = 1;
        env.rep.rebuild();
        settle_start = cycle;
      end else if (env.repair_settling && !units_in_reset && rst_high_edges >= 2) begin
        if (repair_ready === 1'b1) begin
          env.repair_settling = 0;
          if (env.soft_cut) env.soft_cut_settled();
          env.check_all_ports("after rst_n");
        end else if (cycle - settle_start > 200_000) begin
          tb_error("repair_ready still low 200000 cycles after rst_n");
          env.repair_settling = 0;
        end
      end
      if (!unit_por_n) begin
        load_start = cycle;
      end else if (env.fuse_reloading && !units_in_reset && rst_high_edges >= 2) begin
        if (repair_ready === 1'b1) begin
          env.por_load_done();
          if (repair_error !== env.rep.load_failed)
            tb_error($sformatf("repair_error %b after por_n, expected %0d", repair_error,
                               env.rep.load_failed));
        end else if (cycle - load_start > 500_000) begin
          tb_error("repair_ready still low 500000 cycles after por_n");
          env.por_load_done();
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers for the tests
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Power-on reset of the whole subsystem. With tap_held the TAP and its pins
  // are left as they are, as for a TAP that powers up without trst_n.
  task automatic power_on(bit tap_held = 0);
    longint unsigned start;
    wait (efuse_registry != null);
    foreach (sram_registry[m]) sram_registry[m].quiet = 1;
    env.armed = 0;
    env.repair_busy = 1;
    efuse_registry.allowed = 1;
    efuse_registry.armed = 0;

    // Change the reset inputs after the edge, never at it, so that every flop
    // of the reset tree samples them alike
    rst_n <= 1'b0;
    por_n <= 1'b0;
    if (!tap_held) begin
      jtag.trst_n = 1'b0;
      jtag.tck = 1'b0;
      jtag.tms = 1'b1;
      jtag.tdi = 1'b0;
    end
    env.apb.idle();
    fork
      if (!tap_held) env.jtag.trst(4);
      wait_cycles(12);
    join
    @(posedge clk);
    rst_n <= 1'b1;
    por_n <= 1'b1;
    env.reset_shadows();
    efuse_registry.armed = 1;

    // The repair unit loads the fuses before any command runs
    repeat (2) @(posedge clk);
    start = cycle;
    while (repair_ready !== 1'b1 && cycle - start < 500_000) @(posedge clk);
    if (repair_ready !== 1'b1) tb_error("repair_ready still low 500000 cycles after por_n");
    env.power_up_load();
    @(posedge clk);
    env.check_all_ports("after por_n");
    if (repair_error !== env.rep.load_failed)
      tb_error($sformatf("repair_error %b after por_n, expected %0d", repair_error,
                         env.rep.load_failed));
    efuse_registry.allowed = 0;
    env.repair_busy = 0;
    env.repair_settling = 0;
    foreach (sram_registry[m]) begin
      sram_registry[m].quiet  = 0;
      sram_registry[m].errors = 0;
    end
    foreach (env.agents[m]) env.agents[m].sync_reference();
    env.armed = 1;
    if (!tap_held) env.jtag.tms_reset();
    tb_note("power-on reset done");
  endtask

  // rst_n alone for the given cycles. Returns at the last edge of the reset
  // that the units see, so that the next cycle is the first one after it.
  task automatic pulse_rst(int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    env.reset_shadows();
    rst_n <= 1'b1;
    repeat (RESET_DELAY) @(posedge clk);
  endtask

  // por_n alone for the given cycles, returning like pulse_rst. The
  // collars drop their repairs and saved words, and the fuses are loaded
  // again once the units leave reset.
  task automatic pulse_por(int unsigned cycles);
    @(posedge clk);
    por_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    env.reset_shadows();
    por_n <= 1'b1;
    repeat (RESET_DELAY) @(posedge clk);
  endtask

  // Check the end state and print the verdict
  task automatic finish(string name);
    int unsigned model_errors = 0;
    foreach (sram_registry[m]) model_errors += sram_registry[m].errors;
    model_errors += efuse_registry.errors;
    if (model_errors != 0) tb_error($sformatf("memory models flagged %0d errors", model_errors));
    if (env.cmd_q.size() != 0 || env.status_pending != 0)
      tb_error($sformatf("%0d commands still outstanding at the end", env.cmd_q.size()));
    check_excuses_cleared();
    begin
      longint unsigned ops = 0;
      longint unsigned reads = 0;
      longint unsigned func = 0;
      foreach (env.agents[m]) begin
        ops += env.agents[m].ops_checked;
        reads += env.agents[m].reads_checked;
        func += env.agents[m].func_reads + env.agents[m].func_writes;
      end
      $display("test %s: %0d test operations, %0d reads and %0d functional accesses checked", name,
               ops, reads, func);
    end
    $display("test %s: %0d APB transfers, %0d JTAG updates, %0d records, %0d cycles", name,
             env.apb.transfers, env.jtag.updates, env.records, cycle);
    if (error_count == 0) begin
      $display("PASS: %s", name);
      $finish;
    end else begin
      $display("FAIL: %s with %0d errors", name, error_count);
      $fatal(1, "test failed");
    end
  endtask

  // Tests
`include "tb_top_tests.svh"

  // Overall time limit
  longint unsigned timeout_cycles = 20_000_000;

  initial begin
    string name;
    $timeformat(-9, 3, " ns", 12);
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    void'($value$plusargs("timeout=%d", timeout_cycles));
    env = new(apb, jtag);
    jtag.trst_n = 1'b1;
    jtag.tck = 1'b0;
    jtag.tms = 1'b1;
    jtag.tdi = 1'b0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      func_req[m]   = 1'b0;
      func_we[m]    = 1'b0;
      func_addr[m]  = '0;
      func_wdata[m] = '0;
    end
    $display("test %s: %0d groups x %0d memories, seed check %0d", name, NUM_GROUPS,
             COLLARS_PER_GROUP, $urandom_range(999_999));
    // Hold the checkers off until the reset tree has carried por_n to every
    // unit, because the tree's own flops are unknown before the first edges
    $assertoff;
    fork
      begin
        repeat (RESET_DELAY + 1) @(posedge clk);
        $asserton;
      end
      env.collector();
      begin
        wait (cycle >= timeout_cycles);
        tb_error($sformatf("test %s did not finish in %0d cycles", name, timeout_cycles));
        $display("FAIL: %s timed out", name);
        $fatal(1, "time-out");
      end
      begin
        power_on();
        run_test(name);
        finish(name);
      end
    join_none
  end

endmodule
