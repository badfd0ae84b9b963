// JTAG pins of the top-level testbench

interface tb_jtag_if;
  logic tck;
  logic trst_n;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;
endinterface
