// Data generator

module nmb_dgen
  import nmb_cfg::*;
  import nmb_pkg::*;
#(
    parameter int unsigned WIDTH = MAX_WIDTH
) (
    input  desc_t desc,
    input  logic  row_lsb,
    input  logic  col_lsb,
    input  word_t save,
    output word_t word
);

  localparam int unsigned BG_VALUES = 2 ** BG_W;
  localparam word_t WIDTH_MASK = {MAX_WIDTH{1'b1}} >> (MAX_WIDTH - WIDTH);

  // Background values of one data bit, indexed by background
  function automatic logic [BG_VALUES-1:0] background_bits(int unsigned bit_index);
    logic [BG_VALUES-1:0] bits;
    bits = '0;
    for (int unsigned k = 1; k < BG_VALUES; k++) begin
      bits[k] = ((bit_index >> (k - 1)) & 1) != 0;
    end
    return bits;
  endfunction

  word_t background;
  logic  flip;

  // Select the word background
  for (genvar i = 0; i < MAX_WIDTH; i++) begin : g_bit
    localparam logic [BG_VALUES-1:0] BITS = background_bits(i);
    assign background[i] = BITS[desc.bg];
  end

  // Derive the pattern bit from the address
  always_comb begin
    unique case (desc.pattern)
      PAT_CHECKER: flip = row_lsb ^ col_lsb;
      PAT_ROW:     flip = row_lsb;
      PAT_COL:     flip = col_lsb;
      default:     flip = 1'b0;
    endcase
  end

  // Give no expected word for a signature read, so that its fail map is the read word
  always_comb begin
    if (desc.signature) begin
      word = '0;
    end else if (desc.transparent) begin
      word = WIDTH_MASK & (save ^ {MAX_WIDTH{desc.polarity}});
    end else begin
      word = WIDTH_MASK & (background ^ {MAX_WIDTH{flip ^ desc.polarity}});
    end
  end

endmodule
