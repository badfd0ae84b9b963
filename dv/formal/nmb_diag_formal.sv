// Fail log proof harness

module nmb_diag_formal
  import nmb_cfg::*;
  import nmb_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     fail_valid,
    input fail_t                    fail,
    input logic                     clear,
    input logic                     req_valid,
    input diag_req_t                req,
    input logic      [COLLAR_W-1:0] watch_collar,
    input maddr_t                   watch_addr
);

  localparam int unsigned KEY_W = COLLAR_W + $bits(maddr_t);
  localparam int unsigned RECORD_W = MAX_WIDTH + LOG_COUNT_W + ELEM_W + BG_W;
  localparam logic [LOG_COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [JOB_FAILS_W-1:0] FAILS_MAX = '1;
  localparam int unsigned ANSWER_CYCLES = 4;

  logic busy;

  nmb_fail_if fail_in ();
  nmb_diag_if diag ();

  assign fail_in.valid  = fail_valid;
  assign fail_in.fail   = fail;
  assign fail_in.clear  = clear;
  assign diag.req_valid = req_valid;
  assign diag.req       = req;

  nmb_diag u_diag (
      .clk    (clk),
      .rst_n  (rst_n),
      .fail_in(fail_in.log),
      .diag   (diag.log),
      .busy   (busy)
  );

  // Start in reset, watch one key of the solver's choice
  logic             checking = 1'b0;
  logic [KEY_W-1:0] watch;
  logic [KEY_W-1:0] watch_q;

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
  logic [  LOG_AW-1:0] watch_index;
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
      a_merged :
      assert (!watch_stored || (watch_seen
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
      a_forward :
      assert (!u_diag.last_valid
                          || u_diag.u_ram.g_flop.array[u_diag.last_index] == u_diag.last_record);
    end
  end

  // Count the entries, allocated ones still in stage three included
  logic [LOG_AW:0] valid_count;
  logic            allocating;
  logic            keys_distinct;

  assign allocating = u_diag.s3_valid && u_diag.s3_new;

  always_comb begin
    valid_count   = '0;
    keys_distinct = 1'b1;
    for (int i = 0; i < LOG_DEPTH; i++) begin
      valid_count = valid_count + (LOG_AW + 1)'(u_diag.entry_valid[i]);
      for (int j = i + 1; j < LOG_DEPTH; j++) begin
        if (u_diag.entry_valid[i] && u_diag.entry_valid[j] &&
            u_diag.entry_key[i] == u_diag.entry_key[j]) begin
          keys_distinct = 1'b0;
        end
      end
    end
  end

  // Look up the keys of stages two and three among the valid entries
  logic              s2_in_log;
  logic [LOG_AW-1:0] s2_log_index;
  logic              s3_in_log;
  logic [LOG_AW-1:0] s3_log_index;

  always_comb begin
    s2_in_log    = 1'b0;
    s2_log_index = '0;
    s3_in_log    = 1'b0;
    s3_log_index = '0;
    for (int i = 0; i < LOG_DEPTH; i++) begin
      if (u_diag.entry_valid[i] && u_diag.entry_key[i] == u_diag.s2_key) begin
        s2_in_log    = 1'b1;
        s2_log_index = LOG_AW'(i);
      end
      if (u_diag.entry_valid[i] && u_diag.entry_key[i] == u_diag.s3_key) begin
        s3_in_log    = 1'b1;
        s3_log_index = LOG_AW'(i);
      end
    end
  end

  // Name the entry that each stage holds
  logic s3_points;
  logic s2_points;
  logic s2_follows;
  logic s3_reads;

  assign s3_points = allocating ? !s3_in_log
      : (u_diag.s3_stored ? (s3_in_log && s3_log_index == u_diag.s3_index)
                          : (!s3_in_log && u_diag.log_full));
  assign s2_follows = u_diag.s3_valid && u_diag.s3_key == u_diag.s2_key;
  assign s2_points = u_diag.s2_follow ? s2_follows
      : (u_diag.s2_hit ? (u_diag.s2_stored ? (s2_in_log && s2_log_index == u_diag.s2_index)
                                           : (!s2_in_log && u_diag.log_full))
                       : (!s2_in_log && !s2_follows));
  assign s3_reads = u_diag.s3_valid && u_diag.s3_stored && !u_diag.s3_new
      && !(u_diag.last_valid && u_diag.last_index == u_diag.s3_index);

  // Tie the log's own registers to the harness. These are needed only to
  // make the properties above inductive.
  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
      i_count : assert (u_diag.next_free == valid_count + (LOG_AW + 1)'(allocating));
      i_new_index :
      assert (!allocating || (LOG_AW + 1)'(u_diag.s3_index) + 1'b1 == u_diag.next_free);
      i_new_free : assert (!allocating || !u_diag.entry_valid[u_diag.s3_index]);
      i_distinct : assert (keys_distinct);
      i_stored : assert (!u_diag.s3_new || u_diag.s3_stored);
      i_s3_entry : assert (!u_diag.s3_valid || s3_points);
      i_s2_entry : assert (!u_diag.s2_valid || s2_points);
      i_s3_read :
      assert (!s3_reads || u_diag.ram_rd_data == u_diag.u_ram.g_flop.array[u_diag.s3_index]);
      i_stage_one :
      assert (u_diag.s1_valid == stage_valid[1]
                            && (!stage_valid[1] || u_diag.s1_fail == stage_fail[1]));
      i_stage_two :
      assert (u_diag.s2_valid == stage_valid[2]
                            && (!stage_valid[2] || u_diag.s2_fail == stage_fail[2]));
      i_stage_three :
      assert (u_diag.s3_valid == merge_valid && (!merge_valid || u_diag.s3_fail == merge_fail));
    end
  end

  // Flag an overflow only for the collar of a new key in a full log
  logic [COLLARS_PER_GROUP-1:0] overflow_q;
  logic [COLLARS_PER_GROUP-1:0] overflow_rise;
  logic [            KEY_W-1:0] stage_key;
  logic                         stage_key_stored;
  logic                         overflow_cause_q;
  logic [         COLLAR_W-1:0] cause_collar_q;

  assign stage_key = {stage_fail[2].collar, stage_fail[2].addr};
  assign overflow_rise = diag.overflow & ~overflow_q;

  always_comb begin
    stage_key_stored = allocating && (u_diag.s3_key == stage_key);
    for (int i = 0; i < LOG_DEPTH; i++) begin
      if (u_diag.entry_valid[i] && u_diag.entry_key[i] == stage_key) stage_key_stored = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    overflow_q       <= diag.overflow;
    overflow_cause_q <= stage_valid[2] && !clear && u_diag.log_full && !stage_key_stored;
    cause_collar_q   <= stage_fail[2].collar;
  end

  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
      a_overflow_cause :
      assert (overflow_rise == '0 || (overflow_cause_q
                                 && overflow_rise == (COLLARS_PER_GROUP'(1) << cause_collar_q)));
    end
  end

  // Age the open read-out
  logic       reading;
  logic [2:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading <= 1'b0;
      age     <= '0;
    end else if (diag.req_valid && diag.req_ready) begin
      reading <= 1'b1;
      age     <= 3'd1;
    end else if (reading) begin
      reading <= (age != 3'(ANSWER_CYCLES));
      age     <= age + 1'b1;
    end
  end

  // Answer every read-out exactly four cycles after it was taken, and take a
  // request whenever none is open, whatever the fail stream and the clears do
  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
      a_answer : assert (diag.rsp_valid == (reading && age == 3'(ANSWER_CYCLES)));
      a_answer_open : assert (!reading || (age != '0 && age <= 3'(ANSWER_CYCLES)));
      a_ready : assert (diag.req_ready == !reading);
      i_readout : assert (u_diag.ro_state == (reading ? 3'(age) : 3'(0)));
    end
  end

  // Reach a full log, a lost fail at the watched key, a merge after the log
  // is full, and an answer found while a fail arrives in every cycle
  logic [ANSWER_CYCLES:0] fail_history;

  always_ff @(posedge clk) begin
    fail_history <= {fail_history[ANSWER_CYCLES-1:0], fail_valid};
  end

  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
      c_full : cover (&u_diag.entry_valid);
      c_lost : cover (watch_seen && !watch_stored && diag.overflow[watch_collar]);
      c_merge_full :
      cover (u_diag.log_full && watch_stored && watch_count == LOG_COUNT_W'(2)
                            && diag.overflow != '0);
      c_answer : cover (diag.rsp_valid && diag.rsp.found && (&fail_history) && fail_valid);
    end
  end

endmodule
