// Must-repair allocation and fail-address CAM

module nmb_bira_core
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_bira_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Free spares at job start, valid with clear
    input logic [SPARE_CNT_W-1:0] rows_free,
    input logic [SPARE_CNT_W-1:0] cols_free,

    // Words from the front end, one per cycle, never refused
    input logic   in_valid,
    input pword_t in_word,

    output logic idle,
    output logic failed,

    // Points left and spares taken, stable once idle
    output logic [  CAM_DEPTH-1:0]                cam_valid,
    output logic [  CAM_DEPTH-1:0][  RADDR_W-1:0] cam_row,
    output logic [  CAM_DEPTH-1:0][    BIT_W-1:0] cam_col,
    output logic [  CAM_DEPTH-1:0][CAM_DEPTH-1:0] same_row,
    output logic [  CAM_DEPTH-1:0][CAM_DEPTH-1:0] same_col,
    output logic [SPARE_CNT_W-1:0]                rows_left,
    output logic [SPARE_CNT_W-1:0]                cols_left,
    output logic [ SPARE_ROWS-1:0]                mr_row_used,
    output logic [ SPARE_ROWS-1:0][  RADDR_W-1:0] mr_row_line,
    output logic [ SPARE_COLS-1:0]                mr_col_used,
    output logic [ SPARE_COLS-1:0][    BIT_W-1:0] mr_col_bit
);

  // Word queue
  pword_t [QUEUE_DEPTH-1:0] queue;
  logic [QUEUE_AW-1:0] write_ptr;
  logic [QUEUE_AW-1:0] read_ptr;
  logic [QUEUE_AW:0] level;
  logic have_word;
  logic take_word;
  logic [QUEUE_AW-1:0] next_read_ptr;
  pword_t next_head;
  pword_t head;

  // Compares of the head word with the held lines, one cycle ahead
  logic line_repeat;
  logic [WORD_POINTS-1:0][WORD_POINTS-1:0] bit_repeat;
  logic [CAM_DEPTH-1:0] row_match_next;
  logic [WORD_POINTS-1:0][CAM_DEPTH-1:0] col_match_next;
  logic [SPARE_ROWS-1:0] taken_row_match_next;
  logic [WORD_POINTS-1:0][SPARE_COLS-1:0] taken_col_match_next;
  logic [CAM_DEPTH-1:0] row_equal_next;
  logic [WORD_POINTS-1:0][CAM_DEPTH-1:0] col_equal_next;
  logic [SPARE_ROWS-1:0] taken_row_equal_next;
  logic [WORD_POINTS-1:0][SPARE_COLS-1:0] taken_col_equal_next;
  logic [CAM_DEPTH-1:0] row_equal;
  logic [WORD_POINTS-1:0][CAM_DEPTH-1:0] col_equal;
  logic [SPARE_ROWS-1:0] taken_row_equal;
  logic [WORD_POINTS-1:0][SPARE_COLS-1:0] taken_col_equal;

  // Cascade from the registered CAM
  logic [CAM_DEPTH-1:0][POINT_CNT_W-1:0] row_count;
  logic [CAM_DEPTH-1:0][POINT_CNT_W-1:0] col_count;
  logic [CAM_DEPTH-1:0] row_over;
  logic [CAM_DEPTH-1:0] col_over;
  logic [CAM_DEPTH-1:0] row_pick;
  logic [CAM_DEPTH-1:0] col_pick;
  logic [CAM_DEPTH-1:0] row_clear;
  logic [CAM_DEPTH-1:0] col_clear;
  logic check;
  logic pending;
  logic cascade_row;
  logic [RADDR_W-1:0] cascade_line;
  logic [BIT_W-1:0] cascade_bit;
  logic [CAM_DEPTH-1:0] cascade_clear;

  // Head word against the CAM and the lines taken
  logic use_word;
  logic row_taken;
  logic [WORD_POINTS-1:0] bit_taken;
  logic [WORD_POINTS-1:0] live;
  logic [CAM_DEPTH-1:0] row_hit;
  logic [WORD_POINTS-1:0][CAM_DEPTH-1:0] col_hit;
  logic [WORD_POINTS-1:0] known;
  logic [WORD_POINTS-1:0] fresh;
  logic [POINT_CNT_W-1:0] row_points;
  logic need_row;
  logic [WORD_POINTS-1:0] point;
  logic [WORD_POINTS-1:0][POINT_CNT_W-1:0] col_points;
  logic [WORD_POINTS-1:0] need_col;
  logic [WORD_POINTS-1:0] insert;

  // Allocation and CAM update
  logic alloc_row;
  logic [RADDR_W-1:0] alloc_line;
  logic [SPARE_CNT_W-1:0] alloc_cols;
  logic [WORD_POINTS-1:0][BIT_W-1:0] alloc_bit;
  logic [WORD_POINTS-1:0][WORD_POINTS-1:0] alloc_repeat;
  logic [CAM_DEPTH-1:0] word_clear;
  logic [CAM_DEPTH-1:0] clear_mask;
  logic [CAM_DEPTH-1:0] free_slots;
  logic [WORD_POINTS-1:0] ins_valid;
  logic [WORD_POINTS-1:0][CAM_DEPTH-1:0] ins_slot;
  logic [WORD_POINTS-1:0][RADDR_W-1:0] ins_row;
  logic [WORD_POINTS-1:0][BIT_W-1:0] ins_col;
  logic [WORD_POINTS-1:0][CAM_DEPTH-1:0] ins_col_hit;
  logic [WORD_POINTS-1:0][WORD_POINTS-1:0] ins_repeat;
  logic [SPARE_ROWS-1:0] row_write;
  logic [WORD_POINTS-1:0][SPARE_COLS-1:0] col_write;
  logic no_room;
  logic short_rows;
  logic short_cols;
  logic commit;

  function automatic logic [CAM_DEPTH-1:0] first_one(logic [CAM_DEPTH-1:0] vector);
    logic [CAM_DEPTH-1:0] onehot;
    onehot = '0;
    for (int i = CAM_DEPTH - 1; i >= 0; i--) begin
      if (vector[i]) onehot = CAM_DEPTH'(1) << i;
    end
    return onehot;
  endfunction

  // Queue the words
  assign have_word = (level != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      level     <= '0;
    end else begin
      if (in_valid) write_ptr <= write_ptr + 1'b1;
      if (take_word) read_ptr <= read_ptr + 1'b1;
      level <= level + (QUEUE_AW + 1)'(in_valid) - (QUEUE_AW + 1)'(take_word);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) queue[write_ptr] <= in_word;
  end

  // Copy the oldest word into a register of its own, so that the read pointer
  // does not fan out into the compare with the CAM. A word that arrives at an
  // empty queue is copied from the input.
  assign next_read_ptr = take_word ? read_ptr + 1'b1 : read_ptr;
  assign next_head = (level == (QUEUE_AW + 1)'(take_word)) ? in_word : queue[next_read_ptr];

  always_ff @(posedge clk) begin
    head <= next_head;
  end

  // Compare the next head word with every held line and with the lines that
  // this cycle may write, then keep the matches that apply after the writes.
  // The must-repair decision thus starts from registered matches.
  always_comb begin
    line_repeat = (head.line == next_head.line);
    for (int a = 0; a < WORD_POINTS; a++) begin
      for (int j = 0; j < WORD_POINTS; j++) begin
        bit_repeat[a][j] = (head.bits[a] == next_head.bits[j]);
      end
    end
    for (int i = 0; i < CAM_DEPTH; i++) begin
      row_match_next[i] = (cam_row[i] == next_head.line);
      for (int j = 0; j < WORD_POINTS; j++) begin
        col_match_next[j][i] = (cam_col[i] == next_head.bits[j]);
      end
    end
    for (int k = 0; k < SPARE_ROWS; k++) begin
      taken_row_match_next[k] = (mr_row_line[k] == next_head.line);
    end
    for (int j = 0; j < WORD_POINTS; j++) begin
      for (int k = 0; k < SPARE_COLS; k++) begin
        taken_col_match_next[j][k] = (mr_col_bit[k] == next_head.bits[j]);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < CAM_DEPTH; i++) begin
      row_equal_next[i] = (ins_slot[0][i] || ins_slot[1][i]) ? line_repeat : row_match_next[i];
      for (int j = 0; j < WORD_POINTS; j++) begin
        if (ins_slot[0][i]) col_equal_next[j][i] = ins_repeat[0][j];
        else if (ins_slot[1][i]) col_equal_next[j][i] = ins_repeat[1][j];
        else col_equal_next[j][i] = col_match_next[j][i];
      end
    end
    for (int k = 0; k < SPARE_ROWS; k++) begin
      if (!row_write[k]) taken_row_equal_next[k] = taken_row_match_next[k];
      else if (check) taken_row_equal_next[k] = ((row_pick & row_match_next) != '0);
      else taken_row_equal_next[k] = line_repeat;
    end
    for (int j = 0; j < WORD_POINTS; j++) begin
      for (int k = 0; k < SPARE_COLS; k++) begin
        if (col_write[0][k]) taken_col_equal_next[j][k] = alloc_repeat[0][j];
        else if (col_write[1][k]) taken_col_equal_next[j][k] = alloc_repeat[1][j];
        else taken_col_equal_next[j][k] = taken_col_match_next[j][k];
      end
    end
  end

  always_ff @(posedge clk) begin
    row_equal       <= row_equal_next;
    col_equal       <= col_equal_next;
    taken_row_equal <= taken_row_equal_next;
    taken_col_equal <= taken_col_equal_next;
  end

  // Find lines that must take a spare after an allocation
  always_comb begin
    for (int i = 0; i < CAM_DEPTH; i++) begin
      row_count[i] = POINT_CNT_W'($countones(cam_valid & same_row[i]));
      col_count[i] = POINT_CNT_W'($countones(cam_valid & same_col[i]));
      row_over[i]  = cam_valid[i] && (row_count[i] > POINT_CNT_W'(cols_left));
      col_over[i]  = cam_valid[i] && (col_count[i] > POINT_CNT_W'(rows_left));
    end
  end

  assign pending     = check && !failed && ((row_over != '0) || (col_over != '0));
  assign cascade_row = (row_over != '0);

  // Pick the first row and the first column above the limit apart, so that
  // the choice between them selects only the cleared points and not the wide
  // CAM multiplexers
  assign row_pick    = first_one(row_over);
  assign col_pick    = first_one(col_over);

  always_comb begin
    cascade_line = '0;
    cascade_bit  = '0;
    row_clear    = '0;
    col_clear    = '0;
    for (int i = 0; i < CAM_DEPTH; i++) begin
      if (row_pick[i]) begin
        cascade_line = cam_row[i];
        row_clear    = same_row[i];
      end
      if (col_pick[i]) begin
        cascade_bit = cam_col[i];
        col_clear   = same_col[i];
      end
    end
    cascade_clear = cam_valid & (cascade_row ? row_clear : col_clear);
  end

  // Look for lines above the limit in the cycle after every allocation, and
  // take no word in that cycle. Between allocations no line can be above it,
  // so the word path never waits for the cascade test.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      check <= 1'b0;
    end else begin
      check <= commit && (alloc_row || (alloc_cols != '0));
    end
  end

  assign take_word = have_word && (failed || !check);
  assign use_word  = take_word && !failed;

  // Drop the word or its bits on lines taken in this job
  always_comb begin
    row_taken = ((mr_row_used & taken_row_equal) != '0);
    for (int j = 0; j < WORD_POINTS; j++) begin
      bit_taken[j] = ((mr_col_used & taken_col_equal[j]) != '0);
      live[j] = head.bit_valid[j] && !bit_taken[j];
    end
  end

  // Match the word's line and bits with the held points
  always_comb begin
    row_hit = cam_valid & row_equal;
    for (int j = 0; j < WORD_POINTS; j++) begin
      col_hit[j] = cam_valid & col_equal[j];
      known[j]   = ((row_hit & col_hit[j]) != '0);
      fresh[j]   = live[j] && !known[j];
    end
  end

  // Apply the row test, then the column test to each new point
  always_comb begin
    row_points = POINT_CNT_W'($countones(row_hit)) + POINT_CNT_W'(fresh[0]) +
        POINT_CNT_W'(fresh[1]);
    need_row = !row_taken && (head.wide || (row_points > POINT_CNT_W'(cols_left)));
    for (int j = 0; j < WORD_POINTS; j++) begin
      point[j]      = fresh[j] && !row_taken && !need_row;
      col_points[j] = POINT_CNT_W'($countones(col_hit[j])) + 1'b1;
      need_col[j]   = point[j] && (col_points[j] > POINT_CNT_W'(rows_left));
      insert[j]     = point[j] && !need_col[j];
    end
  end

  // Clear the points on the lines that the word takes
  always_comb begin
    word_clear = need_row ? row_hit : '0;
    for (int j = 0; j < WORD_POINTS; j++) begin
      if (need_col[j]) word_clear = word_clear | col_hit[j];
    end
  end

  // Choose the allocations of this cycle
  always_comb begin
    alloc_row    = 1'b0;
    alloc_line   = head.line;
    alloc_cols   = '0;
    alloc_bit    = '0;
    alloc_repeat = '0;
    clear_mask   = '0;
    if (check) begin
      if (pending && cascade_row) begin
        alloc_row  = 1'b1;
        alloc_line = cascade_line;
      end else if (pending) begin
        alloc_cols   = SPARE_CNT_W'(1);
        alloc_bit[0] = cascade_bit;
        for (int j = 0; j < WORD_POINTS; j++) begin
          alloc_repeat[0][j] = ((col_pick & col_match_next[j]) != '0);
        end
      end
      if (pending) clear_mask = cascade_clear;
    end else if (use_word) begin
      alloc_row  = need_row;
      clear_mask = word_clear;
      for (int j = WORD_POINTS - 1; j >= 0; j--) begin
        if (need_col[j]) begin
          alloc_bit[1]    = alloc_bit[0];
          alloc_bit[0]    = head.bits[j];
          alloc_repeat[1] = alloc_repeat[0];
          alloc_repeat[0] = bit_repeat[j];
          alloc_cols      = alloc_cols + 1'b1;
        end
      end
    end
  end

  assign short_rows = alloc_row && (rows_left == '0);
  assign short_cols = (alloc_cols > cols_left);

  // Place new points in free slots, counting slots that the word frees. A
  // cascade cycle inserts nothing, so its clear is left out of this path.
  assign free_slots = ~cam_valid | word_clear;

  always_comb begin
    ins_valid   = '0;
    ins_row     = '0;
    ins_col     = '0;
    ins_col_hit = '0;
    ins_repeat  = '0;
    for (int j = WORD_POINTS - 1; j >= 0; j--) begin
      if (use_word && insert[j]) begin
        ins_valid[1]   = ins_valid[0];
        ins_col[1]     = ins_col[0];
        ins_col_hit[1] = ins_col_hit[0];
        ins_repeat[1]  = ins_repeat[0];
        ins_valid[0]   = 1'b1;
        ins_col[0]     = head.bits[j];
        ins_col_hit[0] = col_hit[j];
        ins_repeat[0]  = bit_repeat[j];
      end
    end
    ins_row[0]  = head.line;
    ins_row[1]  = head.line;
    ins_slot[0] = ins_valid[0] ? first_one(free_slots) : '0;
    ins_slot[1] = ins_valid[1] ? first_one(free_slots & ~first_one(free_slots)) : '0;
  end

  assign no_room = (ins_valid[0] && ins_slot[0] == '0) || (ins_valid[1] && ins_slot[1] == '0);

  // Record failure: a must-repair line with no spare left, or a full CAM
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      failed <= 1'b0;
    end else if ((pending || use_word) && (short_rows || short_cols || no_room)) begin
      failed <= 1'b1;
    end
  end

  // Update the state in every cycle that takes a word or a cascade step. After
  // a failure the state is never read again, so the update is not held back
  // for the failure test, which is the latest signal of the stage.
  assign commit = pending || use_word;

  always_comb begin
    for (int k = 0; k < SPARE_ROWS; k++) begin
      row_write[k] = commit && alloc_row &&
          (SPARE_CNT_W'(k) == SPARE_CNT_W'($countones(mr_row_used)));
    end
    for (int k = 0; k < SPARE_COLS; k++) begin
      col_write[0][k] = commit && (alloc_cols != '0) &&
          (SPARE_CNT_W'(k) == SPARE_CNT_W'($countones(mr_col_used)));
      col_write[1][k] = commit && (alloc_cols > SPARE_CNT_W'(1)) &&
          (SPARE_CNT_W'(k) == SPARE_CNT_W'($countones(mr_col_used)) + 1'b1);
    end
  end

  // Take spares
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mr_row_used <= '0;
      mr_col_used <= '0;
      rows_left   <= '0;
      cols_left   <= '0;
    end else if (clear) begin
      mr_row_used <= '0;
      mr_col_used <= '0;
      rows_left   <= rows_free;
      cols_left   <= cols_free;
    end else if (commit) begin
      for (int k = 0; k < SPARE_ROWS; k++) begin
        if (alloc_row && SPARE_CNT_W'(k) == SPARE_CNT_W'($countones(mr_row_used))) begin
          mr_row_used[k] <= 1'b1;
        end
      end
      for (int k = 0; k < SPARE_COLS; k++) begin
        if (SPARE_CNT_W'(k) >= SPARE_CNT_W'($countones(
                mr_col_used
            )) && SPARE_CNT_W'(k) < SPARE_CNT_W'($countones(
                mr_col_used
            )) + alloc_cols) begin
          mr_col_used[k] <= 1'b1;
        end
      end
      rows_left <= rows_left - SPARE_CNT_W'(alloc_row);
      cols_left <= cols_left - alloc_cols;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < SPARE_ROWS; k++) begin
      if (row_write[k]) mr_row_line[k] <= alloc_line;
    end
    for (int k = 0; k < SPARE_COLS; k++) begin
      if (col_write[0][k]) mr_col_bit[k] <= alloc_bit[0];
      else if (col_write[1][k]) mr_col_bit[k] <= alloc_bit[1];
    end
  end

  // Update the points
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cam_valid <= '0;
    end else if (commit) begin
      cam_valid <= (cam_valid & ~clear_mask) | ins_slot[0] | ins_slot[1];
    end
  end

  // Write the new points. A slot is chosen only for a word that is taken, so
  // the writes need not wait for the cascade's share of commit.
  always_ff @(posedge clk) begin
    for (int s = 0; s < CAM_DEPTH; s++) begin
      for (int n = 0; n < WORD_POINTS; n++) begin
        if (ins_slot[n][s]) begin
          cam_row[s] <= ins_row[n];
          cam_col[s] <= ins_col[n];
        end
      end
    end
  end

  // Keep the pairwise line matches of the points, written for every pair
  // that includes a new point
  always_ff @(posedge clk) begin
    for (int s = 0; s < CAM_DEPTH; s++) begin
      for (int x = 0; x < CAM_DEPTH; x++) begin
        if (ins_slot[0][s] || ins_slot[1][s]) begin
          same_row[s][x] <= row_hit[x] || ins_slot[0][x] || ins_slot[1][x];
          same_col[s][x] <= (ins_slot[0][s] ? ins_col_hit[0][x] : ins_col_hit[1][x]) || (s == x);
        end else if (ins_slot[0][x] || ins_slot[1][x]) begin
          same_row[s][x] <= row_hit[s];
          same_col[s][x] <= ins_slot[0][x] ? ins_col_hit[0][s] : ins_col_hit[1][s];
        end
      end
    end
  end

  assign idle = !have_word && (failed || !check);

endmodule
