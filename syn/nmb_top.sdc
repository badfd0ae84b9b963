# Neapolis-MBIST constraints

set clk_period 1876
set tck_period 20000

# Select ports of one direction, so that a unit whose port shares a top-level
# name but not its direction keeps the default budget
proc nmb_inputs {patterns} {
  return [get_ports -quiet -filter "direction == input" $patterns]
}

proc nmb_outputs {patterns} {
  return [get_ports -quiet -filter "direction == output" $patterns]
}

# Create the clocks
create_clock -name clk -period $clk_period [get_ports clk]
set has_tck [expr {[llength [get_ports -quiet tck]] > 0}]
if {$has_tck} {
  create_clock -name tck -period $tck_period [get_ports tck]
}

# Leave room for clock jitter
set_clock_uncertainty -setup 40 [get_clocks clk]

# Bound every path between clk and tck to one clk period. The receiving side
# uses the held data at least two clk periods after the edge that launched
# them, once the request has passed its synchronizer. The bound runs from clock
# to clock so that it covers the paths to ports too, and it leaves out clock
# latency, because the two clock trees have no phase relation.
if {$has_tck} {
  set_max_delay $clk_period -ignore_clock_latency \
    -from [get_clocks clk] -to [get_clocks tck]
  set_max_delay $clk_period -ignore_clock_latency \
    -from [get_clocks tck] -to [get_clocks clk]
}

# Leave hold between the clocks untimed. A crossing path ends either at the
# first flop of a synchronizer, which may sample a change at any time, or at a
# flop that loads the held data only after the request has passed the
# synchronizer, and the data stay until the answer has come back.
if {$has_tck} {
  set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
  set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]
}

# Budget every data port by default. A unit synthesized alone sees flops of its
# neighbours at every port, and the wire between them gets a fifth of the
# period on each side.
set data_inputs [all_inputs]
foreach port [get_ports -quiet {clk tck rst_n por_n trst_n tms tdi}] {
  set data_inputs [delete_from_list $data_inputs $port]
}
set data_outputs [all_outputs]
foreach port [get_ports -quiet {tdo tdo_en}] {
  set data_outputs [delete_from_list $data_outputs $port]
}
set_input_delay -clock clk -max 375 $data_inputs
set_input_delay -clock clk -min 40 $data_inputs
set_output_delay -clock clk -max 375 $data_outputs
set_output_delay -clock clk -min -20 $data_outputs

# Budget the APB ports
set apb_inputs [nmb_inputs {psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set apb_outputs [nmb_outputs {prdata* pready pslverr}]
set_input_delay -clock clk -max 560 $apb_inputs
set_input_delay -clock clk -min 40 $apb_inputs
set_output_delay -clock clk -max 560 $apb_outputs
set_output_delay -clock clk -min -20 $apb_outputs

# Budget the SoC signals and the eFuse array
set soc_outputs [nmb_outputs {irq fault fault_code* repair_ready repair_error}]
set fuse_outputs [nmb_outputs {fuse_addr* fuse_bit* fuse_prog* fuse_sense*}]
set fuse_inputs [nmb_inputs {fuse_rdata*}]
set_output_delay -clock clk -max 560 [concat $soc_outputs $fuse_outputs]
set_output_delay -clock clk -min -20 [concat $soc_outputs $fuse_outputs]
set_input_delay -clock clk -max 560 $fuse_inputs
set_input_delay -clock clk -min 40 $fuse_inputs

# Budget the JTAG ports. The tester launches tms and tdi and samples tdo at the
# rising edge of tck, and tdo leaves on the falling edge.
if {$has_tck} {
  set jtag_inputs [nmb_inputs {tms tdi}]
  set jtag_outputs [nmb_outputs {tdo tdo_en}]
  set_input_delay -clock tck -max 6000 $jtag_inputs
  set_input_delay -clock tck -min 500 $jtag_inputs
  set_output_delay -clock tck -max 6000 $jtag_outputs
  set_output_delay -clock tck -min -500 $jtag_outputs
}

# Budget the functional ports. A functional access crosses the collar's
# multiplexer to the memory with no register, so the master's budget and the
# memory's together stay near half the period.
set func_inputs [nmb_inputs {func_req* func_we* func_addr* func_wdata*}]
set_input_delay -clock clk -max 560 $func_inputs
set_input_delay -clock clk -min 40 $func_inputs
set_output_delay -clock clk -max 560 [nmb_outputs {func_busy*}]
set_output_delay -clock clk -min -20 [nmb_outputs {func_busy*}]

# Budget the memory and repair ports. Read data arrive after the memory's
# access time. They reach the collar's compare flops and also leave as
# func_rdata with no register, so that output keeps what the functional master
# has left after the memory.
set mem_outputs [nmb_outputs {mem_ce* mem_we* mem_addr* mem_wdata*}]
set mem_inputs [nmb_inputs {mem_rdata*}]
set rep_outputs [nmb_outputs {rep_row_en* rep_row_addr* rep_col_en* rep_col_bit*}]
set_output_delay -clock clk -max 470 [concat $mem_outputs $rep_outputs]
set_output_delay -clock clk -min -50 [concat $mem_outputs $rep_outputs]
set_input_delay -clock clk -max 750 $mem_inputs
set_input_delay -clock clk -min 100 $mem_inputs
set_output_delay -clock clk -max 750 [nmb_outputs {func_rdata*}]
set_output_delay -clock clk -min -20 [nmb_outputs {func_rdata*}]

# Budget the resets like the other signals of their clock, since they leave
# synchronizers in the SoC. A unit alone takes rst_n and por_n from leaf flops
# of the reset tree, and the same budget covers them.
set clk_resets [nmb_inputs {rst_n por_n}]
set_input_delay -clock clk -max 560 $clk_resets
set_input_delay -clock clk -min 40 $clk_resets
if {$has_tck} {
  set_input_delay -clock tck -max 6000 [nmb_inputs {trst_n}]
  set_input_delay -clock tck -min 500 [nmb_inputs {trst_n}]
}

# Untime the reset ports of a unit alone and derate the cells before
# placement. Synthesis sets before_placement. In a unit alone the synchronous
# resets reach every control flop from the ports but stay unbuffered until
# placement, so synthesis times data pins only and the layout times the reset
# nets once it has buffered them. In the whole design, the only one with both
# tck and por_n, rst_n and por_n feed only the root flops of the reset tree,
# whose nets run from flop to flop, so they stay timed. trst_n reaches the
# TAP straight from its port in both. Cell delays are taken 5% slow to leave
# room for what placement and routing lose.
if {[info exists before_placement] && $before_placement} {
  set whole_design [expr {$has_tck && [llength [get_ports -quiet por_n]] > 0}]
  if {$whole_design} {
    set reset_ports [nmb_inputs {trst_n}]
  } else {
    set reset_ports [nmb_inputs {rst_n por_n trst_n}]
  }
  if {[llength $reset_ports] > 0} {
    set_false_path -from $reset_ports
  }
  set_timing_derate -late 1.05
}
