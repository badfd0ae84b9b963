// Link testbench with retry timeouts shorter than the round trip

module nmb_link_short_tb;

  import nmb_link_pkg::*;

  nmb_link_tb #(
      .CENTRE_TIMEOUT(LAP / 2),
      .NODE_TIMEOUT  (LAP)
  ) u_tb ();

endmodule
