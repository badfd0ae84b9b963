// Group fail log

module nmb_diag
  import nmb_pkg::*;
  import nmb_cfg::*;
(
    input logic clk,
    input logic rst_n,

    nmb_fail_if.log fail_in,
    nmb_diag_if.log diag,

    output logic busy
);

  typedef struct packed {
    logic [COLLAR_W-1:0] collar;
    maddr_t              addr;
  } key_t;

  typedef struct packed {
    word_t                  map;
    logic [LOG_COUNT_W-1:0] count;
    logic [ELEM_W-1:0]      element;
    logic [BG_W-1:0]        bg;
  } record_t;

  localparam int unsigned RECORD_W = $bits(record_t);
  localparam logic [LOG_AW:0] FULL_LEVEL = (LOG_AW + 1)'(LOG_DEPTH);
  localparam logic [LOG_COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [JOB_FAILS_W-1:0] FAILS_MAX = '1;

  // Search the read-out matches in slices of eight, or in two halves of a
  // smaller log
  localparam int unsigned SLICE_SIZE = (LOG_DEPTH > 8) ? 8 : LOG_DEPTH / 2;
  localparam int unsigned SLICES = LOG_DEPTH / SLICE_SIZE;
  localparam int unsigned SLICE_AW = $clog2(SLICE_SIZE);

  typedef enum logic [2:0] {
    RO_IDLE,
    RO_MATCH,
    RO_READ,
    RO_DATA,
    RO_REPLY
  } readout_e;

  // Entry keys and bookkeeping
  key_t [LOG_DEPTH-1:0] entry_key;
  logic [LOG_DEPTH-1:0] entry_valid;
  logic [LOG_AW:0] next_free;
  logic log_full;
  logic [COLLARS_PER_GROUP-1:0] overflow;
  logic [COLLARS_PER_GROUP-1:0][JOB_FAILS_W-1:0] fails;

  // Pipeline stages
  logic s1_valid;
  fail_t s1_fail;
  key_t s1_key;
  logic [LOG_DEPTH-1:0] s1_match;
  logic s1_match_s2;
  logic s1_match_s3;
  logic [LOG_AW-1:0] s1_cam_index;

  logic s2_valid;
  fail_t s2_fail;
  logic [COLLARS_PER_GROUP-1:0] s2_collar;
  key_t s2_key;
  logic s2_follow;
  logic s2_hit;
  logic s2_stored;
  logic [LOG_AW-1:0] s2_index;
  logic s2_final_stored;
  logic s2_new;
  logic [LOG_AW-1:0] s2_final_index;
  logic s2_forward;
  logic s2_reads_ram;

  logic s3_valid;
  fail_t s3_fail;
  key_t s3_key;
  logic s3_stored;
  logic s3_new;
  logic [LOG_AW-1:0] s3_index;
  record_t s3_base;
  record_t s3_record;

  // Last RAM write, forwarded over the read-during-write edge
  logic last_valid;
  logic [LOG_AW-1:0] last_index;
  record_t last_record;

  // RAM ports
  logic ram_wr_en;
  logic [RECORD_W-1:0] ram_rd_data;
  record_t read_record;
  logic [RECORD_W-1:0] ro_ram_data;

  // Read-out
  readout_e ro_state;
  diag_req_t ro_req;
  logic [LOG_DEPTH-1:0] ro_match;
  logic [LOG_DEPTH-1:0] ro_match_q;
  logic [SLICES-1:0] ro_slice_any;
  logic [SLICES-1:0][SLICE_AW-1:0] ro_slice_first;
  logic ro_found;
  logic [LOG_AW-1:0] ro_first;
  logic ro_found_q;
  logic [LOG_AW-1:0] ro_index;
  logic ro_issue;
  logic ro_clear;
  logic ro_cleared;
  logic ro_overflow;
  logic [JOB_FAILS_W-1:0] ro_fails;
  record_t ro_record;
  diag_rsp_t ro_rsp;

  assign s1_key = '{collar: s1_fail.collar, addr: s1_fail.addr};
  assign s2_key = '{collar: s2_fail.collar, addr: s2_fail.addr};
  assign s3_key = '{collar: s3_fail.collar, addr: s3_fail.addr};
  assign log_full = (next_free == FULL_LEVEL);
  assign busy = fail_in.valid || s1_valid || s2_valid || s3_valid;

  // Capture the fail in stage one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= fail_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fail_in.valid) begin
      s1_fail <= fail_in.fail;
    end
  end

  // Compare with the stored and in-flight keys
  always_comb begin
    for (int i = 0; i < LOG_DEPTH; i++) begin
      s1_match[i] = entry_valid[i] && (entry_key[i] == s1_key);
    end
  end

  // Keys are unique, so the match vector is one-hot and an OR encoder is enough
  always_comb begin
    s1_cam_index = '0;
    for (int i = 0; i < LOG_DEPTH; i++) begin
      if (s1_match[i]) begin
        s1_cam_index = s1_cam_index | LOG_AW'(i);
      end
    end
  end

  assign s1_match_s2 = s2_valid && (s2_key == s1_key);
  assign s1_match_s3 = s3_valid && (s3_key == s1_key);

  // Register stage two. A key that matches stage two follows that fail, whose
  // entry is known one cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid  <= 1'b0;
      s2_follow <= 1'b0;
      s2_hit    <= 1'b0;
      s2_stored <= 1'b0;
    end else begin
      s2_valid <= s1_valid && !fail_in.clear;
      if (s1_valid) begin
        s2_follow <= s1_match_s2;
        s2_hit    <= s1_match_s3 || (|s1_match);
        s2_stored <= s1_match_s3 ? s3_stored : 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_fail   <= s1_fail;
      s2_collar <= COLLARS_PER_GROUP'(1) << s1_fail.collar;
      s2_index  <= s1_match_s3 ? s3_index : s1_cam_index;
    end
  end

  // Find the entry or allocate the next free one
  always_comb begin
    s2_final_index  = s2_index;
    s2_final_stored = s2_stored;
    s2_new          = 1'b0;
    if (s2_follow) begin
      s2_final_index  = s3_index;
      s2_final_stored = s3_stored;
    end else if (!s2_hit) begin
      s2_final_index  = next_free[LOG_AW-1:0];
      s2_final_stored = !log_full;
      s2_new          = !log_full;
    end
  end

  assign s2_forward   = s3_valid && s3_stored && (s3_index == s2_final_index);
  assign s2_reads_ram = s2_valid && s2_final_stored && !s2_new && !s2_forward;

  // Count the fail and flag an overflow. Each memory's count has its own
  // incrementer, selected by the collar decoded a stage early, so that no
  // count passes through a collar multiplexer on its way back.
  always_ff @(posedge clk) begin
    if (!rst_n || fail_in.clear) begin
      next_free <= '0;
      overflow  <= '0;
    end else if (s2_valid) begin
      if (s2_new) begin
        next_free <= next_free + 1'b1;
      end
      if (!s2_final_stored) begin
        overflow[s2_fail.collar] <= 1'b1;
      end
    end
  end

  for (genvar c = 0; c < COLLARS_PER_GROUP; c++) begin : g_fails
    always_ff @(posedge clk) begin
      if (!rst_n || fail_in.clear) begin
        fails[c] <= '0;
      end else if (s2_valid && s2_collar[c] && (fails[c] != FAILS_MAX)) begin
        fails[c] <= fails[c] + 1'b1;
      end
    end
  end

  // Register stage three
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid  <= 1'b0;
      s3_stored <= 1'b0;
      s3_new    <= 1'b0;
    end else begin
      s3_valid <= s2_valid && !fail_in.clear;
      if (s2_valid) begin
        s3_stored <= s2_final_stored;
        s3_new    <= s2_new;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_fail  <= s2_fail;
      s3_index <= s2_final_index;
    end
  end

  // Merge into the entry
  assign read_record = record_t'(ram_rd_data);

  always_comb begin
    s3_base = read_record;
    if (last_valid && (last_index == s3_index)) begin
      s3_base = last_record;
    end
  end

  always_comb begin
    if (s3_new) begin
      s3_record.map     = s3_fail.map;
      s3_record.count   = LOG_COUNT_W'(1);
      s3_record.element = s3_fail.element;
      s3_record.bg      = s3_fail.bg;
    end else begin
      s3_record.map     = s3_base.map | s3_fail.map;
      s3_record.count   = s3_base.count + LOG_COUNT_W'(s3_base.count != COUNT_MAX);
      s3_record.element = s3_base.element;
      s3_record.bg      = s3_base.bg;
    end
  end

  assign ram_wr_en = s3_valid && s3_stored;

  always_ff @(posedge clk) begin
    if (!rst_n || fail_in.clear) begin
      last_valid <= 1'b0;
    end else begin
      last_valid <= ram_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_wr_en) begin
      last_index  <= s3_index;
      last_record <= s3_record;
    end
  end

  // Validate a new entry with its first RAM write
  always_ff @(posedge clk) begin
    if (!rst_n || fail_in.clear) begin
      entry_valid <= '0;
    end else if (ram_wr_en && s3_new) begin
      entry_valid[s3_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_wr_en && s3_new) begin
      entry_key[s3_index] <= s3_key;
    end
  end

  // Fail maps, counts, elements and backgrounds, for the fail pipeline
  nmb_ram_1r1w #(
      .DEPTH(LOG_DEPTH),
      .WIDTH(RECORD_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(s3_index),
      .wr_data(s3_record),
      .rd_en  (s2_reads_ram),
      .rd_addr(s2_final_index),
      .rd_data(ram_rd_data)
  );

  // Copy of the records for the read-out. It is written with the first copy, so
  // a read-out never waits for the fail pipeline's read port.
  nmb_ram_1r1w #(
      .DEPTH(LOG_DEPTH),
      .WIDTH(RECORD_W)
  ) u_readout_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(s3_index),
      .wr_data(s3_record),
      .rd_en  (ro_issue),
      .rd_addr(ro_first),
      .rd_data(ro_ram_data)
  );

  // Match the entries of the collar at or above the start index
  always_comb begin
    for (int i = 0; i < LOG_DEPTH; i++) begin
      ro_match[i] = entry_valid[i] && (entry_key[i].collar == ro_req.collar) &&
          (LOG_AW'(i) >= ro_req.from);
    end
  end

  always_ff @(posedge clk) begin
    if (ro_state == RO_MATCH) begin
      ro_match_q <= ro_match;
    end
  end

  // Find the first match in slices of eight, then the first slice
  always_comb begin
    for (int g = 0; g < SLICES; g++) begin
      ro_slice_any[g]   = |ro_match_q[g*SLICE_SIZE+:SLICE_SIZE];
      ro_slice_first[g] = '0;
      for (int b = SLICE_SIZE - 1; b >= 0; b--) begin
        if (ro_match_q[g*SLICE_SIZE+b]) begin
          ro_slice_first[g] = SLICE_AW'(b);
        end
      end
    end
  end

  always_comb begin
    ro_found = |ro_slice_any;
    ro_first = '0;
    for (int g = SLICES - 1; g >= 0; g--) begin
      if (ro_slice_any[g]) begin
        ro_first = {(LOG_AW - SLICE_AW)'(g), ro_slice_first[g]};
      end
    end
  end

  assign ro_issue = (ro_state == RO_READ) && ro_found;

  // Sequence the read-out, four cycles from request to answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ro_state <= RO_IDLE;
    end else begin
      case (ro_state)
        RO_IDLE: begin
          if (diag.req_valid) begin
            ro_state <= RO_MATCH;
          end
        end
        RO_MATCH: ro_state <= RO_READ;
        RO_READ:  ro_state <= RO_DATA;
        RO_DATA:  ro_state <= RO_REPLY;
        default:  ro_state <= RO_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (ro_state == RO_IDLE && diag.req_valid) begin
      ro_req <= diag.req;
    end
  end

  always_ff @(posedge clk) begin
    if (ro_state == RO_READ) begin
      ro_found_q <= ro_found;
      ro_index   <= ro_first;
    end
  end

  // Take the collar's fail count and overflow flag at the point of the fail
  // stream that the entries show. A search that finds nothing sees the entries
  // as they stood when the request was taken, and an entry found is read two
  // cycles later, so the count is taken again then.
  always_ff @(posedge clk) begin
    if (ro_state == RO_IDLE && diag.req_valid) begin
      ro_overflow <= overflow[diag.req.collar] && !fail_in.clear;
      ro_fails    <= fail_in.clear ? '0 : fails[diag.req.collar];
    end else if (ro_state == RO_READ && ro_found) begin
      ro_overflow <= overflow[ro_req.collar];
      ro_fails    <= fails[ro_req.collar];
    end
  end

  always_comb begin
    ro_record = record_t'(ro_ram_data);
    if (last_valid && (last_index == ro_index)) begin
      ro_record = last_record;
    end
  end

  // Note a clear that comes before the answer is presented
  assign ro_clear = (ro_state != RO_IDLE) && (ro_state != RO_REPLY) && fail_in.clear;

  always_ff @(posedge clk) begin
    if (!rst_n || ro_state == RO_IDLE) begin
      ro_cleared <= 1'b0;
    end else if (ro_clear) begin
      ro_cleared <= 1'b1;
    end
  end

  // Build the answer, and empty it at the output after a clear. The clear is
  // kept in a flag of its own, so that the engine's clear does not fan out to
  // every bit of the answer.
  logic ro_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ro_empty <= 1'b0;
    end else if (ro_state == RO_DATA) begin
      ro_empty <= ro_clear || ro_cleared;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ro_rsp <= '0;
    end else if (ro_state == RO_DATA) begin
      ro_rsp          <= '0;
      ro_rsp.overflow <= ro_overflow;
      ro_rsp.fails    <= ro_fails;
      if (ro_found_q) begin
        ro_rsp.found         <= 1'b1;
        ro_rsp.index         <= ro_index;
        ro_rsp.entry.collar  <= entry_key[ro_index].collar;
        ro_rsp.entry.addr    <= entry_key[ro_index].addr;
        ro_rsp.entry.map     <= ro_record.map;
        ro_rsp.entry.count   <= ro_record.count;
        ro_rsp.entry.element <= ro_record.element;
        ro_rsp.entry.bg      <= ro_record.bg;
      end
    end
  end

  // Accept nothing while in reset
  assign diag.req_ready = (ro_state == RO_IDLE) && rst_n;
  assign diag.rsp_valid = (ro_state == RO_REPLY);
  assign diag.rsp = ro_empty ? '0 : ro_rsp;
  assign diag.overflow = overflow;
  assign diag.fails = fails;

endmodule
