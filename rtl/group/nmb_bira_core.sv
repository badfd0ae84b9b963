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
  logic [QUEUE_AW:0] level_next;
  logic have_word;
  logic take_word;
  logic [QUEUE_AW-1:0] second_ptr;
  logic single_word;
  logic queue_empty;
  logic several_words;
  logic lookup_take;
  pword_t head_kept;
  pword_t head_second;
  pword_t next_head;
  pword_t head;

  // Compares of the head word with the held lines, one cycle ahead
  typedef struct packed {
    logic                                    line_repeat;
    logic [WORD_POINTS-1:0][WORD_POINTS-1:0] bit_repeat;
    logic [CAM_DEPTH-1:0]                    row_match;
    logic [WORD_POINTS-1:0][CAM_DEPTH-1:0]   col_match;
    logic [SPARE_ROWS-1:0]                   taken_row_match;
    logic [WORD_POINTS-1:0][SPARE_COLS-1:0]  taken_col_match;
  } lookup_t;

  pword_t [2:0] candidate;
  lookup_t [2:0] lookup;
  lookup_t lookup_kept;
  lookup_t lookup_second;
  lookup_t lookup_next;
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
  (* keep *) logic [CAM_DEPTH-1:0] count_valid;
  logic [CAM_DEPTH-1:0] row_over;
  logic [CAM_DEPTH-1:0] col_over;
  logic [CAM_DEPTH-1:0] row_pick;
  logic [CAM_DEPTH-1:0] col_pick;
  logic [CAM_DEPTH-1:0] row_clear;
  logic [CAM_DEPTH-1:0] col_clear;
  logic check;
  logic check_next;
  logic failed_next;
  logic writing;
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
  logic [WORD_POINTS-1:0] known_next;
  logic [WORD_POINTS-1:0] known;
  logic [WORD_POINTS-1:0] fresh;
  logic row_two;
  logic [WORD_POINTS:0][WORD_POINTS:0] full_after;
  logic [WORD_POINTS:0] row_full;
  logic row_over_word;
  logic need_row;
  logic [WORD_POINTS-1:0] point;
  logic [WORD_POINTS-1:0] col_filled;
  logic [WORD_POINTS-1:0] need_col;
  logic [WORD_POINTS-1:0] insert;

  // Allocation and CAM update
  logic [RADDR_W-1:0] alloc_line;
  logic [WORD_POINTS-1:0][BIT_W-1:0] alloc_bit;
  logic [WORD_POINTS-1:0][WORD_POINTS-1:0] alloc_repeat;
  logic [CAM_DEPTH-1:0] word_clear;
  logic [CAM_DEPTH-1:0] clear_mask;
  logic [CAM_DEPTH-1:0] open_slots;
  logic [CAM_DEPTH-1:0] slot_first;
  logic [CAM_DEPTH-1:0] slot_second;
  logic [WORD_POINTS-1:0][CAM_DEPTH-1:0] slot_beside;
  logic have_first;
  logic have_second;
  logic [WORD_POINTS-1:0] have_beside;
  logic [WORD_POINTS-1:0][CAM_DEPTH-1:0] ins_slot;
  logic [SPARE_ROWS-1:0] row_write;
  logic take_row;
  logic take_one_col;
  logic take_two_cols;
  logic rows_none;
  logic cols_none;
  logic cols_below_two;
  logic [SPARE_CNT_W-1:0] rows_less_one;
  logic [SPARE_CNT_W-1:0] cols_less_one;
  logic [SPARE_CNT_W-1:0] cols_less_two;

  // Pending CAM write and the held entries
  logic [WORD_POINTS-1:0][CAM_DEPTH-1:0] write_slot;
  logic [RADDR_W-1:0] write_line;
  logic [WORD_POINTS-1:0][BIT_W-1:0] write_col;
  logic [CAM_DEPTH-1:0] write_row_hit;
  logic [WORD_POINTS-1:0][CAM_DEPTH-1:0] write_col_hit;
  logic [CAM_DEPTH-1:0] written;
  logic [2:0] write_line_match;
  logic [2:0][WORD_POINTS-1:0][WORD_POINTS-1:0] write_col_match;
  logic [CAM_DEPTH-1:0][RADDR_W-1:0] held_row;
  logic [CAM_DEPTH-1:0][BIT_W-1:0] held_col;
  logic [CAM_DEPTH-1:0][CAM_DEPTH-1:0] held_same_row;
  logic [CAM_DEPTH-1:0][CAM_DEPTH-1:0] held_same_col;
  logic [CAM_DEPTH-1:0][RADDR_W-1:0] view_row;
  logic [CAM_DEPTH-1:0][BIT_W-1:0] view_col;
  logic [CAM_DEPTH-1:0][CAM_DEPTH-1:0] view_same_row;
  logic [CAM_DEPTH-1:0][CAM_DEPTH-1:0] view_same_col;
  logic [WORD_POINTS-1:0][SPARE_COLS-1:0] col_write;
  logic no_room;

  function automatic logic [CAM_DEPTH-1:0] first_one(logic [CAM_DEPTH-1:0] vector);
    logic [CAM_DEPTH-1:0] onehot;
    onehot = '0;
    for (int i = CAM_DEPTH - 1; i >= 0; i--) begin
      if (vector[i]) onehot = CAM_DEPTH'(1) << i;
    end
    return onehot;
  endfunction

  // Tell whether two or more bits are set
  function automatic logic more_than_one(logic [CAM_DEPTH-1:0] vector);
    logic pair;
    pair = 1'b0;
    for (int i = 0; i < CAM_DEPTH; i++) begin
      for (int k = i + 1; k < CAM_DEPTH; k++) begin
        pair = pair || (vector[i] && vector[k]);
      end
    end
    return pair;
  endfunction

  // Tell whether three or more bits are set
  function automatic logic more_than_two(logic [CAM_DEPTH-1:0] vector);
    logic triple;
    triple = 1'b0;
    for (int i = 0; i < CAM_DEPTH; i++) begin
      for (int k = i + 1; k < CAM_DEPTH; k++) begin
        for (int m = k + 1; m < CAM_DEPTH; m++) begin
          triple = triple || (vector[i] && vector[k] && vector[m]);
        end
      end
    end
    return triple;
  endfunction

  // Tell whether more bits are set than the limit. The limits are spares
  // left, at most 2, so the set bits are never added up.
  function automatic logic count_above(logic [CAM_DEPTH-1:0] vector, logic [SPARE_CNT_W-1:0] limit);
    unique case (limit)
      SPARE_CNT_W'(0): return vector != '0;
      SPARE_CNT_W'(1): return more_than_one(vector);
      SPARE_CNT_W'(2): return more_than_two(vector);
      default:         return 1'b0;
    endcase
  endfunction

  // Queue the words
  assign level_next = level + (QUEUE_AW + 1)'(in_valid) - (QUEUE_AW + 1)'(take_word);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ptr     <= '0;
      read_ptr      <= '0;
      second_ptr    <= QUEUE_AW'(1);
      level         <= '0;
      have_word     <= 1'b0;
      single_word   <= 1'b0;
      queue_empty   <= 1'b1;
      several_words <= 1'b0;
    end else begin
      if (in_valid) write_ptr <= write_ptr + 1'b1;
      if (take_word) begin
        read_ptr   <= second_ptr;
        second_ptr <= second_ptr + 1'b1;
      end
      level         <= level_next;
      have_word     <= (level_next != '0);
      single_word   <= (level_next == (QUEUE_AW + 1)'(1));
      queue_empty   <= (level_next == '0);
      several_words <= (level_next > (QUEUE_AW + 1)'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) queue[write_ptr] <= in_word;
  end

  // Copy the oldest word into a register of its own, so that the read pointer
  // does not fan out into the compare with the CAM. A word that arrives at an
  // empty queue is copied from the input. The queue keeps the pointer to its
  // second word and its fill flags in registers, because they select wide
  // multiplexers. The head and the lookup multiplexers take their selects from
  // separate flags (have_word and queue_empty, single_word and several_words)
  // to halve the load on each.
  assign head_kept   = have_word ? queue[read_ptr] : in_word;
  assign head_second = single_word ? in_word : queue[second_ptr];
  assign next_head   = take_word ? head_second : head_kept;

  always_ff @(posedge clk) begin
    head <= next_head;
  end

  // Compare the next head word with every held line and with the lines that
  // this cycle may write, then keep the matches that apply after the writes.
  // The must-repair decision thus starts from registered matches. The words
  // that may become the head (the oldest and the second queued word, and the
  // arriving word) are compared each, so that the queue's fill flags and the
  // take decision select only among the results.
  always_comb begin
    candidate[0] = queue[read_ptr];
    candidate[1] = queue[second_ptr];
    candidate[2] = in_word;
    for (int c = 0; c < 3; c++) begin
      lookup[c].line_repeat = (head.line == candidate[c].line);
      write_line_match[c]   = (write_line == candidate[c].line);
      for (int n = 0; n < WORD_POINTS; n++) begin
        for (int j = 0; j < WORD_POINTS; j++) begin
          write_col_match[c][n][j]   = (write_col[n] == candidate[c].bits[j]);
          lookup[c].bit_repeat[n][j] = (head.bits[n] == candidate[c].bits[j]);
        end
      end
      for (int i = 0; i < CAM_DEPTH; i++) begin
        lookup[c].row_match[i] = written[i] ? write_line_match[c] :
            (held_row[i] == candidate[c].line);
        for (int j = 0; j < WORD_POINTS; j++) begin
          if (write_slot[0][i]) lookup[c].col_match[j][i] = write_col_match[c][0][j];
          else if (write_slot[1][i]) lookup[c].col_match[j][i] = write_col_match[c][1][j];
          else lookup[c].col_match[j][i] = (held_col[i] == candidate[c].bits[j]);
        end
      end
      for (int k = 0; k < SPARE_ROWS; k++) begin
        lookup[c].taken_row_match[k] = (mr_row_line[k] == candidate[c].line);
      end
      for (int j = 0; j < WORD_POINTS; j++) begin
        for (int k = 0; k < SPARE_COLS; k++) begin
          lookup[c].taken_col_match[j][k] = (mr_col_bit[k] == candidate[c].bits[j]);
        end
      end
    end
  end

  // Select the lookup of the next head word
  assign lookup_kept = queue_empty ? lookup[2] : lookup[0];
  assign lookup_second = several_words ? lookup[1] : lookup[2];
  assign lookup_next = lookup_take ? lookup_second : lookup_kept;
  assign line_repeat = lookup_next.line_repeat;
  assign bit_repeat = lookup_next.bit_repeat;
  assign row_match_next = lookup_next.row_match;
  assign col_match_next = lookup_next.col_match;
  assign taken_row_match_next = lookup_next.taken_row_match;
  assign taken_col_match_next = lookup_next.taken_col_match;

  // Keep the matches that hold after the writes. A cascade cycle takes no
  // word, so its writes are compared with the word that stays at the head.
  always_comb begin
    for (int i = 0; i < CAM_DEPTH; i++) begin
      row_equal_next[i] = (ins_slot[0][i] || ins_slot[1][i]) ? line_repeat : row_match_next[i];
      for (int j = 0; j < WORD_POINTS; j++) begin
        if (ins_slot[0][i]) col_equal_next[j][i] = bit_repeat[0][j];
        else if (ins_slot[1][i]) col_equal_next[j][i] = bit_repeat[1][j];
        else col_equal_next[j][i] = col_match_next[j][i];
      end
    end
    for (int k = 0; k < SPARE_ROWS; k++) begin
      if (!row_write[k]) taken_row_equal_next[k] = taken_row_match_next[k];
      else if (check) taken_row_equal_next[k] = ((row_pick & lookup_kept.row_match) != '0);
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

  // Look up the next head word's points in the CAM one cycle ahead. Points
  // cleared in this cycle are left in, because a cleared point lies on a line
  // that has just taken a spare, so the same point of the next word is
  // covered and never tested.
  always_comb begin
    for (int j = 0; j < WORD_POINTS; j++) begin
      known_next[j] = ((cam_valid & row_match_next & col_match_next[j]) != '0);
      for (int a = 0; a < WORD_POINTS; a++) begin
        if (use_word && insert[a] && line_repeat && bit_repeat[a][j]) known_next[j] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      known <= '0;
    end else begin
      known <= known_next;
    end
  end

  // Find lines that must take a spare after an allocation. The count reads
  // the held matrix, so it is valid only once no point is being written.
  // It masks the matrix with a copy of the valid flags of its own, which
  // synthesis must keep apart, so that its 16 masks do not load the word
  // path.
  always_comb begin
    for (int i = 0; i < CAM_DEPTH; i++) begin
      row_over[i] = count_valid[i] && count_above(count_valid & held_same_row[i], cols_left);
      col_over[i] = count_valid[i] && count_above(count_valid & held_same_col[i], rows_left);
    end
  end

  assign writing     = (written != '0);
  assign pending     = check && !failed && !writing && ((row_over != '0) || (col_over != '0));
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
        cascade_line = held_row[i];
        row_clear    = held_same_row[i];
      end
      if (col_pick[i]) begin
        cascade_bit = held_col[i];
        col_clear   = held_same_col[i];
      end
    end
    cascade_clear = count_valid & (cascade_row ? row_clear : col_clear);
  end

  // Look for lines above the limit in the cycle after every allocation, and
  // take no word in that cycle. Between allocations no line can be above it,
  // so the word path never waits for the cascade test. A word that takes a
  // column may also write a point, and the test then waits one more cycle
  // for the write to reach the held matrix.
  assign check_next = take_row || take_one_col || take_two_cols || (check && writing);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      check <= 1'b0;
    end else begin
      check <= check_next;
    end
  end

  assign take_word = have_word && (failed || !check);
  // Select the second lookup whenever a word may be taken. An empty queue gives the arriving
  // word's lookup either way, because it has no second word, so the flag stays off this select.
  assign lookup_take = failed || !check;
  assign use_word = take_word && !failed;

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
    row_two = more_than_one(row_hit);
    for (int j = 0; j < WORD_POINTS; j++) begin
      col_hit[j] = cam_valid & col_equal[j];
      fresh[j]   = live[j] && !known[j];
    end
  end

  // Test the word's line for each number of new points that it may bring, so
  // that only the last select waits for the lookup of the word's own bits.
  // Between allocations a line holds no more points than the spare columns
  // left, at most 2, so the count saturates at 2.
  always_comb begin
    for (int p = 0; p <= WORD_POINTS; p++) begin
      for (int n = 0; n <= WORD_POINTS; n++) begin
        full_after[p][n] = POINT_CNT_W'(p + n) > POINT_CNT_W'(cols_left);
      end
    end
    for (int n = 0; n <= WORD_POINTS; n++) begin
      if (row_two) row_full[n] = full_after[2][n];
      else if (row_hit != '0) row_full[n] = full_after[1][n];
      else row_full[n] = full_after[0][n];
    end
  end

  // Apply the row test, then the column test to each new point
  always_comb begin
    if (fresh[0] && fresh[1]) row_over_word = row_full[2];
    else if (fresh[0] || fresh[1]) row_over_word = row_full[1];
    else row_over_word = row_full[0];
    need_row = !row_taken && (head.wide || row_over_word);
    for (int j = 0; j < WORD_POINTS; j++) begin
      point[j]      = fresh[j] && !row_taken && !need_row;
      col_filled[j] = rows_none || count_above(col_hit[j], rows_less_one);
      need_col[j]   = point[j] && col_filled[j];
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

  // Choose the allocations of this cycle. In a cascade step the line and bit
  // of the pick are taken whether or not a spare follows, because they are
  // written only into spares that are not in use.
  always_comb begin
    alloc_line   = head.line;
    alloc_bit    = '0;
    alloc_repeat = '0;
    clear_mask   = '0;
    if (check) begin
      alloc_line   = cascade_line;
      alloc_bit[0] = cascade_bit;
      for (int j = 0; j < WORD_POINTS; j++) begin
        alloc_repeat[0][j] = ((col_pick & lookup_kept.col_match[j]) != '0);
      end
      if (pending) clear_mask = cascade_clear;
    end else if (use_word) begin
      clear_mask = word_clear;
      for (int j = WORD_POINTS - 1; j >= 0; j--) begin
        if (need_col[j]) begin
          alloc_bit[1]    = alloc_bit[0];
          alloc_bit[0]    = head.bits[j];
          alloc_repeat[1] = alloc_repeat[0];
          alloc_repeat[0] = bit_repeat[j];
        end
      end
    end
  end

  // Sort the allocations by the spares they take. The spare counts after
  // each are formed from registers, so that the decision only selects one.
  assign take_row = check ? (pending && cascade_row) : (use_word && need_row);
  assign take_one_col = check ? (pending && !cascade_row) :
      (use_word && (need_col[0] != need_col[1]));
  assign take_two_cols = !check && use_word && need_col[0] && need_col[1];

  assign rows_none = (rows_left == '0);
  assign cols_none = (cols_left == '0);
  assign cols_below_two = (cols_left < SPARE_CNT_W'(2));
  assign rows_less_one = rows_left - 1'b1;
  assign cols_less_one = cols_left - 1'b1;
  assign cols_less_two = cols_left - SPARE_CNT_W'(2);

  // Place new points in free slots, counting slots that the word frees. A
  // word that takes a spare row inserts nothing, and a word that takes a
  // column frees slots only for its other bit, so every candidate slot is
  // found from registers before the tests end.
  assign open_slots = ~cam_valid;
  assign slot_first = first_one(open_slots);
  assign slot_second = first_one(open_slots & ~slot_first);

  always_comb begin
    for (int j = 0; j < WORD_POINTS; j++) begin
      slot_beside[j] = first_one(open_slots | col_hit[j]);
    end
  end

  assign have_first  = (open_slots != '0);
  assign have_second = ((open_slots & ~slot_first) != '0);

  always_comb begin
    for (int j = 0; j < WORD_POINTS; j++) begin
      have_beside[j] = ((open_slots | col_hit[j]) != '0);
    end
  end

  // Give each new point its slot, the first bit first. A point whose other
  // bit takes a column may use a slot that the column frees.
  always_comb begin
    ins_slot[0] = '0;
    ins_slot[1] = '0;
    no_room     = 1'b0;
    if (use_word && insert[0]) begin
      ins_slot[0] = need_col[1] ? slot_beside[1] : slot_first;
      no_room     = need_col[1] ? !have_beside[1] : !have_first;
    end
    if (use_word && insert[1]) begin
      if (insert[0]) begin
        ins_slot[1] = slot_second;
        no_room     = !have_second;
      end else begin
        ins_slot[1] = need_col[0] ? slot_beside[0] : slot_first;
        no_room     = need_col[0] ? !have_beside[0] : !have_first;
      end
    end
  end

  // Record failure: a must-repair line with no spare left, or a full CAM
  assign failed_next = failed || (take_row && rows_none) || (take_one_col && cols_none) ||
      (take_two_cols && cols_below_two) || no_room;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      failed <= 1'b0;
    end else begin
      failed <= failed_next;
    end
  end

  // Update the state in every cycle that takes a word or a cascade step. After
  // a failure the state is never read again, so the update is not held back
  // for the failure test, which is the latest signal of the stage.
  always_comb begin
    for (int k = 0; k < SPARE_ROWS; k++) begin
      row_write[k] = take_row && (SPARE_CNT_W'(k) == SPARE_CNT_W'($countones(mr_row_used)));
    end
    for (int k = 0; k < SPARE_COLS; k++) begin
      col_write[0][k] = (take_one_col || take_two_cols) &&
          (SPARE_CNT_W'(k) == SPARE_CNT_W'($countones(mr_col_used)));
      col_write[1][k] = take_two_cols &&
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
    end else begin
      mr_row_used <= mr_row_used | row_write;
      mr_col_used <= mr_col_used | col_write[0] | col_write[1];
      if (take_row) rows_left <= rows_less_one;
      if (take_two_cols) cols_left <= cols_less_two;
      else if (take_one_col) cols_left <= cols_less_one;
    end
  end

  // Write the line of every spare not yet taken, so that the write enables
  // depend on the spares in use and not on the allocation decision. The line
  // of a spare is read only once the spare is taken.
  always_ff @(posedge clk) begin
    for (int k = 0; k < SPARE_ROWS; k++) begin
      if (!mr_row_used[k]) mr_row_line[k] <= alloc_line;
    end
    for (int k = 0; k < SPARE_COLS; k++) begin
      if (!mr_col_used[k]) begin
        mr_col_bit[k] <= (SPARE_CNT_W'(k) == SPARE_CNT_W'($countones(mr_col_used))) ? alloc_bit[0] :
            alloc_bit[1];
      end
    end
  end

  // Update the points. The clears and slots are zero in a cycle that commits
  // nothing, so the flags need no enable.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cam_valid   <= '0;
      count_valid <= '0;
    end else begin
      cam_valid   <= (cam_valid & ~clear_mask) | ins_slot[0] | ins_slot[1];
      count_valid <= (cam_valid & ~clear_mask) | ins_slot[0] | ins_slot[1];
    end
  end

  // Register the new points and their line matches, and write them into the
  // CAM and the pair matrix in the next cycle. The slot select is the latest
  // signal of the stage, and it must not drive the wide write enables itself.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_slot <= '0;
    end else begin
      write_slot <= ins_slot;
    end
  end

  always_ff @(posedge clk) begin
    write_line    <= head.line;
    write_col     <= head.bits;
    write_row_hit <= row_hit;
    write_col_hit <= col_hit;
  end

  // Show the entries with the pending write applied
  always_comb begin
    for (int s = 0; s < CAM_DEPTH; s++) begin
      written[s]  = write_slot[0][s] || write_slot[1][s];
      view_row[s] = written[s] ? write_line : held_row[s];
      if (write_slot[0][s]) view_col[s] = write_col[0];
      else if (write_slot[1][s]) view_col[s] = write_col[1];
      else view_col[s] = held_col[s];
    end
    for (int s = 0; s < CAM_DEPTH; s++) begin
      for (int x = 0; x < CAM_DEPTH; x++) begin
        if (written[s]) begin
          view_same_row[s][x] = write_row_hit[x] || written[x];
          view_same_col[s][x] = (write_slot[0][s] ? write_col_hit[0][x] : write_col_hit[1][x]) || (s == x);
        end else if (written[x]) begin
          view_same_row[s][x] = write_row_hit[s];
          view_same_col[s][x] = write_slot[0][x] ? write_col_hit[0][s] : write_col_hit[1][s];
        end else begin
          view_same_row[s][x] = held_same_row[s][x];
          view_same_col[s][x] = held_same_col[s][x];
        end
      end
    end
  end

  // Hold the entries
  always_ff @(posedge clk) begin
    held_row      <= view_row;
    held_col      <= view_col;
    held_same_row <= view_same_row;
    held_same_col <= view_same_col;
  end

  // Hand the held entries to the solve, which reads them in every stage. The
  // analysis is idle only once the last point is written, so that they are
  // complete and stay stable.
  assign cam_row = held_row;
  assign cam_col = held_col;
  assign same_row = held_same_row;
  assign same_col = held_same_col;

  assign idle = !have_word && (failed || !check) && !writing;

endmodule
