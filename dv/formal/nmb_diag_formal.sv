// Fail log proof harness

module nmb_diag_formal
  import nmb_cfg::*;
  import nmb_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                fail_valid,
    input fail_t               fail,
    input logic                clear,
    input logic [COLLAR_W-1:0] watch_collar,
    input maddr_t              watch_addr
);

  localparam int unsigned KEY_W = COLLAR_W + $bits(maddr_t);
  localparam int unsigned RECORD_W = MAX_WIDTH + LOG_COUNT_W + ELEM_W + BG_W;
  localparam logic [LOG_COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [JOB_FAILS_W-1:0] FAILS_MAX = '1;

  logic busy;

  nmb_fail_if fail_in ();
  nmb_diag_if diag ();

  assign fail_in.valid = fail_valid;
  assign fail_in.fail  = fail;
  assign fail_in.clear = clear;
  assign diag.req_valid = 1'b0;
  assign diag.req       = '0;

  nmb_diag u_diag (
      .clk    (clk),
      .rst_n  (rst_n),
      .fail_in(fail_in.log),
      .diag   (diag.log),
      .busy   (busy)
  );

  // Start in reset, watch one key of the solver's choice
  logic                checking = 1'b0;
  logic [   KEY_W-1:0] watch;
  logic [   KEY_W-1:0] watch_q;

  assign watch = {watch_collar, watch_addr};

  always_ff @(posedge clk) begin
    if (!rst_n) checking <= 1'b1;
    watch_q <= watch;
  end

  assume property (@(posedge clk) checking || !rst_n);
  assume property (@(posedge clk) !checking || watch == watch_q);

  // Follow each fail through the three stages. A clear drops the fails in
  // the stages, and a fail beside a clear starts the new log.
  logic  [2:1] stage_valid;
  fail_t [2:1] stage_fail;
  logic        merge_valid;
  fail_t       merge_fail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      merge_valid <= 1'b0;
    end else begin
      stage_valid[1] <= fail_valid;
      stage_valid[2] <= stage_valid[1] && !clear;
      merge_valid    <= stage_valid[2] && !clear;
    end
    stage_fail[1] <= fail;
    stage_fail[2] <= stage_fail[1];
    merge_fail    <= stage_fail[2];
  end

  // Count every fail per collar in stage two
  logic [COLLARS_PER_GROUP-1:0][JOB_FAILS_W-1:0] fails;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fails <= '0;
    end else if (stage_valid[2] && fails[stage_fail[2].collar] != FAILS_MAX) begin
      fails[stage_fail[2].collar] <= fails[stage_fail[2].collar] + 1'b1;
    end
  end

  // Merge the fails of the watched key as they are written
  logic                   watch_seen;
  logic [  MAX_WIDTH-1:0] watch_map;
  logic [LOG_COUNT_W-1:0] watch_count;
  logic [     ELEM_W-1:0] watch_element;
  logic [       BG_W-1:0] watch_bg;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      watch_seen <= 1'b0;
    end else if (merge_valid && {merge_fail.collar, merge_fail.addr} == watch) begin
      watch_seen <= 1'b1;
      if (!watch_seen) begin
        watch_map     <= merge_fail.map;
        watch_count   <= LOG_COUNT_W'(1);
        watch_element <= merge_fail.element;
        watch_bg      <= merge_fail.bg;
      end else begin
        watch_map   <= watch_map | merge_fail.map;
        watch_count <= watch_count + LOG_COUNT_W'(watch_count != COUNT_MAX);
      end
    end
  end

  // Find the entry of the watched key
  logic                watch_stored;
  logic [LOG_AW-1:0]   watch_index;
  logic [RECORD_W-1:0] watch_record;

  always_comb begin
    watch_stored = 1'b0;
    watch_index  = '0;
    for (int i = 0; i < LOG_DEPTH; i++) begin
      if (u_diag.entry_valid[i] && u_diag.entry_key[i] == watch) begin
        watch_stored = 1'b1;
        watch_index  = LOG_AW'(i);
      end
    end
    watch_record = u_diag.u_ram.g_flop.array[watch_index];
  end

  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
      a_fails : assert (diag.fails == fails);
      a_merged : assert (!watch_stored || (watch_seen
                         && watch_record == {watch_map, watch_count, watch_element, watch_bg}));
      a_kept : assert (!watch_seen || watch_stored || diag.overflow[watch_collar]);
    end
  end

  // Keep one entry per key, all below the allocation index. The watched key
  // is any key, so one entry for it means one entry for every key.
  logic [LOG_DEPTH-1:0] watch_hits;
  logic                 beyond;

  always_comb begin
    beyond = 1'b0;
    for (int i = 0; i < LOG_DEPTH; i++) begin
      watch_hits[i] = u_diag.entry_valid[i] && u_diag.entry_key[i] == watch;
      if (u_diag.entry_valid[i] && (LOG_AW + 1)'(i) >= u_diag.next_free) beyond = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
      a_unique : assert ((watch_hits & (watch_hits - 1'b1)) == '0);
      a_allocated : assert (!beyond && u_diag.next_free <= (LOG_AW + 1)'(LOG_DEPTH));
      a_overflow_full : assert (diag.overflow == '0 || u_diag.log_full);
      a_forward : assert (!u_diag.last_valid
                          || u_diag.u_ram.g_flop.array[u_diag.last_index] == u_diag.last_record);
    end
  end

  // Reach a merge of two fails and a key at the second entry
  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
      c_merge : cover (watch_stored && watch_count == LOG_COUNT_W'(2) && !busy);
      c_second : cover (watch_stored && watch_index == LOG_AW'(1) && watch_count == LOG_COUNT_W'(2));
    end
  end

endmodule
