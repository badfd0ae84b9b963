// March engine reference model

package tb_march_pkg;

  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;

  // One expected operation at the forward bus
  typedef struct packed {
    top_e               op;
    maddr_t             addr;
    pattern_e           pattern;
    logic [BG_W-1:0]    bg;
    logic               polarity;
    logic               transparent;
    logic [ELEM_W-1:0]  element;
    logic [OPIDX_W-1:0] op_index;
  } exp_op_t;

  // One March element
  class march_element;
    bit       pause;
    bit       down;
    bit       col_fast;
    bit       complement;
    pattern_e pattern;
    int       count;
    bit       write      [4];
    bit       polarity   [4];

    function string text();
      string s;
      if (pause) return "pause";
      s = down ? "down(" : "up(";
      for (int i = 0; i < count; i++) begin
        s = {s, write[i] ? "w" : "r", polarity[i] ? "1" : "0", (i < count - 1) ? "," : ")"};
      end
      if (col_fast) s = {s, " col-fast"};
      if (complement) s = {s, " complement"};
      if (pattern != PAT_SOLID) s = {s, " ", pattern.name()};
      return s;
    endfunction
  endclass

  // Element with up to two operations, solid pattern, row-fast
  function automatic march_element simple(bit down, int count, bit w0, bit p0, bit w1, bit p1);
    march_element e;
    e             = new;
    e.down        = down;
    e.pattern     = PAT_SOLID;
    e.count       = count;
    e.write[0]    = w0;
    e.polarity[0] = p0;
    e.write[1]    = w1;
    e.polarity[1] = p1;
    return e;
  endfunction

  function automatic march_element pause_elem();
    march_element e;
    e       = new;
    e.pause = 1;
    return e;
  endfunction

  // ROM algorithms as the requirements list them
  function automatic void rom_algorithm(int alg, ref march_element list[$]);
    list.delete();
    case (alg)
      0: begin
        list.push_back(simple(0, 1, 1, 0, 0, 0));
        list.push_back(simple(0, 2, 0, 0, 1, 1));
        list.push_back(simple(0, 2, 0, 1, 1, 0));
        list.push_back(simple(1, 2, 0, 0, 1, 1));
        list.push_back(simple(1, 2, 0, 1, 1, 0));
        list.push_back(simple(0, 1, 0, 0, 0, 0));
      end
      1: begin
        list.push_back(simple(0, 1, 1, 0, 0, 0));
        list.push_back(simple(0, 2, 0, 0, 1, 1));
        list.push_back(simple(0, 2, 0, 1, 1, 0));
        list.push_back(simple(1, 2, 0, 0, 1, 1));
        list.push_back(simple(1, 2, 0, 1, 1, 0));
        list.push_back(pause_elem());
        list.push_back(simple(0, 2, 0, 0, 1, 1));
        list.push_back(pause_elem());
        list.push_back(simple(0, 1, 0, 1, 0, 0));
      end
      default: begin
        list.push_back(simple(0, 2, 0, 0, 1, 1));
        list.push_back(simple(0, 2, 0, 1, 1, 0));
        list.push_back(simple(1, 2, 0, 0, 1, 1));
        list.push_back(simple(1, 2, 0, 1, 1, 0));
        list.push_back(simple(0, 1, 0, 0, 0, 0));
      end
    endcase
  endfunction

  // Read a microcode entry by the documented field layout
  function automatic march_element decode(logic [INSTR_W-1:0] bits);
    march_element e;
    e            = new;
    e.pause      = bits[16];
    e.down       = (bits[15:14] == 2'd1);
    e.col_fast   = bits[13];
    e.complement = bits[12];
    e.pattern    = pattern_e'(bits[11:10]);
    e.count      = int'(bits[9:8]) + 1;
    for (int i = 0; i < 4; i++) begin
      e.write[i]    = bits[2*i+1];
      e.polarity[i] = bits[2*i];
    end
    return e;
  endfunction

  // User algorithm: from the start entry to the first last flag, or none if there is none
  function automatic bit user_algorithm(logic [INSTR_W-1:0] image[UCODE_DEPTH], int start,
                                        ref march_element list[$]);
    list.delete();
    for (int i = start; i < UCODE_DEPTH; i++) begin
      list.push_back(decode(image[i]));
      if (image[i][17]) return 1;
    end
    list.delete();
    return 0;
  endfunction

  // Address orders of one memory, enumerated from the linear index
  class address_order;
    int rows;
    int mux;
    int banks;
    int words;

    function new(geom_t g);
      rows  = int'(g.rows);
      mux   = 1 << g.col_bits;
      banks = 1 << g.bank_bits;
      words = rows * mux * banks;
    endfunction

    function maddr_t linear(int i, bit col_fast);
      maddr_t a;
      a = '0;
      if (!col_fast) begin
        a.row = ROW_W'(i % rows);
        a.col = COL_W'((i / rows) % mux);
      end else begin
        a.col = COL_W'(i % mux);
        a.row = ROW_W'((i / mux) % rows);
      end
      a.bank = BANK_W'(i / (rows * mux));
      return a;
    endfunction

    function void walk(bit col_fast, bit complement, bit down, ref maddr_t q[$]);
      q.delete();
      if (!complement) begin
        for (int i = 0; i < words; i++) q.push_back(linear(i, col_fast));
      end else begin
        for (int i = 0; i < words / 2; i++) begin
          q.push_back(linear(i, col_fast));
          q.push_back(linear(words - 1 - i, col_fast));
        end
      end
      if (down) q.reverse();
    endfunction
  endclass

  // Expected operation stream of one job, produced on demand
  class march_stream;
    address_order order;
    march_element elems        [$];
    int           bgs          [$];
    int           pause;
    bit           transparent;
    int           word_index;
    int           bg_index;
    int           elem_index;
    int           addr_index;
    int           op_index;
    bit           loaded;
    maddr_t       addrs        [$];

    // About the operation last returned
    bit           first;
    int           element_ops;
    int           pause_cycles;
    int           pause_count;

    function new(address_order o, int pause_length);
      order        = o;
      pause        = pause_length;
      bg_index     = 0;
      elem_index   = 0;
      word_index   = 0;
      transparent  = 0;
      loaded       = 0;
      pause_cycles = 0;
      pause_count  = 0;
    endfunction

    function int total_ops();
      int n;
      n = 0;
      foreach (elems[i]) if (!elems[i].pause) n += elems[i].count * order.words;
      return transparent ? n : n * bgs.size();
    endfunction

    function int total_pause();
      int n;
      n = 0;
      foreach (elems[i]) if (elems[i].pause) n += pause_length();
      return n * bgs.size();
    endfunction

    // Operations remain to be returned
    function bit ops_left();
      if (transparent) return word_index < order.words;
      if (loaded) return 1;
      for (int b = bg_index; b < bgs.size(); b++) begin
        for (int e = (b == bg_index) ? elem_index : 0; e < elems.size(); e++) begin
          if (!elems[e].pause) return 1;
        end
      end
      return 0;
    endfunction

    // The operation after the one last returned is a write to the same address
    function bit write_follows();
      if (transparent) begin
        return word_index < order.words && (elem_index != 0 || op_index != 0) &&
            elems[elem_index].write[op_index];
      end
      return loaded && op_index != 0 && elems[elem_index].write[op_index];
    endfunction

    // A pause element lasts the job's pause length, at least two cycles
    function int pause_length();
      return (pause < 2) ? 2 : pause;
    endfunction

    // Transparent pass: every operation of the algorithm on one word, words in
    // increasing row-fast order, the first read turned into the save read
    function bit next_transparent(output exp_op_t e);
      march_element m;
      e = '0;
      if (word_index >= order.words) return 0;
      while (elems[elem_index].pause) elem_index++;
      m             = elems[elem_index];
      first         = (elem_index == 0) && (op_index == 0);
      element_ops   = m.count;
      e.op          = first ? TOP_SAVE : (m.write[op_index] ? TOP_WRITE : TOP_READ);
      e.addr        = order.linear(word_index, 0);
      e.pattern     = PAT_SOLID;
      e.bg          = '0;
      e.polarity    = m.polarity[op_index];
      e.transparent = 1'b1;
      e.element     = ELEM_W'(elem_index);
      e.op_index    = OPIDX_W'(op_index);

      op_index++;
      if (op_index == m.count) begin
        op_index = 0;
        elem_index++;
        while (elem_index < elems.size() && elems[elem_index].pause) elem_index++;
        if (elem_index == elems.size()) begin
          elem_index = 0;
          word_index++;
        end
      end
      return 1;
    endfunction

    // Next operation, or 0 at the end of the algorithm
    function bit next(output exp_op_t e);
      march_element m;
      if (transparent) return next_transparent(e);
      e = '0;
      forever begin
        if (bg_index >= bgs.size()) return 0;
        if (elem_index >= elems.size()) begin
          bg_index++;
          elem_index = 0;
          continue;
        end
        m = elems[elem_index];
        if (!loaded) begin
          if (m.pause) begin
            pause_cycles += pause_length();
            pause_count++;
            elem_index++;
            continue;
          end
          order.walk(m.col_fast, m.complement, m.down, addrs);
          addr_index = 0;
          op_index   = 0;
          loaded     = 1;
        end
        break;
      end

      first       = (addr_index == 0) && (op_index == 0);
      element_ops = addrs.size() * m.count;
      e.op        = m.write[op_index] ? TOP_WRITE : TOP_READ;
      e.addr      = addrs[addr_index];
      e.pattern   = m.pattern;
      e.bg        = BG_W'(bgs[bg_index]);
      e.polarity  = m.polarity[op_index];
      e.element   = ELEM_W'(elem_index);
      e.op_index  = OPIDX_W'(op_index);

      op_index++;
      if (op_index == m.count) begin
        op_index = 0;
        addr_index++;
        if (addr_index == addrs.size()) begin
          loaded = 0;
          elem_index++;
        end
      end
      return 1;
    endfunction
  endclass

  // Microcode set-up before a job
  typedef enum int {
    PREP_NONE,
    PREP_USER,
    PREP_MODES,
    PREP_PAUSE_PAIR,
    PREP_NO_LAST,
    PREP_LAST_ENTRY
  } prep_e;

  // One planned job with its collar behaviour
  class job_plan;
    job_t  job;
    string label;
    prep_e prep;
    int    elements;
    int    pause_percent;
    int    stop_after;
    int    reset_after;
    bit    refuse;
    int    check_bad;
    int    fail_rate;
    int    stop_reads;
    int    grant_delay;

    // Signature unit behaviour: outcome, cycles from the finish to done, a
    // compare check error, a stop while the outcome is awaited and a stop
    // while the result waits
    jres_code_e sig_outcome;
    int         done_delay;
    bit         sig_check_error;
    bit         sig_stop_wait;
    bit         sig_stop_held;

    function new(string name, int collar, alg_e alg);
      job           = '0;
      job.collar    = COLLAR_W'(collar);
      job.alg       = alg;
      job.bg_mask   = NUM_BG'(1) << $urandom_range(NUM_BG - 1);
      job.pause     = PAUSE_W'(1 + $urandom_range(40));
      job.clear_log = 1'($urandom);
      label         = name;
      prep          = (alg == ALG_USER) ? PREP_USER : PREP_NONE;
      elements      = 1 + $urandom_range(4);
      pause_percent = 10;
      stop_after    = -1;
      stop_reads    = -1;
      reset_after   = -1;
      refuse        = 0;
      check_bad     = 0;
      fail_rate     = ($urandom_range(2) == 0) ? 0 : $urandom_range(20);
      grant_delay   = -1;
      sig_outcome   = JR_PASS;
      done_delay    = 1 + $urandom_range(12);
      sig_check_error = 0;
      sig_stop_wait = 0;
      sig_stop_held = 0;
    endfunction

    // Nothing in the plan keeps the job from running to its end
    function bit plain();
      return stop_after < 0 && stop_reads < 0 && reset_after < 0 && !refuse && check_bad == 0 &&
          !sig_check_error && !sig_stop_wait;
    endfunction
  endclass

  // Job list of one lane
  class plan_maker;
    int      words       [$];
    int      rows        [$];
    int      banks       [$];
    int      widths      [$];
    int      random_jobs;
    int      big_words;
    job_plan plan        [$];

    function int small_collar();
      int c;
      for (int tries = 0; tries < 64; tries++) begin
        c = $urandom_range(words.size() - 1);
        if (words[c] <= 1024) return c;
      end
      return 0;
    endfunction

    // Small single-bank memory, with odd rows where there is one
    function int odd_collar();
      int found;
      found = -1;
      foreach (words[i]) begin
        if (words[i] <= 1024 && banks[i] == 1) begin
          if (found < 0 || (rows[i] % 2 == 1 && rows[found] % 2 == 0)) found = i;
        end
      end
      return (found < 0) ? small_collar() : found;
    endfunction

    function job_plan add(string label, int collar, alg_e alg);
      job_plan p;
      p = new(label, (collar < 0) ? small_collar() : collar, alg);
      plan.push_back(p);
      return p;
    endfunction

    // Signature job with a random outcome
    function job_plan add_signature(string label, alg_e alg);
      job_plan p;
      p = add(label, -1, alg);
      p.job.signature = 1'b1;
      case ($urandom_range(2))
        0: p.sig_outcome = JR_PASS;
        1: p.sig_outcome = JR_FAIL;
        default: p.sig_outcome = JR_NO_SIGNATURE;
      endcase
      return p;
    endfunction

    function void make(bit long_pause);
      job_plan p;

      if (long_pause) begin
        p = add("long pause", -1, ALG_MARCH_9N);
        p.job.pause = PAUSE_W'(DEFAULT_PAUSE);
        return;
      end

      // Every memory of the table
      foreach (words[i]) begin
        p = add("table", i, alg_e'($urandom_range(3)));
        if (p.job.alg != ALG_USER && words[i] <= big_words && $urandom_range(1) == 1) begin
          p.job.bg_mask[$urandom_range(NUM_BG-1)] = 1'b1;
        end
      end

      // Every order and mode in one user algorithm, the mirror split inside a row included
      for (int i = 0; i < 2; i++) begin
        p = add("orders and modes", (i == 0) ? odd_collar() : -1, ALG_USER);
        p.prep = PREP_MODES;
        p.job.bg_mask[0] = 1'b1;
        p.job.bg_mask[NUM_BG-1] = 1'b1;
      end

      // Short pauses, where the next element is fetched during the pause
      for (int i = 0; i < 4; i++) begin
        p = add("short pause", -1, ALG_MARCH_9N);
        p.job.pause = PAUSE_W'(i);
      end

      // Back-to-back pauses
      p = add("pause pair", -1, ALG_USER);
      p.prep = PREP_PAUSE_PAIR;
      p.job.pause = PAUSE_W'($urandom_range(3));

      void'(add("transparent", -1, ALG_TRANSPARENT));

      // Transparent passes stopped at random points and between a save read and its write
      for (int i = 0; i < 2; i++) begin
        p = add("transparent stop", -1, ALG_TRANSPARENT);
        p.stop_after = $urandom_range(words[p.job.collar] * 20 + 60);
        p.fail_rate = 300;
        p = add("transparent stop after the save", -1, ALG_TRANSPARENT);
        p.stop_reads = $urandom_range(words[p.job.collar] - 1);
        p.job.bg_mask = '0;
      end

      p = add("refused", -1, ALG_MARCH_C);
      p.refuse = 1;

      // Invalid jobs
      p = add("empty background mask", -1, ALG_MARCH_C);
      p.job.bg_mask = '0;
      p.job.clear_log = 1'b1;
      p = add("user without last", -1, ALG_USER);
      p.prep = PREP_NO_LAST;

      // Comparator check answers that are wrong
      for (int k = 1; k <= 3; k++) begin
        p = add("check error", -1, ALG_MARCH_C);
        p.check_bad = k;
        if (k == 3 && widths[p.job.collar] == int'(MAX_WIDTH)) p.check_bad = 2;
      end

      p = add("last entry", -1, ALG_USER);
      p.prep = PREP_LAST_ENTRY;

      // Stops at random points, the first one early
      for (int i = 0; i < 6; i++) begin
        p = add("stop", -1, alg_e'($urandom_range(1)));
        p.stop_after = (i == 0) ? $urandom_range(3) : $urandom_range(words[p.job.collar] * 12 + 60);
        p.fail_rate = 300;
      end

      // Stops between the read and the write of one operation
      for (int i = 0; i < 2; i++) begin
        p = add("stop after a read", -1, ALG_MARCH_C);
        p.stop_reads = $urandom_range(words[p.job.collar] * 3);
        p.fail_rate = 300;
      end

      // Stop while the collar has not yet answered the enter request
      p = add("stop in the enter wait", -1, ALG_MARCH_C);
      p.grant_delay = 12;
      p.stop_after = 2 + $urandom_range(8);

      // Late reads of a stopped job meet the next job on the same collar
      for (int i = 0; i < 2; i++) begin
        p = add("stop before the same collar", -1, ALG_MARCH_C);
        p.stop_after = 20 + $urandom_range(words[p.job.collar] * 4);
        p.fail_rate = 1000;
        p = add("same collar after a stop", p.job.collar, ALG_MARCH_C);
        p.grant_delay = 1;
      end

      // Reset in mid-job, then a job in the first cycle after it
      p = add("reset", -1, ALG_MARCH_C);
      p.reset_after = 20 + $urandom_range(words[p.job.collar] * 5);
      void'(add("after reset", -1, ALG_MARCH_C));

      // Signature jobs: every outcome, stops, a refusal, check errors of the
      // collar and of the signature compare, and stops around the outcome
      for (int i = 0; i < 6; i++) begin
        p = add_signature("signature", (i < 3) ? alg_e'(i % 2) : ALG_USER);
        case (i % 3)
          0: p.sig_outcome = JR_PASS;
          1: p.sig_outcome = JR_FAIL;
          default: p.sig_outcome = JR_NO_SIGNATURE;
        endcase
      end
      for (int i = 0; i < 3; i++) begin
        p = add_signature("signature stop", alg_e'($urandom_range(1)));
        p.stop_after = (i == 0) ? 4 + $urandom_range(8) : $urandom_range(words[p.job.collar] * 8 + 60);
        p.fail_rate = 300;
      end
      p = add_signature("signature stop after a read", ALG_MARCH_C);
      p.stop_reads = $urandom_range(words[p.job.collar] * 3);
      p = add_signature("signature refused", ALG_MARCH_C);
      p.refuse = 1;
      p = add_signature("signature collar check error", ALG_MARCH_C);
      p.check_bad = 1;
      p = add_signature("signature compare check error", ALG_MARCH_9N);
      p.sig_check_error = 1;
      p = add_signature("signature stop before the outcome", ALG_MARCH_C);
      p.sig_stop_wait = 1;
      p.done_delay = 30;
      p = add_signature("signature stop with the result waiting", ALG_MARCH_C);
      p.sig_stop_held = 1;
      p = add_signature("signature, empty background mask", ALG_MARCH_C);
      p.job.bg_mask = '0;
      void'(add_signature("signature, algorithm 2", ALG_TRANSPARENT));

      // Random user algorithms
      for (int i = 0; i < random_jobs; i++) begin
        p = add("user", -1, ALG_USER);
        p.elements = 1 + $urandom_range(5);
        p.pause_percent = 15;
        p.job.pause = PAUSE_W'($urandom_range(12));
        p.job.bg_mask[$urandom_range(NUM_BG-1)] = 1'b1;
        if ($urandom_range(4) == 0) begin
          p.stop_after = $urandom_range(words[p.job.collar] * 8);
          p.fail_rate  = 300;
        end
      end
    endfunction
  endclass

endpackage
