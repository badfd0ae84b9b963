// Gate-level tests

`include "test_common.svh"
`include "test_smoke.svh"

// Give the model no view of the scheduler's ports, which the netlist does not keep
function automatic void link_monitor();
endfunction

function automatic void mix_monitor();
endfunction

// Leave out the checkers, which bind to RTL that the netlist does not keep
function automatic void check_excuses_cleared();
endfunction

// Every control output of the top level must be known from the first edge
// after the power-on reset, although the netlist starts from unknown values
longint unsigned known_cycles = 0;

always @(posedge clk) begin
  string unknown;
  if (rst_n === 1'b1 && por_n === 1'b1) begin
    known_cycles++;
    unknown = "";
    if ($isunknown(apb.pready)) unknown = {unknown, " pready"};
    if ($isunknown(apb.pslverr)) unknown = {unknown, " pslverr"};
    if ($isunknown({irq, fault, fault_code})) unknown = {unknown, $sformatf(" irq=%b fault=%b fault_code=%b", irq, fault, fault_code)};
    if ($isunknown({repair_ready, repair_error})) unknown = {unknown, " repair"};
    if ($isunknown({fuse_prog, fuse_sense})) unknown = {unknown, " fuse"};
    if ($isunknown(func_busy)) unknown = {unknown, $sformatf(" func_busy=%b", func_busy)};
    if ($isunknown(mem_ce)) unknown = {unknown, $sformatf(" mem_ce=%b", mem_ce)};
    if ($isunknown(mem_we)) unknown = {unknown, $sformatf(" mem_we=%b", mem_we)};
    if ($isunknown({rep_row_en, rep_col_en})) unknown = {unknown, " rep_row_en/rep_col_en"};
    if (jtag.trst_n === 1'b1 && $isunknown(jtag.tdo_en)) unknown = {unknown, " tdo_en"};
    if (unknown != "")
      tb_error($sformatf("unknown control outputs %0d cycles after reset:%s", known_cycles,
                         unknown));
  end
end

// Leave reset from unknown values and idle
task automatic test_reset_known();
  tb_note("reset_known: idle after the power-on reset");
  wait_cycles(2000);
  expect_idle_status("status register after reset");
  tb_note($sformatf("reset_known: control outputs known for %0d cycles", known_cycles));
  finish("reset_known");
endtask

task automatic run_test(string name);
  case (name)
    "smoke":       test_smoke();
    "reset_known": test_reset_known();
    default: begin
      tb_error($sformatf("no gate-level test %s", name));
      finish(name);
    end
  endcase
endtask
