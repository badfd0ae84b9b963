// Redundancy analysis checks

module nmb_bira_chk
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_bira_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fail stream and control
    input logic                    fail_valid,
    input logic     [COLLAR_W-1:0] fail_collar,
    input logic                    start,
    input logic     [COLLAR_W-1:0] collar,
    input logic                    finish,
    input logic                    done,
    input verdict_e                verdict,
    input repair_t                 alloc,

    // Start state
    input logic    [SPARE_ROWS-1:0] row_loaded,
    input logic    [SPARE_ROWS-1:0] row_kept,
    input logic    [SPARE_ROWS-1:0] row_free,
    input logic    [SPARE_COLS-1:0] col_loaded,
    input logic    [SPARE_COLS-1:0] col_free,
    input word_t                    kept_bits,
    input repair_t                  start_alloc,

    // Word queues
    input logic              a_push,
    input logic              a_pop,
    input logic [QUEUE_AW:0] a_level,
    input logic              b_push,
    input logic              b_pop,
    input logic [QUEUE_AW:0] b_level,
    input logic              a_empty,
    input logic              a_several,
    input logic              b_empty,
    input logic              b_several,

    // Points and spares of the job's own analysis
    input logic                                  a_failed,
    input logic                                  a_check,
    input logic [  CAM_DEPTH-1:0]                cam_valid,
    input logic [  CAM_DEPTH-1:0][  RADDR_W-1:0] cam_row,
    input logic [  CAM_DEPTH-1:0][    BIT_W-1:0] cam_col,
    input logic [  CAM_DEPTH-1:0][CAM_DEPTH-1:0] same_row,
    input logic [  CAM_DEPTH-1:0][CAM_DEPTH-1:0] same_col,
    input logic [SPARE_CNT_W-1:0]                rows_left,
    input logic [SPARE_CNT_W-1:0]                cols_left,
    input logic [ SPARE_ROWS-1:0]                mr_row_used,
    input logic [ SPARE_ROWS-1:0][  RADDR_W-1:0] mr_row_line,
    input logic [ SPARE_COLS-1:0]                mr_col_used,
    input logic [ SPARE_COLS-1:0][    BIT_W-1:0] mr_col_bit,

    // Head word and its registered matches with the held lines
    input logic                                     have_word,
    input pword_t                                   head,
    input logic   [  CAM_DEPTH-1:0]                 row_equal,
    input logic   [WORD_POINTS-1:0][ CAM_DEPTH-1:0] col_equal,
    input logic   [ SPARE_ROWS-1:0]                 taken_row_equal,
    input logic   [WORD_POINTS-1:0][SPARE_COLS-1:0] taken_col_equal,
    input logic   [WORD_POINTS-1:0]                 known,

    // Failing words and the result being registered
    input logic  [   RADDR_W-1:0] fail_line,
    input word_t                  fail_map,
    input logic                   result_taken,
    input logic  [SPARE_ROWS-1:0] new_row_valid,
    input logic  [SPARE_COLS-1:0] new_col_valid,
    input logic  [SPARE_ROWS-1:0] solve_row_used,
    input logic  [SPARE_COLS-1:0] solve_col_used
);

  // Failures, read by testbenches for their final verdict
  int unsigned failures = 0;

  logic job_open;
  logic waiting;
  logic [COLLAR_W-1:0] job_collar;
  int unsigned since_finish;

  // Track the job between start and finish
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open <= 1'b0;
      waiting  <= 1'b0;
    end else if (start) begin
      job_open <= 1'b1;
      waiting  <= 1'b0;
    end else if (finish) begin
      job_open <= 1'b0;
      waiting  <= 1'b1;
    end else if (done) begin
      waiting <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) job_collar <= collar;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start || !waiting) begin
      since_finish <= 1;
    end else begin
      since_finish <= since_finish + 1;
    end
  end

  // Fails of a job come from its collar, and finish only after them
  a_fail_collar :
  assert property (@(posedge clk) disable iff (!rst_n)
    fail_valid && job_open && !start |-> fail_collar == job_collar)
  else begin
    failures++;
    $error("%m: a_fail_collar");
  end

  a_finish_after_fail :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> !fail_valid && job_open)
  else begin
    failures++;
    $error("%m: a_finish_after_fail");
  end

  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !start)
  else begin
    failures++;
    $error("%m: a_start_pulse");
  end

  // Done protocol
  a_done_reset :
  assert property (@(posedge clk) !rst_n |=> !done)
  else begin
    failures++;
    $error("%m: a_done_reset");
  end

  a_done_falls :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !done)
  else begin
    failures++;
    $error("%m: a_done_falls");
  end

  a_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) done && !start |=> done && $stable(
      verdict
  ) && $stable(
      alloc
  ))
  else begin
    failures++;
    $error("%m: a_done_holds");
  end

  a_done_after_finish :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(done) |-> waiting)
  else begin
    failures++;
    $error("%m: a_done_after_finish");
  end

  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    waiting && !done |-> since_finish < BIRA_SOLVE_CYCLES)
  else begin
    failures++;
    $error("%m: a_done_bound");
  end

  // Word queues never overflow
  a_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    a_push && !a_pop |-> a_level < (QUEUE_AW + 1)'(QUEUE_DEPTH))
  else begin
    failures++;
    $error("%m: a_queue_a");
  end

  a_queue_b :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_push && !b_pop |-> b_level < (QUEUE_AW + 1)'(QUEUE_DEPTH))
  else begin
    failures++;
    $error("%m: a_queue_b");
  end

  // Fill flags agree with the level, since the lookup select relies on them
  a_queue_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    a_empty == (a_level == '0) && a_several == (a_level > 1) &&
    b_empty == (b_level == '0) && b_several == (b_level > 1))
  else begin
    failures++;
    $error("%m: a_queue_flags");
  end

  // Start state: every spare in exactly one state or defective
  a_spare_states :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_open |-> ((row_loaded & row_kept) | (row_loaded & row_free) | (row_kept & row_free)) == '0 &&
      (col_loaded & col_free) == '0)
  else begin
    failures++;
    $error("%m: a_spare_states");
  end

  // CAM invariants: distinct points, none on a line taken in the job,
  // matches in step with the lines, spares never over-counted
  logic cam_ok;
  logic matches_ok;
  logic lines_ok;
  logic counts_ok;

  always_comb begin
    cam_ok     = 1'b1;
    matches_ok = 1'b1;
    lines_ok   = 1'b1;
    for (int i = 0; i < CAM_DEPTH; i++) begin
      for (int j = 0; j < CAM_DEPTH; j++) begin
        if (cam_valid[i] && cam_valid[j]) begin
          if (i != j && cam_row[i] == cam_row[j] && cam_col[i] == cam_col[j]) cam_ok = 1'b0;
          if (same_row[i][j] != (cam_row[i] == cam_row[j])) matches_ok = 1'b0;
          if (same_col[i][j] != (cam_col[i] == cam_col[j])) matches_ok = 1'b0;
        end
      end
      for (int k = 0; k < SPARE_ROWS; k++) begin
        if (cam_valid[i] && mr_row_used[k] && mr_row_line[k] == cam_row[i]) lines_ok = 1'b0;
        if (cam_valid[i] && row_kept[k] && start_alloc.rows[k].row == cam_row[i]) lines_ok = 1'b0;
      end
      if (cam_valid[i] && kept_bits[cam_col[i]]) lines_ok = 1'b0;
      for (int k = 0; k < SPARE_COLS; k++) begin
        if (cam_valid[i] && mr_col_used[k] && mr_col_bit[k] == cam_col[i]) lines_ok = 1'b0;
      end
    end
    counts_ok = (32'(rows_left) + 32'($countones(mr_row_used)) == 32'($countones(row_free))) &&
        (32'(cols_left) + 32'($countones(mr_col_used)) == 32'($countones(col_free)));
  end

  a_cam_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !a_failed |-> cam_ok)
  else begin
    failures++;
    $error("%m: a_cam_distinct");
  end

  a_cam_matches :
  assert property (@(posedge clk) disable iff (!rst_n) !a_failed |-> matches_ok)
  else begin
    failures++;
    $error("%m: a_cam_matches");
  end

  a_cam_uncovered :
  assert property (@(posedge clk) disable iff (!rst_n) job_open && !a_failed |-> lines_ok)
  else begin
    failures++;
    $error("%m: a_cam_uncovered");
  end

  a_spare_count :
  assert property (@(posedge clk) disable iff (!rst_n) job_open && !a_failed |-> counts_ok)
  else begin
    failures++;
    $error("%m: a_spare_count");
  end

  // Between allocations no line holds more points than its spares left
  logic a_over;

  always_comb begin
    a_over = 1'b0;
    for (int i = 0; i < CAM_DEPTH; i++) begin
      if (cam_valid[i] && $countones(cam_valid & same_row[i]) > 32'(cols_left)) a_over = 1'b1;
      if (cam_valid[i] && $countones(cam_valid & same_col[i]) > 32'(rows_left)) a_over = 1'b1;
    end
  end

  a_within_limits :
  assert property (@(posedge clk) disable iff (!rst_n) !a_check && !a_failed |-> !a_over)
  else begin
    failures++;
    $error("%m: a_within_limits");
  end

  // A cascade is finished within one cycle per spare, after waiting at most
  // one cycle for a point write
  a_cascade_ends :
  assert property (@(posedge clk) disable iff (!rst_n || start) a_check [* (STEPS + 3)] |-> 1'b0)
  else begin
    failures++;
    $error("%m: a_cascade_ends");
  end

  // The registered matches of the head word agree with the held lines
  logic equal_ok;

  always_comb begin
    equal_ok = 1'b1;
    for (int i = 0; i < CAM_DEPTH; i++) begin
      if (cam_valid[i] && row_equal[i] != (cam_row[i] == head.line)) equal_ok = 1'b0;
      for (int j = 0; j < WORD_POINTS; j++) begin
        if (cam_valid[i] && col_equal[j][i] != (cam_col[i] == head.bits[j])) equal_ok = 1'b0;
      end
    end
    for (int k = 0; k < SPARE_ROWS; k++) begin
      if (mr_row_used[k] && taken_row_equal[k] != (mr_row_line[k] == head.line)) equal_ok = 1'b0;
    end
    for (int k = 0; k < SPARE_COLS; k++) begin
      for (int j = 0; j < WORD_POINTS; j++) begin
        if (mr_col_used[k] && taken_col_equal[j][k] != (mr_col_bit[k] == head.bits[j])) begin
          equal_ok = 1'b0;
        end
      end
    end
  end

  a_head_matches :
  assert property (@(posedge clk) disable iff (!rst_n) have_word && !a_failed |-> equal_ok)
  else begin
    failures++;
    $error("%m: a_head_matches");
  end

  // The registered lookup of each uncovered point of the head word agrees
  // with the CAM
  logic known_ok;

  always_comb begin
    logic covered;
    logic present;
    known_ok = 1'b1;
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
        if (cam_valid[i] && cam_row[i] == head.line && cam_col[i] == head.bits[j]) present = 1'b1;
      end
      if (head.bit_valid[j] && !covered && known[j] != present) known_ok = 1'b0;
    end
  end

  a_head_known :
  assert property (@(posedge clk) disable iff (!rst_n) have_word && !a_failed |-> known_ok)
  else begin
    failures++;
    $error("%m: a_head_known");
  end

  // A repair never condemns a kept or new spare, and keeps every spare in use
  logic alloc_ok;

  always_comb begin
    alloc_ok = 1'b1;
    for (int i = 0; i < SPARE_ROWS; i++) begin
      if (!row_loaded[i] && alloc.rows[i].defective != start_alloc.rows[i].defective)
        alloc_ok = 1'b0;
      if (start_alloc.rows[i].used && !alloc.rows[i].used) alloc_ok = 1'b0;
      if (!row_free[i] && alloc.rows[i].row != start_alloc.rows[i].row) alloc_ok = 1'b0;
    end
    for (int i = 0; i < SPARE_COLS; i++) begin
      if (!col_loaded[i] && alloc.cols[i].defective != start_alloc.cols[i].defective)
        alloc_ok = 1'b0;
      if (start_alloc.cols[i].used && !alloc.cols[i].used) alloc_ok = 1'b0;
      if (!col_free[i] && alloc.cols[i].bit_index != start_alloc.cols[i].bit_index) alloc_ok = 1'b0;
    end
  end

  a_alloc_keeps :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(done) |-> alloc_ok)
  else begin
    failures++;
    $error("%m: a_alloc_keeps");
  end

  a_alloc_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      done
  ) && verdict != VD_REPAIRABLE |-> alloc == start_alloc)
  else begin
    failures++;
    $error("%m: a_alloc_unchanged");
  end

  // New spares never outnumber the free ones at job start
  int unsigned rows_taken;
  int unsigned cols_taken;
  logic within_left;

  always_comb begin
    rows_taken = $countones(mr_row_used) + $countones(solve_row_used);
    cols_taken = $countones(mr_col_used) + $countones(solve_col_used);
    within_left = $countones(new_row_valid) <= $countones(row_free) &&
        $countones(new_col_valid) <= $countones(col_free) &&
        rows_taken <= $countones(row_free) && cols_taken <= $countones(col_free);
  end

  a_within_left :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_taken && !start && !a_failed |-> within_left)
  else begin
    failures++;
    $error("%m: a_within_left");
  end

  // No line takes two working spares
  logic lines_once;

  always_comb begin
    lines_once = 1'b1;
    for (int i = 0; i < SPARE_ROWS; i++) begin
      for (int j = i + 1; j < SPARE_ROWS; j++) begin
        if (alloc.rows[i].used && !alloc.rows[i].defective && alloc.rows[j].used &&
            !alloc.rows[j].defective && alloc.rows[i].row == alloc.rows[j].row) begin
          lines_once = 1'b0;
        end
      end
    end
    for (int i = 0; i < SPARE_COLS; i++) begin
      for (int j = i + 1; j < SPARE_COLS; j++) begin
        if (alloc.cols[i].used && !alloc.cols[i].defective && alloc.cols[j].used &&
            !alloc.cols[j].defective && alloc.cols[i].bit_index == alloc.cols[j].bit_index) begin
          lines_once = 1'b0;
        end
      end
    end
  end

  a_lines_once :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(done) |-> lines_once)
  else begin
    failures++;
    $error("%m: a_lines_once");
  end

  // Tell whether a point is repaired by a working spare that was not loaded
  // at job start, because a loaded spare's own cells may be what fails
  function automatic logic repaired(repair_t allocation, logic [RADDR_W-1:0] line,
                                    logic [BIT_W-1:0] bit_index);
    for (int i = 0; i < SPARE_ROWS; i++) begin
      if (allocation.rows[i].used && !allocation.rows[i].defective && !row_loaded[i] &&
          allocation.rows[i].row == line) begin
        return 1'b1;
      end
    end
    for (int i = 0; i < SPARE_COLS; i++) begin
      if (allocation.cols[i].used && !allocation.cols[i].defective && !col_loaded[i] &&
          allocation.cols[i].bit_index == bit_index) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Keep the failing words of the job
  logic [RADDR_W-1:0] job_lines  [$];
  word_t              job_maps   [$];
  logic               job_failing;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      job_lines.delete();
      job_maps.delete();
      job_failing <= 1'b0;
    end else if (job_open && fail_valid && fail_map != '0) begin
      job_lines.push_back(fail_line);
      job_maps.push_back(fail_map);
      job_failing <= 1'b1;
    end
  end

  // A job with a failing bit is never clean
  a_not_clean :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(done) && job_failing |->
    verdict != VD_CLEAN)
  else begin
    failures++;
    $error("%m: a_not_clean");
  end

  // Check every CAM point and every failing bit of the job when a
  // repairable verdict appears
  logic result_rise;
  logic done_q;
  logic cam_repaired;
  logic fails_repaired;

  always_ff @(posedge clk) begin
    done_q <= done;
  end

  assign result_rise = done && !done_q;

  always_comb begin
    cam_repaired   = 1'b1;
    fails_repaired = 1'b1;
    if (result_rise && verdict == VD_REPAIRABLE) begin
      for (int p = 0; p < CAM_DEPTH; p++) begin
        if (cam_valid[p] && !repaired(alloc, cam_row[p], cam_col[p])) cam_repaired = 1'b0;
      end
      for (int w = 0; w < job_maps.size(); w++) begin
        for (int b = 0; b < MAX_WIDTH; b++) begin
          if (job_maps[w][b] && !repaired(alloc, job_lines[w], BIT_W'(b))) begin
            fails_repaired = 1'b0;
          end
        end
      end
    end
  end

  a_cam_repaired :
  assert property (@(posedge clk) disable iff (!rst_n) cam_repaired)
  else begin
    failures++;
    $error("%m: a_cam_repaired");
  end

  a_fails_repaired :
  assert property (@(posedge clk) disable iff (!rst_n) fails_repaired)
  else begin
    failures++;
    $error("%m: a_fails_repaired");
  end

endmodule

bind nmb_bira nmb_bira_chk u_bira_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .fail_valid     (fail_in.valid),
    .fail_collar    (fail_in.fail.collar),
    .start          (ctl.start),
    .collar         (ctl.collar),
    .finish         (ctl.finish),
    .done           (ctl.done),
    .verdict        (ctl.verdict),
    .alloc          (ctl.alloc),
    .row_loaded     (row_loaded),
    .row_kept       (row_kept),
    .row_free       (row_free),
    .col_loaded     (col_loaded),
    .kept_bits      (kept_bits),
    .col_free       (col_free),
    .start_alloc    (start_alloc),
    .a_push         (u_core_a.in_valid),
    .a_pop          (u_core_a.take_word),
    .a_level        (u_core_a.level),
    .b_push         (u_core_b.in_valid),
    .b_pop          (u_core_b.take_word),
    .b_level        (u_core_b.level),
    .a_empty        (u_core_a.queue_empty),
    .a_several      (u_core_a.several_words),
    .b_empty        (u_core_b.queue_empty),
    .b_several      (u_core_b.several_words),
    .a_failed       (u_core_a.failed),
    .a_check        (u_core_a.check),
    .cam_valid      (u_core_a.cam_valid),
    .cam_row        (u_core_a.view_row),
    .cam_col        (u_core_a.view_col),
    .same_row       (u_core_a.view_same_row),
    .same_col       (u_core_a.view_same_col),
    .rows_left      (u_core_a.rows_left),
    .cols_left      (u_core_a.cols_left),
    .mr_row_used    (u_core_a.mr_row_used),
    .mr_row_line    (u_core_a.mr_row_line),
    .mr_col_used    (u_core_a.mr_col_used),
    .mr_col_bit     (u_core_a.mr_col_bit),
    .have_word      (u_core_a.have_word),
    .head           (u_core_a.head),
    .row_equal      (u_core_a.row_equal),
    .col_equal      (u_core_a.col_equal),
    .taken_row_equal(u_core_a.taken_row_equal),
    .taken_col_equal(u_core_a.taken_col_equal),
    .known          (u_core_a.known),
    .fail_line      (fail_line),
    .fail_map       (fail_in.fail.map),
    .result_taken   (state == ST_SOLVE && result_valid),
    .new_row_valid  (new_row_valid),
    .new_col_valid  (new_col_valid),
    .solve_row_used (solve_a_row_used),
    .solve_col_used (solve_a_col_used)
);
