// Redundancy analysis proof harness

module nmb_bira_formal
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_bira_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   fail_valid,
    input fail_t                  fail,
    input logic                   start,
    input logic    [COLLAR_W-1:0] collar,
    input repair_t                loaded,
    input repair_t                kept,
    input logic                   finish,
    input logic    [ RADDR_W-1:0] watch_line,
    input logic    [   BIT_W-1:0] watch_bit
);

  nmb_fail_if fail_in ();
  nmb_bira_if ctl ();

  assign fail_in.valid = fail_valid;
  assign fail_in.fail  = fail;
  assign fail_in.clear = 1'b0;
  assign ctl.start     = start;
  assign ctl.collar    = collar;
  assign ctl.loaded    = loaded;
  assign ctl.kept      = kept;
  assign ctl.finish    = finish;

  nmb_bira u_bira (
      .clk    (clk),
      .rst_n  (rst_n),
      .fail_in(fail_in.analysis),
      .ctl    (ctl.bira)
  );

  // Start in reset, watch one fail point of the solver's choice
  logic               checking = 1'b0;
  logic [RADDR_W-1:0] watch_line_q;
  logic [  BIT_W-1:0] watch_bit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) checking <= 1'b1;
    watch_line_q <= watch_line;
    watch_bit_q  <= watch_bit;
  end

  assume property (@(posedge clk) checking || !rst_n);
  assume property (@(posedge clk) !checking || (watch_line == watch_line_q
                                                && watch_bit == watch_bit_q));
  assume property (@(posedge clk) int'(watch_bit) < MAX_WIDTH);

  // Keep to the job protocol: start is a pulse, and finish closes an open
  // job in a cycle without a fail
  logic job_open;
  logic start_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open <= 1'b0;
      start_q  <= 1'b0;
    end else begin
      start_q <= start;
      if (start) job_open <= 1'b1;
      else if (finish) job_open <= 1'b0;
    end
  end

  assume property (@(posedge clk) !rst_n || !(start && start_q));
  assume property (@(posedge clk) !rst_n || !finish || (job_open && !start && !fail_valid));

  // Decode the spares at job start from the specification's table
  repair_t                  start_alloc;
  logic    [SPARE_ROWS-1:0] row_loaded;
  logic    [SPARE_ROWS-1:0] row_free;
  logic    [SPARE_COLS-1:0] col_loaded;
  logic    [SPARE_COLS-1:0] col_free;

  always_ff @(posedge clk) begin
    if (start) begin
      for (int i = 0; i < SPARE_ROWS; i++) begin
        start_alloc.rows[i].used <= loaded.rows[i].used || kept.rows[i].used;
        start_alloc.rows[i].defective <= loaded.rows[i].defective || kept.rows[i].defective;
        start_alloc.rows[i].row <= (loaded.rows[i].used || loaded.rows[i].defective) ?
            loaded.rows[i].row : kept.rows[i].row;
        row_loaded[i] <= loaded.rows[i].used && !loaded.rows[i].defective
            && !kept.rows[i].defective;
        row_free[i] <= !loaded.rows[i].used && !kept.rows[i].used
            && !loaded.rows[i].defective && !kept.rows[i].defective;
      end
      for (int i = 0; i < SPARE_COLS; i++) begin
        start_alloc.cols[i].used <= loaded.cols[i].used || kept.cols[i].used;
        start_alloc.cols[i].defective <= loaded.cols[i].defective || kept.cols[i].defective;
        start_alloc.cols[i].bit_index <= (loaded.cols[i].used || loaded.cols[i].defective) ?
            loaded.cols[i].bit_index : kept.cols[i].bit_index;
        col_loaded[i] <= loaded.cols[i].used && !loaded.cols[i].defective
            && !kept.cols[i].defective;
        col_free[i] <= !loaded.cols[i].used && !kept.cols[i].used
            && !loaded.cols[i].defective && !kept.cols[i].defective;
      end
    end
  end

  // Count the fails of the job, and note one at the watched point
  logic [4:0] job_fails;
  logic       watch_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      job_fails <= '0;
    end else if (job_open && fail_valid && job_fails != '1) begin
      job_fails <= job_fails + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      watch_seen <= 1'b0;
    end else if (job_open && fail_valid && fail.map[watch_bit]
                 && {fail.addr.bank, fail.addr.row} == watch_line) begin
      watch_seen <= 1'b1;
    end
  end

  // Tell whether a point is repaired by a working spare of the allocation
  // that was not loaded at job start, because a loaded spare's own cells may
  // be what fails
  function automatic logic repaired(repair_t alloc, logic [SPARE_ROWS-1:0] loaded_rows,
                                    logic [SPARE_COLS-1:0] loaded_cols, logic [RADDR_W-1:0] line,
                                    logic [BIT_W-1:0] bit_index);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < SPARE_ROWS; i++) begin
      if (alloc.rows[i].used && !alloc.rows[i].defective && !loaded_rows[i]
          && alloc.rows[i].row == line) begin
        hit = 1'b1;
      end
    end
    for (int i = 0; i < SPARE_COLS; i++) begin
      if (alloc.cols[i].used && !alloc.cols[i].defective && !loaded_cols[i]
          && alloc.cols[i].bit_index == bit_index) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // Check the allocation in the cycle the verdict appears
  logic done_q;
  logic result;

  always_ff @(posedge clk) begin
    done_q <= ctl.done;
  end

  assign result = ctl.done && !done_q;

  logic spares_ok;
  logic points_ok;

  always_comb begin
    spares_ok = 1'b1;
    for (int i = 0; i < SPARE_ROWS; i++) begin
      if (!row_free[i] && (ctl.alloc.rows[i].used != start_alloc.rows[i].used
                           || ctl.alloc.rows[i].row != start_alloc.rows[i].row)) begin
        spares_ok = 1'b0;
      end
      if (!row_loaded[i] && ctl.alloc.rows[i].defective != start_alloc.rows[i].defective) begin
        spares_ok = 1'b0;
      end
      for (int j = i + 1; j < SPARE_ROWS; j++) begin
        if (ctl.alloc.rows[i].used && !ctl.alloc.rows[i].defective && ctl.alloc.rows[j].used
            && !ctl.alloc.rows[j].defective && ctl.alloc.rows[i].row == ctl.alloc.rows[j].row) begin
          spares_ok = 1'b0;
        end
      end
    end
    for (int i = 0; i < SPARE_COLS; i++) begin
      if (!col_free[i] && (ctl.alloc.cols[i].used != start_alloc.cols[i].used
                           || ctl.alloc.cols[i].bit_index != start_alloc.cols[i].bit_index)) begin
        spares_ok = 1'b0;
      end
      if (!col_loaded[i] && ctl.alloc.cols[i].defective != start_alloc.cols[i].defective) begin
        spares_ok = 1'b0;
      end
      for (int j = i + 1; j < SPARE_COLS; j++) begin
        if (ctl.alloc.cols[i].used && !ctl.alloc.cols[i].defective && ctl.alloc.cols[j].used
            && !ctl.alloc.cols[j].defective
            && ctl.alloc.cols[i].bit_index == ctl.alloc.cols[j].bit_index) begin
          spares_ok = 1'b0;
        end
      end
    end
    points_ok = 1'b1;
    for (int p = 0; p < CAM_DEPTH; p++) begin
      if (u_bira.cam_a_valid[p] && !repaired(
              ctl.alloc, row_loaded, col_loaded, u_bira.cam_a_row[p], u_bira.cam_a_col[p]
          )) begin
        points_ok = 1'b0;
      end
    end
  end

  // Count the new spares against the free ones in the cycle the result is
  // registered. A failed analysis keeps taking spares that it does not have,
  // because its state is never read again.
  logic taking;
  int unsigned rows_new;
  int unsigned cols_new;
  int unsigned rows_taken;
  int unsigned cols_taken;
  logic within_left;

  // The state encoding 3 is the solve state
  assign taking = u_bira.state == 2'd3 && u_bira.result_valid && !start;

  always_comb begin
    rows_new = $countones(u_bira.new_row_valid);
    cols_new = $countones(u_bira.new_col_valid);
    rows_taken = $countones(u_bira.mr_a_row_used) + $countones(u_bira.solve_a_row_used);
    cols_taken = $countones(u_bira.mr_a_col_used) + $countones(u_bira.solve_a_col_used);
    within_left = rows_new <= $countones(row_free) && cols_new <= $countones(col_free) &&
        rows_taken <= $countones(row_free) && cols_taken <= $countones(col_free);
  end

  // Name the verdicts checked
  logic repairable;
  logic watch_repaired;

  assign repairable = result && ctl.verdict == VD_REPAIRABLE;
  assign watch_repaired = repaired(ctl.alloc, row_loaded, col_loaded, watch_line, watch_bit);

  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
      a_spares : assert (!result || spares_ok);
      a_within_left : assert (!taking || u_bira.core_a_failed || within_left);
      a_cam_repaired : assert (!repairable || points_ok);
      a_not_clean : assert (!result || !watch_seen || ctl.verdict != VD_CLEAN);
      a_fail_repaired : assert (!repairable || !watch_seen || watch_repaired);
    end
  end

  // Name the registers of the job analysis that the induction reads
  logic                                     failed;
  logic                                     check;
  logic   [  CAM_DEPTH-1:0]                 cam_valid;
  logic   [  CAM_DEPTH-1:0][   RADDR_W-1:0] view_row;
  logic   [  CAM_DEPTH-1:0][     BIT_W-1:0] view_col;
  logic   [  CAM_DEPTH-1:0][ CAM_DEPTH-1:0] view_same_row;
  logic   [  CAM_DEPTH-1:0][ CAM_DEPTH-1:0] view_same_col;
  logic   [  CAM_DEPTH-1:0][   RADDR_W-1:0] held_row;
  logic   [  CAM_DEPTH-1:0][     BIT_W-1:0] held_col;
  logic   [  CAM_DEPTH-1:0][ CAM_DEPTH-1:0] held_same_row;
  logic   [  CAM_DEPTH-1:0][ CAM_DEPTH-1:0] held_same_col;
  logic   [  CAM_DEPTH-1:0]                 written;
  logic   [ SPARE_ROWS-1:0]                 mr_row_used;
  logic   [ SPARE_ROWS-1:0][   RADDR_W-1:0] mr_row_line;
  logic   [ SPARE_COLS-1:0]                 mr_col_used;
  logic   [ SPARE_COLS-1:0][     BIT_W-1:0] mr_col_bit;
  pword_t                                   head;
  logic   [  CAM_DEPTH-1:0]                 row_equal;
  logic   [WORD_POINTS-1:0][ CAM_DEPTH-1:0] col_equal;
  logic   [ SPARE_ROWS-1:0]                 taken_row_equal;
  logic   [WORD_POINTS-1:0][SPARE_COLS-1:0] taken_col_equal;
  logic   [WORD_POINTS-1:0]                 known;

  assign failed          = u_bira.u_core_a.failed;
  assign check           = u_bira.u_core_a.check;
  assign cam_valid       = u_bira.u_core_a.cam_valid;
  assign view_row        = u_bira.u_core_a.view_row;
  assign view_col        = u_bira.u_core_a.view_col;
  assign view_same_row   = u_bira.u_core_a.view_same_row;
  assign view_same_col   = u_bira.u_core_a.view_same_col;
  assign held_row        = u_bira.u_core_a.held_row;
  assign held_col        = u_bira.u_core_a.held_col;
  assign held_same_row   = u_bira.u_core_a.held_same_row;
  assign held_same_col   = u_bira.u_core_a.held_same_col;
  assign written         = u_bira.u_core_a.written;
  assign mr_row_used     = u_bira.u_core_a.mr_row_used;
  assign mr_row_line     = u_bira.u_core_a.mr_row_line;
  assign mr_col_used     = u_bira.u_core_a.mr_col_used;
  assign mr_col_bit      = u_bira.u_core_a.mr_col_bit;
  assign head            = u_bira.u_core_a.head;
  assign row_equal       = u_bira.u_core_a.row_equal;
  assign col_equal       = u_bira.u_core_a.col_equal;
  assign taken_row_equal = u_bira.u_core_a.taken_row_equal;
  assign taken_col_equal = u_bira.u_core_a.taken_col_equal;
  assign known           = u_bira.u_core_a.known;

  // Note the first job since reset
  logic started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else if (start) begin
      started <= 1'b1;
    end
  end

  // Check the start decode against the spare states, and the analysis's own
  // copy of the start state against the harness's
  logic  [SPARE_ROWS-1:0] row_kept;
  word_t                  kept_bits;
  logic                   decode_ok;
  logic                   start_ok;

  always_comb begin
    kept_bits = '0;
    decode_ok = 1'b1;
    for (int i = 0; i < SPARE_ROWS; i++) begin
      row_kept[i] = start_alloc.rows[i].used && !start_alloc.rows[i].defective && !row_loaded[i];
      if (row_free[i] != (!start_alloc.rows[i].used && !start_alloc.rows[i].defective)) begin
        decode_ok = 1'b0;
      end
      if (row_loaded[i] && (!start_alloc.rows[i].used || start_alloc.rows[i].defective)) begin
        decode_ok = 1'b0;
      end
    end
    for (int i = 0; i < SPARE_COLS; i++) begin
      if (start_alloc.cols[i].used && !start_alloc.cols[i].defective && !col_loaded[i]) begin
        kept_bits[start_alloc.cols[i].bit_index] = 1'b1;
      end
      if (col_free[i] != (!start_alloc.cols[i].used && !start_alloc.cols[i].defective)) begin
        decode_ok = 1'b0;
      end
      if (col_loaded[i] && (!start_alloc.cols[i].used || start_alloc.cols[i].defective)) begin
        decode_ok = 1'b0;
      end
    end
    start_ok = decode_ok && u_bira.row_loaded == row_loaded && u_bira.row_free == row_free
        && u_bira.col_loaded == col_loaded && u_bira.col_free == col_free
        && u_bira.start_alloc == start_alloc && u_bira.row_kept == row_kept
        && u_bira.kept_bits == kept_bits && int'(u_bira.cols_free) == $countones(col_free);
  end

  // Keep the word queue in shape, with every bit of its words inside the
  // word. Every stall follows a spare taken, so the queue holds at most one
  // word more than one per row and two per column.
  function automatic logic in_width(pword_t word);
    return (!word.bit_valid[0] || int'(word.bits[0]) < MAX_WIDTH)
        && (!word.bit_valid[1] || int'(word.bits[1]) < MAX_WIDTH);
  endfunction

  logic [  QUEUE_AW:0] level;
  logic [QUEUE_AW-1:0] entry;
  logic                queue_ok;

  assign level = u_bira.u_core_a.level;

  always_comb begin
    queue_ok = int'(level) <= 1 + $countones(mr_row_used) + 2 * $countones(mr_col_used);
    if (u_bira.u_core_a.write_ptr - u_bira.u_core_a.read_ptr != QUEUE_AW'(level)) queue_ok = 1'b0;
    if (u_bira.u_core_a.second_ptr != u_bira.u_core_a.read_ptr + 1'b1) queue_ok = 1'b0;
    if (u_bira.u_core_a.have_word != (level != '0)) queue_ok = 1'b0;
    if (u_bira.u_core_a.queue_empty != (level == '0)) queue_ok = 1'b0;
    if (u_bira.u_core_a.single_word != (level == 1)) queue_ok = 1'b0;
    if (u_bira.u_core_a.several_words != (level > 1)) queue_ok = 1'b0;
    if (level != '0 && head != u_bira.u_core_a.queue[u_bira.u_core_a.read_ptr]) queue_ok = 1'b0;
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      entry = u_bira.u_core_a.read_ptr + QUEUE_AW'(q);
      if ((QUEUE_AW + 1)'(q) < level && !in_width(u_bira.u_core_a.queue[entry])) queue_ok = 1'b0;
    end
    if (u_bira.u_front_a.out_valid && !in_width(u_bira.u_front_a.out_word)) queue_ok = 1'b0;
  end

  // Keep the points distinct, inside the word, off the lines taken or kept
  // and within the spares left, with their pair matrix and the head word's
  // matches in step, as the checker does
  logic points_distinct;
  logic matrix_ok;
  logic lines_ok;
  logic counts_ok;
  logic over;
  logic head_ok;

  always_comb begin
    logic covered;
    logic present;
    points_distinct = 1'b1;
    matrix_ok = 1'b1;
    lines_ok = 1'b1;
    over = 1'b0;
    head_ok = 1'b1;
    for (int i = 0; i < CAM_DEPTH; i++) begin
      for (int j = 0; j < CAM_DEPTH; j++) begin
        if (cam_valid[i] && cam_valid[j]) begin
          if (i != j && view_row[i] == view_row[j] && view_col[i] == view_col[j]) begin
            points_distinct = 1'b0;
          end
          if (view_same_row[i][j] != (view_row[i] == view_row[j])) matrix_ok = 1'b0;
          if (view_same_col[i][j] != (view_col[i] == view_col[j])) matrix_ok = 1'b0;
          if (!written[i] && !written[j]) begin
            if (held_same_row[i][j] != (held_row[i] == held_row[j])) matrix_ok = 1'b0;
            if (held_same_col[i][j] != (held_col[i] == held_col[j])) matrix_ok = 1'b0;
          end
        end
      end
      if (cam_valid[i]) begin
        if (int'(view_col[i]) >= MAX_WIDTH) lines_ok = 1'b0;
        for (int k = 0; k < SPARE_ROWS; k++) begin
          if (mr_row_used[k] && mr_row_line[k] == view_row[i]) lines_ok = 1'b0;
          if (row_kept[k] && start_alloc.rows[k].row == view_row[i]) lines_ok = 1'b0;
        end
        for (int k = 0; k < SPARE_COLS; k++) begin
          if (mr_col_used[k] && mr_col_bit[k] == view_col[i]) lines_ok = 1'b0;
        end
        if (kept_bits[view_col[i]]) lines_ok = 1'b0;
        if ($countones(cam_valid & view_same_row[i]) > int'(u_bira.u_core_a.cols_left)) over = 1'b1;
        if ($countones(cam_valid & view_same_col[i]) > int'(u_bira.u_core_a.rows_left)) over = 1'b1;
        if (row_equal[i] != (view_row[i] == head.line)) head_ok = 1'b0;
        for (int j = 0; j < WORD_POINTS; j++) begin
          if (col_equal[j][i] != (view_col[i] == head.bits[j])) head_ok = 1'b0;
        end
      end
    end
    counts_ok = int'(u_bira.u_core_a.rows_left) + $countones(mr_row_used) == $countones(row_free) &&
        int'(u_bira.u_core_a.cols_left) + $countones(mr_col_used) == $countones(col_free);
    for (int k = 0; k < SPARE_ROWS; k++) begin
      if (mr_row_used[k] && taken_row_equal[k] != (mr_row_line[k] == head.line)) head_ok = 1'b0;
    end
    for (int k = 0; k < SPARE_COLS; k++) begin
      for (int j = 0; j < WORD_POINTS; j++) begin
        if (mr_col_used[k] && taken_col_equal[j][k] != (mr_col_bit[k] == head.bits[j])) begin
          head_ok = 1'b0;
        end
      end
    end
    for (int j = 0; j < WORD_POINTS; j++) begin
      covered = 1'b0;
      present = 1'b0;
      for (int k = 0; k < SPARE_ROWS; k++) begin
        if (mr_row_used[k] && mr_row_line[k] == head.line) covered = 1'b1;
      end
      for (int k = 0; k < SPARE_COLS; k++) begin
        if (mr_col_used[k] && mr_col_bit[k] == head.bits[j]) covered = 1'b1;
      end
      for (int i = 0; i < CAM_DEPTH; i++) begin
        if (cam_valid[i] && view_row[i] == head.line && view_col[i] == head.bits[j]) present = 1'b1;
      end
      if (head.bit_valid[j] && !covered && known[j] != present) head_ok = 1'b0;
    end
  end

  // Follow the watched point from the front end through the word queue into
  // the CAM, or onto a line taken or kept. A word that is not wide holds its
  // failing bits as its lowest and highest.
  function automatic logic holds(pword_t word);
    return word.line == watch_line && (word.wide
                                       || (word.bit_valid[0] && word.bits[0] == watch_bit)
                                       || (word.bit_valid[1] && word.bits[1] == watch_bit));
  endfunction

  logic                tracked;
  logic [QUEUE_AW-1:0] slot;

  always_comb begin
    tracked = u_bira.kept_bits[watch_bit];
    for (int k = 0; k < SPARE_ROWS; k++) begin
      if (mr_row_used[k] && mr_row_line[k] == watch_line) tracked = 1'b1;
      if (u_bira.row_kept[k] && u_bira.start_row_line[k] == watch_line) tracked = 1'b1;
    end
    for (int k = 0; k < SPARE_COLS; k++) begin
      if (mr_col_used[k] && mr_col_bit[k] == watch_bit) tracked = 1'b1;
    end
    for (int i = 0; i < CAM_DEPTH; i++) begin
      if (cam_valid[i] && view_row[i] == watch_line && view_col[i] == watch_bit) tracked = 1'b1;
    end
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      slot = u_bira.u_core_a.read_ptr + QUEUE_AW'(q);
      if ((QUEUE_AW + 1)'(q) < level && holds(u_bira.u_core_a.queue[slot])) begin
        tracked = 1'b1;
      end
    end
    if (u_bira.u_front_a.s1_valid && u_bira.u_front_a.s1_line == watch_line
        && u_bira.u_front_a.s1_map[watch_bit]) begin
      tracked = 1'b1;
    end
    if (u_bira.u_front_a.s2_valid && holds(u_bira.u_front_a.s2_word)) tracked = 1'b1;
    if (u_bira.u_front_a.out_valid && holds(u_bira.u_front_a.out_word)) tracked = 1'b1;
  end

  // Tie the analysis's own registers to the harness. These are needed only
  // to make the properties above inductive. The state encoding 1 is the
  // collect state and 0 the idle state.
  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
      i_job : assert (job_open == (u_bira.state == 2'd1));
      i_started : assert (started || u_bira.state == 2'd0);
      i_seen : assert (!watch_seen || u_bira.seen);
      i_start : assert (!started || start_ok);
      i_queue : assert (!started || failed || queue_ok);
      i_points :
      assert (!started || failed || (points_distinct && matrix_ok && lines_ok
                                                 && counts_ok && (check || !over)));
      i_head : assert (!started || failed || !u_bira.u_core_a.have_word || head_ok);
      i_tracked : assert (!started || failed || !watch_seen || tracked);
    end
  end

  // Reach a repairable verdict with two new spares, one with two points
  // left for the solve, one that repairs a fail on a loaded spare row with
  // the spare column, a verdict of spares exhausted, and a repairable job of
  // 10 fails
  logic rows_fresh;
  logic cols_fresh;
  logic loaded_line_seen;

  assign rows_fresh = ctl.alloc.rows[0].used && !start_alloc.rows[0].used;
  assign cols_fresh = ctl.alloc.cols[0].used && !start_alloc.cols[0].used;
  assign loaded_line_seen = row_loaded[0] && watch_seen && watch_line == start_alloc.rows[0].row;

  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
      c_two_points : cover (repairable && $countones(u_bira.cam_a_valid) == 2 && watch_seen);
      c_both_spares : cover (repairable && rows_fresh && cols_fresh);
      c_loaded_line : cover (repairable && loaded_line_seen);
      c_exhausted : cover (result && ctl.verdict == VD_EXHAUSTED);
      c_long_job : cover (repairable && watch_seen && job_fails >= 5'd10);
    end
  end

endmodule
