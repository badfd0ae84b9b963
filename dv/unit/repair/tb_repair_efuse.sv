// eFuse array model of the repair testbench

module tb_repair_efuse
  import nmb_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic        [FUSE_AW-1:0] fuse_addr,
    input  logic        [        3:0] fuse_bit,
    input  logic                      fuse_prog,
    input  logic                      fuse_sense,
    output logic        [FUSE_DW-1:0] fuse_rdata,
    input  int unsigned               prog_time,
    input  int unsigned               sense_time
);

  // Contents survive every reset of the design
  logic [FUSE_DW-1:0] array[FUSE_WORDS];

  // Pulses a bit needs before it reads 1 (0: never), and senses that read it inverted (-1: all)
  int pulses_needed[FUSE_WORDS][FUSE_DW];
  int pulses_seen[FUSE_WORDS][FUSE_DW];
  int flips_left[FUSE_WORDS][FUSE_DW];

  // Bits that read inverted on every second sense, so two reads never agree
  bit alternate[FUSE_WORDS][FUSE_DW];
  bit alternate_phase[FUSE_WORDS][FUSE_DW];

  int unsigned prog_pulses;
  int unsigned senses;
  int unsigned errors;

  int unsigned prog_length;
  int unsigned sense_length;
  logic [FUSE_AW-1:0] pulse_addr;
  logic [3:0] pulse_bit;
  logic [FUSE_DW-1:0] sensed;

  initial begin
    for (int a = 0; a < FUSE_WORDS; a++) begin
      array[a] = '0;
      for (int b = 0; b < FUSE_DW; b++) begin
        pulses_needed[a][b] = 1;
        pulses_seen[a][b] = 0;
        flips_left[a][b] = 0;
        alternate[a][b] = 0;
        alternate_phase[a][b] = 0;
      end
    end
    prog_pulses = 0;
    senses = 0;
    errors = 0;
    prog_length = 0;
    sense_length = 0;
  end

  function automatic void fail(string message);
    errors++;
    $error("efuse model: %s", message);
  endfunction

  // Sense a word, applying weak bits
  function automatic logic [FUSE_DW-1:0] sense_word(int unsigned addr);
    logic [FUSE_DW-1:0] value;
    value = array[addr];
    for (int b = 0; b < FUSE_DW; b++) begin
      if (alternate[addr][b]) begin
        value[b] = value[b] ^ alternate_phase[addr][b];
        alternate_phase[addr][b] = !alternate_phase[addr][b];
      end
      if (flips_left[addr][b] != 0) begin
        value[b] = !value[b];
        if (flips_left[addr][b] > 0) flips_left[addr][b]--;
      end
    end
    return value;
  endfunction

  // Check pulse timing and apply programming at the end of a full pulse
  always @(posedge clk) begin
    if (!rst_n) begin
      prog_length  <= 0;
      sense_length <= 0;
    end else begin
      if (fuse_prog === 1'b1 && fuse_sense === 1'b1) fail("fuse_prog and fuse_sense high together");
      if (fuse_prog === 1'b1) begin
        if (prog_length != 0 && (fuse_addr != pulse_addr || fuse_bit != pulse_bit))
          fail("address or bit changed during a program pulse");
        pulse_addr  <= fuse_addr;
        pulse_bit   <= fuse_bit;
        prog_length <= prog_length + 1;
      end else if (prog_length != 0) begin
        if (prog_length != prog_time)
          fail($sformatf("program pulse of %0d cycles, expected %0d", prog_length, prog_time));
        pulses_seen[pulse_addr][pulse_bit]++;
        prog_pulses++;
        if (pulses_needed[pulse_addr][pulse_bit] != 0
          && pulses_seen[pulse_addr][pulse_bit] >= pulses_needed[pulse_addr][pulse_bit]) begin
          array[pulse_addr][pulse_bit] = 1'b1;
        end
        prog_length <= 0;
      end
      if (fuse_sense === 1'b1) begin
        if (sense_length == 0) begin
          pulse_addr <= fuse_addr;
          sensed     <= sense_word(fuse_addr);
        end else if (fuse_addr != pulse_addr) begin
          fail("address changed during a sense");
        end
        sense_length <= sense_length + 1;
      end else if (sense_length != 0) begin
        if (sense_length != sense_time)
          fail($sformatf("sense of %0d cycles, expected %0d", sense_length, sense_time));
        senses++;
        sense_length <= 0;
      end
    end
  end

  // The word is valid only in the last cycle of the sense
  assign fuse_rdata = (fuse_sense && sense_length + 1 == sense_time) ? sensed : ~sensed;

endmodule
