// In-field window timer

module nmb_march_window
  import nmb_cfg::*;
  import nmb_pkg::*;
#(
    parameter logic [COLLARS_PER_GROUP-1:0] COMPARE = '1
) (
    input logic clk,
    input logic rst_n,

    // Mode
    input  logic                    start,
    input  infield_t                setup,
    input  logic                    stop,
    output logic                    active,
    output alg_e                    alg,
    output logic     [UCODE_AW-1:0] alg_start,

    // Window
    output logic                  due,
    input  logic                  open,
    output logic   [COLLAR_W-1:0] collar,
    output maddr_t                resume,

    // Words
    input  logic word_begin,
    input  logic word_end,
    input  logic word_last,
    output logic more_words,
    output logic more_words_next,

    // Window end
    input logic   close,
    input maddr_t next_word,

    output window_state_t lockstep
);

  localparam int unsigned BOUND_W = WINDOW_CYCLES_W;

  // Cycles after the last operation of a word that the next word and the
  // window end may still need, besides the next word's own operations
  localparam int unsigned WORD_TAIL = 40;

  // Cycles from the window time to the first state of the window
  localparam logic [WINDOW_CYCLES_W-1:0] OPEN_DELAY = 2;

  // A late frame steps past every window time less than this far ahead
  localparam int unsigned CATCH_LEAD = 4;

  // Low half of the times, added and compared a stage ahead of the high half
  localparam int unsigned LOW_W = TIME_W / 2;

  // Operation counts and up to four words of operations
  localparam int unsigned OPS_W = (WINDOW_W > WORD_OPS_W + 2) ? WINDOW_W : WORD_OPS_W + 2;

  logic                           mode;
  infield_t                       cfg;
  logic     [         TIME_W-1:0] now;
  logic     [         TIME_W-1:0] now_lead;
  logic     [         TIME_W-1:0] next_time;
  logic     [         TIME_W-1:0] following;
  logic     [         TIME_W-1:0] next_time_d;
  logic     [          LOW_W-1:0] ahead_low;
  logic     [          LOW_W-1:0] now_ahead;
  logic     [          LOW_W-1:0] lead_ahead;
  logic                           low_borrow;
  logic                           low_equal;
  logic                           lead_borrow;
  logic     [          LOW_W-1:0] lag;
  logic     [          LOW_W-1:0] lead_lag;
  logic                           settled;
  logic                           catching;
  logic                           hit;
  logic                           passed;
  logic                           near;
  logic                           step;
  logic     [            LOW_W:0] low_sum;
  logic                           carry;
  logic                           ready;

  logic     [       COLLAR_W-1:0] pointer;
  maddr_t                         resume_q;
  maddr_t                         progress      [COLLARS_PER_GROUP];
  logic     [       WINDOW_W-1:0] ops_left;
  logic     [          OPS_W-1:0] two_words;
  logic     [          OPS_W-1:0] three_words;
  logic     [          OPS_W-1:0] four_words;
  logic                           fits_two;
  logic                           fits_three;
  logic                           another;
  logic                           another_later;
  logic     [WINDOW_CYCLES_W-1:0] elapsed;
  logic     [        BOUND_W-1:0] bound;
  logic     [        BOUND_W-1:0] word_cost;
  logic     [        BOUND_W-1:0] limit;
  logic                           time_ok;
  logic                           time_ok_next;
  logic                           another_next;
  logic                           walked;
  logic                           wrapped;

  // Count cycles from the end of rst_n, as the central unit does. A second
  // count runs ahead by the catch-up lead, so that no compare needs two adds.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now      <= '0;
      now_lead <= TIME_W'(CATCH_LEAD);
    end else begin
      now      <= now + 1'b1;
      now_lead <= now_lead + 1'b1;
    end
  end

  // Mode and its settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode <= 1'b0;
      cfg  <= '0;
    end else if (stop) begin
      mode <= 1'b0;
    end else if (start) begin
      mode <= 1'b1;
      cfg  <= setup;
    end
  end

  assign active    = mode;
  assign alg       = cfg.alg;
  assign alg_start = cfg.start;

  // Compare the low halves of the time base and the next window time a cycle
  // ahead, from counts that run one cycle ahead and the next time that this
  // cycle loads. The 32-bit compares then need only their high halves. A stop
  // in the cycle of a start is left out of the loaded time, to keep the stop
  // off these compares. The mode is then off, and no compare is read before
  // the next start loads the time again.
  always_comb begin
    ahead_low = next_time[LOW_W-1:0];
    if (start) begin
      ahead_low = setup.first[LOW_W-1:0];
    end else if (step) begin
      ahead_low = following[LOW_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_ahead   <= LOW_W'(1);
      lead_ahead  <= LOW_W'(CATCH_LEAD + 1);
      low_borrow  <= 1'b0;
      low_equal   <= 1'b1;
      lead_borrow <= 1'b0;
    end else begin
      now_ahead   <= now_ahead + 1'b1;
      lead_ahead  <= lead_ahead + 1'b1;
      low_borrow  <= (now_ahead < ahead_low);
      low_equal   <= (now_ahead == ahead_low);
      lead_borrow <= (lead_ahead < ahead_low);
    end
  end

  // Compare the time base with the next window time, one cycle late. The
  // compares are valid once the next time has held for a cycle (settled).
  assign lag = now[TIME_W-1:LOW_W] - next_time[TIME_W-1:LOW_W] - LOW_W'(low_borrow);
  assign lead_lag = now_lead[TIME_W-1:LOW_W] - next_time[TIME_W-1:LOW_W] - LOW_W'(lead_borrow);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit    <= 1'b0;
      passed <= 1'b0;
      near   <= 1'b0;
    end else begin
      hit    <= low_equal && (now[TIME_W-1:LOW_W] == next_time[TIME_W-1:LOW_W]);
      passed <= !lag[LOW_W-1];
      near   <= !lead_lag[LOW_W-1];
    end
  end

  // Add the period in two stages, the low half first and the high half with
  // its carry a cycle later, because a 24-bit add in one cycle missed the
  // clock at the slow corner in the whole design. The following time is valid
  // once the next time has held for two cycles (ready).
  assign low_sum = {1'b0, next_time[LOW_W-1:0]} + {1'b0, LOW_W'(cfg.period)};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      following <= '0;
      carry     <= 1'b0;
    end else begin
      following[LOW_W-1:0] <= low_sum[LOW_W-1:0];
      carry <= low_sum[LOW_W];
      following[TIME_W-1:LOW_W] <= next_time[TIME_W-1:LOW_W] +
          (TIME_W - LOW_W)'(cfg.period >> LOW_W) + (TIME_W - LOW_W)'(carry);
    end
  end

  // Step to the following window time once the current one has passed. A
  // new frame first steps, one period every third cycle, past every window
  // time that is not at least the catch-up lead ahead, so that it never
  // races the time base.
  assign step = mode && ready && (catching ? near : passed);

  always_comb begin
    next_time_d = next_time;
    if (start && !stop) begin
      next_time_d = setup.first;
    end else if (step) begin
      next_time_d = following;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_time <= '0;
    end else begin
      next_time <= next_time_d;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled  <= 1'b0;
      ready    <= 1'b0;
      catching <= 1'b0;
    end else if (start && !stop) begin
      settled  <= 1'b0;
      ready    <= 1'b0;
      catching <= 1'b1;
    end else if (step) begin
      settled <= 1'b0;
      ready   <= 1'b0;
    end else begin
      settled <= 1'b1;
      ready   <= settled;
      if (ready) catching <= 1'b0;
    end
  end

  assign due = mode && settled && !catching && hit && (COMPARE != '0);

  // Memory with compare data that follows each collar, round robin. Windows
  // never enter a memory without compare data.
  typedef logic [COLLARS_PER_GROUP-1:0][COLLAR_W-1:0] collar_table_t;

  function automatic collar_table_t next_table();
    collar_table_t table_q;
    for (int c = 0; c < COLLARS_PER_GROUP; c++) begin
      table_q[c] = COLLAR_W'(c);
      for (int distance = COLLARS_PER_GROUP; distance >= 1; distance--) begin
        if (COMPARE[(c+distance)%COLLARS_PER_GROUP]) begin
          table_q[c] = COLLAR_W'((c + distance) % COLLARS_PER_GROUP);
        end
      end
    end
    return table_q;
  endfunction

  localparam collar_table_t NEXT_COLLAR = next_table();
  localparam logic [COLLAR_W-1:0] FIRST_COLLAR = NEXT_COLLAR[COLLARS_PER_GROUP-1];

  // Take the next memory round robin and resume it where it stopped
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= FIRST_COLLAR;
      for (int i = 0; i < COLLARS_PER_GROUP; i++) progress[i] <= '0;
    end else if (start && !stop) begin
      pointer <= FIRST_COLLAR;
      for (int i = 0; i < COLLARS_PER_GROUP; i++) progress[i] <= '0;
    end else if (close) begin
      pointer <= NEXT_COLLAR[pointer];
      if (walked) progress[pointer] <= wrapped ? '0 : next_word;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resume_q <= '0;
    end else if (open) begin
      resume_q <= progress[pointer];
    end
  end

  assign collar = pointer;
  assign resume = resume_q;

  // Precompute the window bound less the worst cost of one more word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bound     <= '0;
      word_cost <= '0;
      limit     <= '0;
    end else begin
      bound <= BOUND_W'(cfg.window) + (BOUND_W'(cfg.window >> 1) << SAVE_WAIT_LOG2) +
          BOUND_W'(WINDOW_OVERHEAD);
      word_cost <= (BOUND_W'(cfg.word_ops) << 1) + BOUND_W'(WORD_TAIL);
      limit <= (bound > word_cost) ? bound - word_cost : '0;
    end
  end

  // Precompute two, three and four words of operations, and whether the
  // window covers two and three words
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      two_words   <= '0;
      three_words <= '0;
      four_words  <= '0;
      fits_two    <= 1'b0;
      fits_three  <= 1'b0;
    end else begin
      two_words   <= OPS_W'(cfg.word_ops) << 1;
      three_words <= OPS_W'(cfg.word_ops) + (OPS_W'(cfg.word_ops) << 1);
      four_words  <= OPS_W'(cfg.word_ops) << 2;
      fits_two    <= OPS_W'(cfg.window) >= two_words;
      fits_three  <= OPS_W'(cfg.window) >= three_words;
    end
  end

  // Cycles since the window time, saturating
  assign time_ok_next = elapsed < limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      elapsed <= '0;
      time_ok <= 1'b0;
    end else begin
      if (open) elapsed <= OPEN_DELAY;
      else if (elapsed != '1) elapsed <= elapsed + 1'b1;
      time_ok <= time_ok_next;
    end
  end

  // Operations left in the window, charged a whole word at its last
  // operation. Another word fits while the count covers two words, and the
  // word after it while the count covers three. Both are flags that the
  // charge shifts along, because the next-word test of a word of one
  // operation is taken in the cycle before its only operation and cannot wait
  // for a compare on the new count.
  always_comb begin
    another_next = another;
    if (open) another_next = fits_two;
    else if (word_end) another_next = another_later;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ops_left      <= '0;
      another       <= 1'b0;
      another_later <= 1'b0;
      walked        <= 1'b0;
      wrapped       <= 1'b0;
    end else if (open) begin
      ops_left      <= cfg.window;
      another       <= another_next;
      another_later <= fits_three;
      walked        <= 1'b0;
      wrapped       <= 1'b0;
    end else begin
      another <= another_next;
      if (word_begin) walked <= 1'b1;
      if (word_end) begin
        ops_left      <= ops_left - WINDOW_W'(cfg.word_ops);
        another_later <= OPS_W'(ops_left) >= four_words;
        wrapped       <= word_last;
      end
    end
  end

  // The element sequencer also takes the next cycle's test for its decisions
  assign more_words      = another && time_ok;
  assign more_words_next = another_next && time_ok_next;

  // State for the lockstep comparator
  always_comb begin
    lockstep           = '0;
    lockstep.mode      = mode;
    lockstep.setup     = cfg;
    lockstep.now       = now;
    lockstep.next_time = next_time;
    lockstep.following = following;
    lockstep.now_lead  = now_lead;
    lockstep.compare   = {settled, ready, catching, carry, hit, passed, near, time_ok};
    lockstep.pointer   = pointer;
    lockstep.resume    = resume_q;
    lockstep.ops_left  = ops_left;
    lockstep.elapsed   = elapsed;
    lockstep.word      = {another, another_later, walked, wrapped};
    for (int i = 0; i < COLLARS_PER_GROUP; i++) lockstep.progress[i] = progress[i];
  end

endmodule
