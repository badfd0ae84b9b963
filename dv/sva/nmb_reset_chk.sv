// Reset tree checks

module nmb_reset_chk
  import nmb_cfg::*;
  import nmb_pkg::*;
#(
    parameter int unsigned RESET_LEAVES = 1,
    parameter int unsigned POR_LEAVES   = 1
) (
    input logic clk,

    // Ports
    input logic rst_n,
    input logic por_n,

    // Resets as the units take them
    input logic [RESET_LEAVES-1:0] unit_rst_n,
    input logic [  POR_LEAVES-1:0] unit_por_n
);

  logic port_rst_n;

  assign port_rst_n = rst_n && por_n;

  // Every unit takes the port resets RESET_DELAY cycles late
  a_reset_delay :
  assert property (@(posedge clk)
      ##RESET_DELAY unit_rst_n == {RESET_LEAVES{$past(port_rst_n, RESET_DELAY)}})
  else $error("unit resets %b, ports rst_n && por_n %b %0d cycles ago", unit_rst_n,
              $past(port_rst_n, RESET_DELAY), RESET_DELAY);

  a_por_delay :
  assert property (@(posedge clk)
      ##RESET_DELAY unit_por_n == {POR_LEAVES{$past(por_n, RESET_DELAY)}})
  else $error("unit por_n %b, port por_n %b %0d cycles ago", unit_por_n,
              $past(por_n, RESET_DELAY), RESET_DELAY);

  // Every unit enters and leaves reset in the same cycle
  a_leaves_agree :
  assert property (@(posedge clk)
      ##RESET_DELAY (unit_rst_n == '0) || (unit_rst_n == '1))
  else $error("unit resets disagree: %b", unit_rst_n);

  a_por_leaves_agree :
  assert property (@(posedge clk)
      ##RESET_DELAY ((unit_por_n == '0) || (unit_por_n == '1)) &&
      (!unit_rst_n[0] || (unit_por_n == '1)))
  else $error("unit por_n %b disagree or high under a reset of %b", unit_por_n, unit_rst_n);

endmodule

bind nmb_top nmb_reset_chk #(
    .RESET_LEAVES(6 + 5 * NUM_GROUPS + NUM_MEMS),
    .POR_LEAVES  (1 + NUM_MEMS)
) u_reset_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .por_n     (por_n),
    .unit_rst_n({
      u_host.rst_n,
      u_sched.rst_n,
      u_sched_shadow.rst_n,
      u_repair.rst_n,
      u_safe.rst_n,
      u_link.rst_n,
      stage_rst_n,
      node_rst_n,
      group_rst_n,
      march_rst_n,
      march_shadow_rst_n,
      collar_rst_n
    }),
    .unit_por_n({u_repair.por_n, collar_por_n})
);
