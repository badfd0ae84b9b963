// Analysis front end

module nmb_bira_front
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_bira_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Lines covered for the whole job
    input word_t                                covered_bits,
    input logic  [ SPARE_ROWS-1:0]              covered_row_used,
    input logic  [ SPARE_ROWS-1:0][RADDR_W-1:0] covered_row_line,
    input logic  [SPARE_CNT_W-1:0]              cols_free,

    // Failing reads of the job
    input logic                in_valid,
    input logic  [RADDR_W-1:0] in_line,
    input word_t               in_map,

    output logic   out_valid,
    output pword_t out_word,
    output logic   busy
);

  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNK_IW = 4;
  localparam int unsigned CHUNKS = (MAX_WIDTH + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned PADDED_W = CHUNKS * CHUNK_W;
  localparam int unsigned SUM_W = $clog2(3 * CHUNKS + 1);

  typedef struct packed {
    logic [BITS_CNT_W-1:0] count;
    logic [CHUNK_IW-1:0]   lowest;
    logic [CHUNK_IW-1:0]   highest;
  } chunk_t;

  logic                                s1_valid;
  logic   [   RADDR_W-1:0]             s1_line;
  word_t                               s1_map;
  logic                                s1_row_covered;
  word_t                               s1_masked;
  logic   [  PADDED_W-1:0]             s1_bits;
  chunk_t [    CHUNKS-1:0]             s1_chunk;
  logic   [    CHUNKS-1:0][CHUNK_IW:0] s1_ones;

  logic                                s2_valid;
  logic   [   RADDR_W-1:0]             s2_line;
  chunk_t [    CHUNKS-1:0]             s2_chunk;
  logic   [     SUM_W-1:0]             s2_sum;
  logic   [BITS_CNT_W-1:0]             s2_count;
  logic   [     BIT_W-1:0]             s2_lowest;
  logic   [     BIT_W-1:0]             s2_highest;
  pword_t                              s2_word;

  // Take the fail
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_line <= in_line;
      s1_map  <= in_map;
    end
  end

  // Drop bits and words on covered lines
  always_comb begin
    s1_row_covered = 1'b0;
    for (int k = 0; k < SPARE_ROWS; k++) begin
      if (covered_row_used[k] && covered_row_line[k] == s1_line) s1_row_covered = 1'b1;
    end
  end

  assign s1_masked = s1_map & ~covered_bits;
  assign s1_bits   = PADDED_W'(s1_masked);

  // Count and locate the failing bits of each chunk
  always_comb begin
    for (int c = 0; c < CHUNKS; c++) begin
      s1_chunk[c] = '0;
      s1_ones[c] = (CHUNK_IW + 1)'($countones(s1_bits[c*CHUNK_W+:CHUNK_W]));
      s1_chunk[c].count = (s1_ones[c] > (CHUNK_IW + 1)'(3)) ? 2'd3 : BITS_CNT_W'(s1_ones[c]);
      for (int b = CHUNK_W - 1; b >= 0; b--) begin
        if (s1_bits[c*CHUNK_W+b]) s1_chunk[c].lowest = CHUNK_IW'(b);
      end
      for (int b = 0; b < CHUNK_W; b++) begin
        if (s1_bits[c*CHUNK_W+b]) s1_chunk[c].highest = CHUNK_IW'(b);
      end
    end
  end

  // Register the chunk summaries
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid && !s1_row_covered && (s1_bits != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_line  <= s1_line;
      s2_chunk <= s1_chunk;
    end
  end

  // Combine the chunks
  always_comb begin
    s2_sum     = '0;
    s2_lowest  = '0;
    s2_highest = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      s2_sum = s2_sum + SUM_W'(s2_chunk[c].count);
    end
    s2_count = (s2_sum > SUM_W'(3)) ? 2'd3 : BITS_CNT_W'(s2_sum);
    for (int c = CHUNKS - 1; c >= 0; c--) begin
      if (s2_chunk[c].count != '0) s2_lowest = BIT_W'(c * CHUNK_W) + BIT_W'(s2_chunk[c].lowest);
    end
    for (int c = 0; c < CHUNKS; c++) begin
      if (s2_chunk[c].count != '0) s2_highest = BIT_W'(c * CHUNK_W) + BIT_W'(s2_chunk[c].highest);
    end
  end

  // Give the line and its points, or mark the line must-repair
  always_comb begin
    s2_word.line         = s2_line;
    s2_word.wide         = SPARE_CNT_W'(s2_count) > cols_free;
    s2_word.bit_valid[0] = !s2_word.wide;
    s2_word.bit_valid[1] = !s2_word.wide && (s2_count > BITS_CNT_W'(1));
    s2_word.bits[0]      = s2_lowest;
    s2_word.bits[1]      = s2_highest;
  end

  // Register the word for the hand-over, because the must-repair stage
  // compares it with the CAM in the cycle it arrives
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) out_word <= s2_word;
  end

  assign busy = s1_valid || s2_valid || out_valid;

endmodule
