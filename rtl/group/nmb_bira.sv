// Redundancy analysis

module nmb_bira
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_bira_pkg::*;
#(
    parameter int unsigned GROUP = 0
) (
    input logic clk,
    input logic rst_n,

    nmb_fail_if.analysis fail_in,
    nmb_bira_if.bira     ctl
);

  typedef enum logic [1:0] {
    ST_IDLE    = 2'd0,
    ST_COLLECT = 2'd1,
    ST_DRAIN   = 2'd2,
    ST_SOLVE   = 2'd3
  } state_e;

  state_e state;
  logic seen;
  logic take_fail;
  logic all_idle;
  logic launch;
  logic finished;
  logic result_valid;

  // The job's memory, the group and the fail tags do not change the analysis
  logic [COLLAR_W-1:0] unused_collar;
  logic [$bits(fail_t)-RADDR_W-MAX_WIDTH-1:0] unused_fail_fields;
  logic [31:0] unused_group;

  assign unused_collar = ctl.collar;
  assign unused_fail_fields = {
    fail_in.fail.collar, fail_in.fail.addr.col, fail_in.fail.element, fail_in.fail.bg
  };
  assign unused_group = GROUP;

  // Spare states at job start, decoded in the start cycle
  logic [SPARE_ROWS-1:0] row_defective_in;
  logic [SPARE_ROWS-1:0] row_loaded_in;
  logic [SPARE_ROWS-1:0] row_kept_in;
  logic [SPARE_ROWS-1:0] row_free_in;
  logic [SPARE_COLS-1:0] col_defective_in;
  logic [SPARE_COLS-1:0] col_loaded_in;
  logic [SPARE_COLS-1:0] col_kept_in;
  logic [SPARE_COLS-1:0] col_free_in;
  repair_t start_alloc_in;
  word_t kept_bits_in;
  logic [SPARE_CNT_W-1:0] rows_free_in;
  logic [SPARE_CNT_W-1:0] cols_free_in;

  always_comb begin
    start_alloc_in = '0;
    kept_bits_in   = '0;
    for (int i = 0; i < SPARE_ROWS; i++) begin
      row_defective_in[i] = ctl.loaded.rows[i].defective || ctl.kept.rows[i].defective;
      row_loaded_in[i] = ctl.loaded.rows[i].used && !row_defective_in[i];
      row_kept_in[i] = ctl.kept.rows[i].used && !ctl.loaded.rows[i].used && !row_defective_in[i];
      row_free_in[i] = !row_defective_in[i] && !ctl.loaded.rows[i].used && !ctl.kept.rows[i].used;
      start_alloc_in.rows[i].used = ctl.loaded.rows[i].used || ctl.kept.rows[i].used;
      start_alloc_in.rows[i].defective = row_defective_in[i];
      start_alloc_in.rows[i].row =
          (ctl.loaded.rows[i].used || ctl.loaded.rows[i].defective) ?
          ctl.loaded.rows[i].row : ctl.kept.rows[i].row;
    end
    for (int i = 0; i < SPARE_COLS; i++) begin
      col_defective_in[i] = ctl.loaded.cols[i].defective || ctl.kept.cols[i].defective;
      col_loaded_in[i] = ctl.loaded.cols[i].used && !col_defective_in[i];
      col_kept_in[i] = ctl.kept.cols[i].used && !ctl.loaded.cols[i].used && !col_defective_in[i];
      col_free_in[i] = !col_defective_in[i] && !ctl.loaded.cols[i].used && !ctl.kept.cols[i].used;
      start_alloc_in.cols[i].used = ctl.loaded.cols[i].used || ctl.kept.cols[i].used;
      start_alloc_in.cols[i].defective = col_defective_in[i];
      start_alloc_in.cols[i].bit_index =
          (ctl.loaded.cols[i].used || ctl.loaded.cols[i].defective) ?
          ctl.loaded.cols[i].bit_index : ctl.kept.cols[i].bit_index;
      for (int b = 0; b < MAX_WIDTH; b++) begin
        if (col_kept_in[i] && ctl.kept.cols[i].bit_index == BIT_W'(b)) kept_bits_in[b] = 1'b1;
      end
    end
    rows_free_in = SPARE_CNT_W'($countones(row_free_in));
    cols_free_in = SPARE_CNT_W'($countones(col_free_in));
  end

  // Hold the job's start state
  logic [SPARE_ROWS-1:0] row_loaded;
  logic [SPARE_ROWS-1:0] row_kept;
  logic [SPARE_ROWS-1:0] row_free;
  logic [SPARE_COLS-1:0] col_loaded;
  logic [SPARE_COLS-1:0] col_free;
  repair_t start_alloc;
  word_t kept_bits;
  logic [SPARE_CNT_W-1:0] cols_free;
  logic [SPARE_ROWS-1:0][RADDR_W-1:0] start_row_line;
  logic [SPARE_COLS-1:0][BIT_W-1:0] start_col_bit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_loaded  <= '0;
      row_kept    <= '0;
      row_free    <= '0;
      col_loaded  <= '0;
      col_free    <= '0;
      start_alloc <= '0;
      kept_bits   <= '0;
      cols_free   <= '0;
    end else if (ctl.start) begin
      row_loaded  <= row_loaded_in;
      row_kept    <= row_kept_in;
      row_free    <= row_free_in;
      col_loaded  <= col_loaded_in;
      col_free    <= col_free_in;
      start_alloc <= start_alloc_in;
      kept_bits   <= kept_bits_in;
      cols_free   <= cols_free_in;
    end
  end

  always_comb begin
    for (int i = 0; i < SPARE_ROWS; i++) start_row_line[i] = start_alloc.rows[i].row;
    for (int i = 0; i < SPARE_COLS; i++) start_col_bit[i] = start_alloc.cols[i].bit_index;
  end

  // Sequence the job
  assign take_fail = fail_in.valid && (state == ST_COLLECT) && !ctl.start;
  assign finished  = ((state == ST_COLLECT) && ctl.finish) || (state == ST_DRAIN);
  assign launch    = finished && all_idle && !ctl.start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else if (ctl.start) begin
      state <= ST_COLLECT;
    end else begin
      case (state)
        ST_COLLECT: if (ctl.finish) state <= all_idle ? ST_SOLVE : ST_DRAIN;
        ST_DRAIN:   if (all_idle) state <= ST_SOLVE;
        ST_SOLVE:   if (result_valid) state <= ST_IDLE;
        default:    state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.start) begin
      seen <= 1'b0;
    end else if (take_fail && (fail_in.fail.map != '0)) begin
      seen <= 1'b1;
    end
  end

  // Analysis with the job's own spares (a) and with every spare free (b)
  logic [RADDR_W-1:0] fail_line;
  logic front_a_valid;
  logic front_b_valid;
  pword_t front_a_word;
  pword_t front_b_word;
  logic front_a_busy;
  logic front_b_busy;

  assign fail_line = {fail_in.fail.addr.bank, fail_in.fail.addr.row};

  nmb_bira_front u_front_a (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (ctl.start),
      .covered_bits    (kept_bits),
      .covered_row_used(row_kept),
      .covered_row_line(start_row_line),
      .cols_free       (cols_free),
      .in_valid        (take_fail),
      .in_line         (fail_line),
      .in_map          (fail_in.fail.map),
      .out_valid       (front_a_valid),
      .out_word        (front_a_word),
      .busy            (front_a_busy)
  );

  nmb_bira_front u_front_b (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (ctl.start),
      .covered_bits    ('0),
      .covered_row_used('0),
      .covered_row_line('0),
      .cols_free       (SPARE_CNT_W'(SPARE_COLS)),
      .in_valid        (take_fail),
      .in_line         (fail_line),
      .in_map          (fail_in.fail.map),
      .out_valid       (front_b_valid),
      .out_word        (front_b_word),
      .busy            (front_b_busy)
  );

  logic                                  core_a_idle;
  logic                                  core_a_failed;
  logic [  CAM_DEPTH-1:0]                cam_a_valid;
  logic [  CAM_DEPTH-1:0][  RADDR_W-1:0] cam_a_row;
  logic [  CAM_DEPTH-1:0][    BIT_W-1:0] cam_a_col;
  logic [  CAM_DEPTH-1:0][CAM_DEPTH-1:0] cam_a_same_row;
  logic [  CAM_DEPTH-1:0][CAM_DEPTH-1:0] cam_a_same_col;
  logic [SPARE_CNT_W-1:0]                a_rows_left;
  logic [SPARE_CNT_W-1:0]                a_cols_left;
  logic [ SPARE_ROWS-1:0]                mr_a_row_used;
  logic [ SPARE_ROWS-1:0][  RADDR_W-1:0] mr_a_row_line;
  logic [ SPARE_COLS-1:0]                mr_a_col_used;
  logic [ SPARE_COLS-1:0][    BIT_W-1:0] mr_a_col_bit;

  nmb_bira_core u_core_a (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ctl.start),
      .rows_free  (rows_free_in),
      .cols_free  (cols_free_in),
      .in_valid   (front_a_valid),
      .in_word    (front_a_word),
      .idle       (core_a_idle),
      .failed     (core_a_failed),
      .cam_valid  (cam_a_valid),
      .cam_row    (cam_a_row),
      .cam_col    (cam_a_col),
      .same_row   (cam_a_same_row),
      .same_col   (cam_a_same_col),
      .rows_left  (a_rows_left),
      .cols_left  (a_cols_left),
      .mr_row_used(mr_a_row_used),
      .mr_row_line(mr_a_row_line),
      .mr_col_used(mr_a_col_used),
      .mr_col_bit (mr_a_col_bit)
  );

  logic                                  core_b_idle;
  logic                                  core_b_failed;
  logic [  CAM_DEPTH-1:0]                cam_b_valid;
  logic [  CAM_DEPTH-1:0][  RADDR_W-1:0] cam_b_row;
  logic [  CAM_DEPTH-1:0][    BIT_W-1:0] cam_b_col;
  logic [  CAM_DEPTH-1:0][CAM_DEPTH-1:0] cam_b_same_row;
  logic [  CAM_DEPTH-1:0][CAM_DEPTH-1:0] cam_b_same_col;
  logic [SPARE_CNT_W-1:0]                b_rows_left;
  logic [SPARE_CNT_W-1:0]                b_cols_left;

  // Only the verdict of the whole-set analysis is used
  logic [ SPARE_ROWS-1:0]                unused_mr_b_row_used;
  logic [ SPARE_ROWS-1:0][  RADDR_W-1:0] unused_mr_b_row_line;
  logic [ SPARE_COLS-1:0]                unused_mr_b_col_used;
  logic [ SPARE_COLS-1:0][    BIT_W-1:0] unused_mr_b_col_bit;

  nmb_bira_core u_core_b (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ctl.start),
      .rows_free  (SPARE_CNT_W'(SPARE_ROWS)),
      .cols_free  (SPARE_CNT_W'(SPARE_COLS)),
      .in_valid   (front_b_valid),
      .in_word    (front_b_word),
      .idle       (core_b_idle),
      .failed     (core_b_failed),
      .cam_valid  (cam_b_valid),
      .cam_row    (cam_b_row),
      .cam_col    (cam_b_col),
      .same_row   (cam_b_same_row),
      .same_col   (cam_b_same_col),
      .rows_left  (b_rows_left),
      .cols_left  (b_cols_left),
      .mr_row_used(unused_mr_b_row_used),
      .mr_row_line(unused_mr_b_row_line),
      .mr_col_used(unused_mr_b_col_used),
      .mr_col_bit (unused_mr_b_col_bit)
  );

  assign all_idle = !front_a_busy && !front_b_busy && core_a_idle && core_b_idle;

  // Solve both once every point is in
  logic                               solve_a_valid;
  logic                               solve_a_success;
  logic [SPARE_ROWS-1:0]              solve_a_row_used;
  logic [SPARE_ROWS-1:0][RADDR_W-1:0] solve_a_row_line;
  logic [SPARE_COLS-1:0]              solve_a_col_used;
  logic [SPARE_COLS-1:0][  BIT_W-1:0] solve_a_col_bit;

  nmb_bira_solve u_solve_a (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (ctl.start),
      .launch         (launch),
      .cam_valid      (cam_a_valid),
      .cam_row        (cam_a_row),
      .cam_col        (cam_a_col),
      .same_row       (cam_a_same_row),
      .same_col       (cam_a_same_col),
      .rows_left      (a_rows_left),
      .cols_left      (a_cols_left),
      .loaded_row_used(row_loaded),
      .loaded_row_line(start_row_line),
      .loaded_col_used(col_loaded),
      .loaded_col_bit (start_col_bit),
      .result_valid   (solve_a_valid),
      .success        (solve_a_success),
      .row_used       (solve_a_row_used),
      .row_line       (solve_a_row_line),
      .col_used       (solve_a_col_used),
      .col_bit        (solve_a_col_bit)
  );

  logic                               unused_solve_b_valid;
  logic                               solve_b_success;
  logic [SPARE_ROWS-1:0]              unused_solve_b_row_used;
  logic [SPARE_ROWS-1:0][RADDR_W-1:0] unused_solve_b_row_line;
  logic [SPARE_COLS-1:0]              unused_solve_b_col_used;
  logic [SPARE_COLS-1:0][  BIT_W-1:0] unused_solve_b_col_bit;

  nmb_bira_solve u_solve_b (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (ctl.start),
      .launch         (launch),
      .cam_valid      (cam_b_valid),
      .cam_row        (cam_b_row),
      .cam_col        (cam_b_col),
      .same_row       (cam_b_same_row),
      .same_col       (cam_b_same_col),
      .rows_left      (b_rows_left),
      .cols_left      (b_cols_left),
      .loaded_row_used('0),
      .loaded_row_line('0),
      .loaded_col_used('0),
      .loaded_col_bit ('0),
      .result_valid   (unused_solve_b_valid),
      .success        (solve_b_success),
      .row_used       (unused_solve_b_row_used),
      .row_line       (unused_solve_b_row_line),
      .col_used       (unused_solve_b_col_used),
      .col_bit        (unused_solve_b_col_bit)
  );

  assign result_valid = solve_a_valid;

  // List the new spares, must-repair lines first
  logic [SPARE_ROWS-1:0]              new_row_valid;
  logic [SPARE_ROWS-1:0][RADDR_W-1:0] new_row_line;
  logic [SPARE_COLS-1:0]              new_col_valid;
  logic [SPARE_COLS-1:0][  BIT_W-1:0] new_col_bit;

  always_comb begin
    new_row_valid = '0;
    new_row_line  = '0;
    new_col_valid = '0;
    new_col_bit   = '0;
    for (int k = 0; k < SPARE_ROWS; k++) begin
      if (mr_a_row_used[k]) begin
        new_row_valid[k] = 1'b1;
        new_row_line[k]  = mr_a_row_line[k];
      end else begin
        for (int s = 0; s < SPARE_ROWS; s++) begin
          if (s + $countones(mr_a_row_used) == k && solve_a_row_used[s]) begin
            new_row_valid[k] = 1'b1;
            new_row_line[k]  = solve_a_row_line[s];
          end
        end
      end
    end
    for (int k = 0; k < SPARE_COLS; k++) begin
      if (mr_a_col_used[k]) begin
        new_col_valid[k] = 1'b1;
        new_col_bit[k]   = mr_a_col_bit[k];
      end else begin
        for (int s = 0; s < SPARE_COLS; s++) begin
          if (s + $countones(mr_a_col_used) == k && solve_a_col_used[s]) begin
            new_col_valid[k] = 1'b1;
            new_col_bit[k]   = solve_a_col_bit[s];
          end
        end
      end
    end
  end

  // Give the new spares to the free spares in index order, and mark every
  // loaded spare whose line takes a new spare as defective
  repair_t repaired;

  always_comb begin
    int unsigned rank;
    repaired = start_alloc;
    rank = 0;
    for (int i = 0; i < SPARE_ROWS; i++) begin
      if (row_free[i]) begin
        for (int k = 0; k < SPARE_ROWS; k++) begin
          if (k == rank && new_row_valid[k]) begin
            repaired.rows[i].used      = 1'b1;
            repaired.rows[i].defective = 1'b0;
            repaired.rows[i].row       = new_row_line[k];
          end
        end
        rank++;
      end
      for (int k = 0; k < SPARE_ROWS; k++) begin
        if (row_loaded[i] && new_row_valid[k] && new_row_line[k] == start_alloc.rows[i].row) begin
          repaired.rows[i].defective = 1'b1;
        end
      end
    end
    rank = 0;
    for (int i = 0; i < SPARE_COLS; i++) begin
      if (col_free[i]) begin
        for (int k = 0; k < SPARE_COLS; k++) begin
          if (k == rank && new_col_valid[k]) begin
            repaired.cols[i].used      = 1'b1;
            repaired.cols[i].defective = 1'b0;
            repaired.cols[i].bit_index = new_col_bit[k];
          end
        end
        rank++;
      end
      for (int k = 0; k < SPARE_COLS; k++) begin
        if (col_loaded[i] && new_col_valid[k] &&
            new_col_bit[k] == start_alloc.cols[i].bit_index) begin
          repaired.cols[i].defective = 1'b1;
        end
      end
    end
  end

  // Give the verdict
  logic a_covers;
  logic b_covers;

  assign a_covers = !core_a_failed && solve_a_success;
  assign b_covers = !core_b_failed && solve_b_success;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl.done    <= 1'b0;
      ctl.verdict <= VD_CLEAN;
      ctl.alloc   <= '0;
    end else if (ctl.start) begin
      ctl.done <= 1'b0;
    end else if (state == ST_SOLVE && result_valid) begin
      ctl.done <= 1'b1;
      if (!seen) begin
        ctl.verdict <= VD_CLEAN;
        ctl.alloc   <= start_alloc;
      end else if (a_covers) begin
        ctl.verdict <= VD_REPAIRABLE;
        ctl.alloc   <= repaired;
      end else begin
        ctl.verdict <= b_covers ? VD_EXHAUSTED : VD_UNREPAIRABLE;
        ctl.alloc   <= start_alloc;
      end
    end
  end

endmodule
