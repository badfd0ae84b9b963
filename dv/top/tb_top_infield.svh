// In-field mode model

  typedef struct {
    int unsigned     addr;
    int unsigned     element;
    int unsigned     bg;
    longint unsigned seen;
    bit              optional;
  } infield_fail_t;

  // A stretch of cycles with func_req high, long enough for a refusal
  typedef struct {
    longint unsigned first;
    longint unsigned last;
  } held_span_t;

  // A MEMORY fault follows the failing read data within this many cycles
  localparam int unsigned MEMORY_FAULT_DELAY = 64;

  function automatic int unsigned window_bound(int unsigned window);
    return window + ((window >> 1) << SAVE_WAIT_LOG2) + WINDOW_OVERHEAD;
  endfunction

  // First operation a read, no pause, last write of polarity 0
  function automatic bit transparent_capable(program_t prog);
    bit last_polarity = 0;
    if (prog.size() == 0 || prog[0].pause || prog[0].ops[0].write) return 0;
    foreach (prog[i]) begin
      if (prog[i].pause) return 0;
      for (int j = 0; j <= int'(prog[i].op_count); j++)
        if (prog[i].ops[j].write) last_polarity = prog[i].ops[j].polarity;
    end
    return !last_polarity;
  endfunction

  function automatic word64_t event_expected(int unsigned mem, infield_fail_t fail,
                                             int unsigned count);
    log_item_t item;
    word64_t   rec;
    item.collar  = collar_of(mem);
    item.addr    = fail.addr;
    item.map     = '0;
    item.count   = count;
    item.element = fail.element;
    item.bg      = fail.bg;
    rec          = diag_entry_record(mem, item, 0);
    rec[63:60]   = REC_EVENT;
    return rec;
  endfunction

  class infield_model;
    tb_env           env;

    // Mode
    bit              ever;
    bit              engaged;
    bit              accepted_seen;
    longint unsigned change_cycle;
    longint unsigned end_cycle;
    int unsigned     alg;
    int unsigned     window;
    int unsigned     period;
    logic [7:0]      groups;
    program_t        prog;
    int unsigned     word_ops;
    int unsigned     share;
    int unsigned     bound;
    int unsigned     words_per_window;

    // Range of the decode time t, narrowed by every window
    longint          decode_lo;
    longint          decode_hi;
    longint          latest_end;

    // In-field frames that the link retried, and groups that never took theirs
    bit              frame_known[NUM_GROUPS];
    longint          frame_lo[NUM_GROUPS];
    longint          frame_hi[NUM_GROUPS];
    int              start_index[NUM_GROUPS];
    bit              start_fixed[NUM_GROUPS];
    logic [7:0]      lost_groups;

    // Windows
    int              last_index[NUM_GROUPS];
    bit              in_window[NUM_MEMS];
    bit              window_stopped[NUM_MEMS];
    int              window_index[NUM_MEMS];
    longint unsigned window_rise[NUM_MEMS];
    int unsigned     window_first[NUM_MEMS];
    int unsigned     window_end[NUM_MEMS];
    int unsigned     window_ops[NUM_MEMS];
    int unsigned     window_started_words[NUM_MEMS];
    int unsigned     window_addr[NUM_MEMS];
    longint unsigned window_last_op[NUM_MEMS];
    longint unsigned last_length[NUM_MEMS];
    longint unsigned last_fall[NUM_MEMS];
    int unsigned     progress[NUM_MEMS];
    longint unsigned windows[NUM_MEMS];
    longint unsigned windows_after_fault[NUM_MEMS];
    longint unsigned refusals[NUM_MEMS];
    longint unsigned words_tested[NUM_MEMS];
    longint unsigned wraps[NUM_MEMS];
    longint unsigned stopped_windows;
    longint unsigned counted_windows;
    longint unsigned timed_windows;
    longint unsigned mode_windows;
    int unsigned     stop_position;
    bit              stop_inverted;
    int unsigned     stop_positions[int unsigned];
    longint unsigned stops_inverted;
    longint unsigned longest_window;

    // Refusal evidence
    longint unsigned held_from[NUM_MEMS];
    held_span_t      held[NUM_MEMS][$];

    // Fails and events
    infield_fail_t   fails[NUM_MEMS][$];
    int unsigned     reported[NUM_MEMS];
    bit              saturated[NUM_MEMS];
    longint unsigned event_records;
    longint unsigned first_fail_cycle;
    bit              fault_expected;
    bit              fault_optional;
    bit              fault_seen;
    bit              fault_late_flagged;
    bit              prev_rst_n;

    // Status word references
    longint unsigned status_pushes[$];
    longint unsigned status_reference;
    bit              status_from_record;

    // Functional contents
    bit              tracking;
    word_t           image[NUM_MEMS][];
    bit              exempt[NUM_MEMS][int unsigned];
    bit              prev_busy[NUM_MEMS];
    bit              prev_req[NUM_MEMS];
    longint unsigned content_checks;
    bit              overlap_flagged;

    // Coverage of requests around windows
    longint unsigned req_rise[NUM_MEMS];
    longint unsigned busy_rise[NUM_MEMS];
    int unsigned     start_offsets[int];
    longint unsigned last_cycle_requests;

    function new(tb_env env);
      this.env = env;
      ever     = 0;
      engaged  = 0;
      tracking = 0;
      event_records    = 0;
      first_fail_cycle = 0;
      fault_expected   = 0;
      fault_optional   = 0;
      fault_seen       = 0;
      fault_late_flagged = 0;
      prev_rst_n       = 1;
      status_from_record = 0;
      content_checks   = 0;
      overlap_flagged  = 0;
      last_cycle_requests = 0;
      stopped_windows  = 0;
      counted_windows  = 0;
      timed_windows    = 0;
      stops_inverted   = 0;
      longest_window   = 0;
      change_cycle     = 0;
      end_cycle        = 0;
      foreach (last_index[g]) last_index[g] = -1;
      lost_groups = '0;
      foreach (frame_known[g]) begin
        frame_known[g] = 0;
        start_index[g] = 0;
        start_fixed[g] = 0;
      end
      foreach (in_window[m]) begin
        in_window[m]      = 0;
        window_stopped[m] = 0;
        progress[m]       = 0;
        windows[m]        = 0;
        windows_after_fault[m] = 0;
        refusals[m]       = 0;
        words_tested[m]   = 0;
        wraps[m]          = 0;
        reported[m]       = 0;
        saturated[m]      = 0;
        held_from[m]      = 0;
        prev_busy[m]      = 0;
        prev_req[m]       = 0;
        req_rise[m]       = 0;
        busy_rise[m]      = 0;
        last_length[m]    = 0;
        last_fall[m]      = 0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Command
    // -------------------------------------------------------------------------

    function program_t program_of(int unsigned alg_field, int unsigned start);
      return (alg_field == ALG_USER) ? env.user_program(start) : rom_program(alg_field);
    endfunction

    function bit command_valid(word64_t word);
      int unsigned alg_field = int'(word[CF_ALG_LSB+:2]);
      int unsigned start     = int'(word[CF_START_LSB+:5]);
      int unsigned width     = int'(word[CF_WINDOW_LSB+:WINDOW_W]);
      int unsigned cycles    = int'(word[CF_PERIOD_LSB+:PERIOD_W]);
      program_t    candidate;
      if (!env.groups_valid(int'(word[CF_GROUPS_LSB+:8]))) return 0;
      if (!(alg_field inside {ALG_TRANSPARENT, ALG_USER})) return 0;
      candidate = program_of(alg_field, start);
      if (!transparent_capable(candidate)) return 0;
      if (width < program_ops(candidate)) return 0;
      return (cycles >> $clog2(NUM_GROUPS)) >= window_bound(width);
    endfunction

    // Commands refused while the mode runs
    function rcode_e busy_filter(word64_t word, rcode_e kind);
      int unsigned op = int'(word[63:60]);
      if (!engaged || !(kind inside {RC_OK, RC_NOT_AVAILABLE})) return kind;
      if (op inside {OP_RUN, OP_ANALYZE, OP_REPAIR_SOFT, OP_FUSE_PROGRAM, OP_FUSE_LOAD, OP_INFIELD})
        return RC_BUSY;
      if (op == OP_CONFIG && word[CF_REG_LSB+:12] >= REG_UCODE_BASE &&
          word[CF_REG_LSB+:12] < REG_UCODE_BASE + 4 * UCODE_DEPTH)
        return RC_BUSY;
      return kind;
    endfunction

    function void begin_mode(word64_t word);
      int unsigned start = int'(word[CF_START_LSB+:5]);
      ever          = 1;
      engaged       = 1;
      accepted_seen = 0;
      alg           = int'(word[CF_ALG_LSB+:2]);
      window        = int'(word[CF_WINDOW_LSB+:WINDOW_W]);
      period        = int'(word[CF_PERIOD_LSB+:PERIOD_W]);
      groups        = word[CF_GROUPS_LSB+:8];
      prog          = program_of(alg, start);
      word_ops      = program_ops(prog);
      share         = period >> $clog2(NUM_GROUPS);
      bound         = window_bound(window);
      words_per_window = window / word_ops;
      decode_lo     = longint'(cycle) - 8;
      decode_hi     = longint'(cycle) + 1_000_000_000;
      latest_end    = -1;
      mode_windows  = 0;
      change_cycle  = cycle;
      foreach (last_index[g]) last_index[g] = -1;
      foreach (progress[m]) progress[m] = 0;
      lost_groups = '0;
      foreach (frame_known[g]) begin
        frame_known[g] = 0;
        start_index[g] = 0;
        start_fixed[g] = 0;
      end
      tb_note($sformatf("infield: mode alg %0d window %0d (%0d words of %0d operations) period %0d groups 0x%02h, bound %0d",
                        alg, window, words_per_window, word_ops, period, groups, bound));
    endfunction

    // INFIELD completed: OK starts the mode, anything else is already an error
    function void completed(bit ok);
      accepted_seen = 1;
      change_cycle  = cycle;
      if (longint'(cycle) < decode_hi) decode_hi = longint'(cycle);
      if (!ok) engaged = 0;
    endfunction

    // Longest window from its window time, once the decode range has closed
    function void report_bound();
      if (latest_end < 0) return;
      tb_note($sformatf("infield: longest window %0d cycles from its latest possible window time, bound %0d",
                        latest_end - decode_hi, bound));
    endfunction

    function void abort();
      if (!engaged) return;
      report_bound();
      if (mode_windows == 0 && accepted_seen &&
          longint'(cycle) > decode_hi + group_offset(NUM_GROUPS, 1))
        tb_error($sformatf("no window opened in %0d cycles of the in-field mode", longint'(cycle) - decode_hi));
      engaged      = 0;
      end_cycle    = cycle;
      change_cycle = cycle;
      foreach (in_window[m]) if (in_window[m]) window_stopped[m] = 1;
    endfunction

    // rst_n: every register of the mode is reset and pending events are lost
    function void reset();
      engaged      = 0;
      end_cycle    = cycle;
      change_cycle = cycle;
      fault_expected = 0;
      fault_optional = 0;
      fault_seen     = 0;
      status_pushes.delete();
      foreach (in_window[m]) begin
        if (in_window[m]) window_stopped[m] = 1;
        progress[m]  = 0;
        reported[m]  = fails[m].size();
        saturated[m] = 0;
      end
    endfunction

    function bit group_selected(int unsigned group);
      if (lost_groups[group]) return 0;
      return (groups == 8'hFF) || groups[group];
    endfunction

    // The group took its in-field frame between these cycles
    function void frame_taken(int unsigned group, longint first, longint last);
      frame_known[group] = 1;
      frame_lo[group]    = first;
      frame_hi[group]    = last;
    endfunction

    // Late-frame rule: the first window time first + k x P after c + 3k + 6
    function int late_start(longint first, longint taken);
      int k = 0;
      while (first + longint'(k) * period <= taken + 3 * longint'(k) + 6) k++;
      return k;
    endfunction

    // Window time at which a group starts, from the frame and the decode
    // range. A range of candidates is narrowed by the first window's memory,
    // which is always memory 0 of the group at its start.
    function void fix_start(int unsigned group, int index, int unsigned collar);
      int early;
      int late;
      start_fixed[group] = 1;
      if (!frame_known[group]) return;
      early = late_start(decode_hi + group_offset(group, 0), frame_lo[group]);
      late  = late_start(decode_lo + group_offset(group, 0), frame_hi[group]);
      start_index[group] = early;
      for (int k = early; k <= late && k <= index; k++)
        if (round_robin(group, index - k) == collar) start_index[group] = k;
      tb_note($sformatf("infield: group %0d took its frame between %0d and %0d, first window at index %0d (rule gives %0d to %0d)",
                        group, frame_lo[group], frame_hi[group], start_index[group], early, late));
    endfunction

    // The round robin passes over the memories without compare data
    function int unsigned round_robin(int unsigned group, int unsigned step);
      int unsigned order[$];
      for (int unsigned c = 0; c < COLLARS_PER_GROUP; c++)
        if (mem_compare(group * COLLARS_PER_GROUP + c)) order.push_back(c);
      return order[step % order.size()];
    endfunction

    function longint group_offset(int unsigned group, int index);
      return longint'(INFIELD_START_DELAY) + longint'(group) * share + longint'(index) * period;
    endfunction

    // -------------------------------------------------------------------------
    // Windows
    // -------------------------------------------------------------------------

    function bit owns_entry(mem_agent agent);
      if (!env.infield_built || !ever) return 0;
      foreach (env.runs[i])
        if (!env.runs[i].done && env.runs[i].selected[agent.mem] && !env.runs[i].skipped[agent.mem] &&
            !env.runs[i].started[agent.mem])
          return 0;
      return 1;
    endfunction

    function void window_started(mem_agent agent);
      int unsigned m = agent.mem;
      int unsigned g = agent.group;
      int          index = 0;
      longint      base;
      longint      limit;
      int unsigned expected;
      int unsigned bgs[$];

      busy_rise[m] = cycle;
      if (engaged) mode_windows++;
      if (!mem_compare(m)) tb_error($sformatf("INFIELD entered mem %0d, which has no compare data", m));
      if (!engaged) begin
        if (cycle > end_cycle + env.abort_grace)
          tb_error($sformatf("mem %0d entered test mode %0d cycles after the in-field mode ended", m,
                             cycle - end_cycle));
      end else if (!group_selected(g)) begin
        tb_error($sformatf("mem %0d of group %0d entered test mode, the group is not selected", m, g));
      end else begin
        base = decode_lo + group_offset(g, 0);
        if (longint'(cycle) <= base)
          tb_error($sformatf("mem %0d entered test mode at %0d, before the first window time of group %0d (at least %0d)",
                             m, cycle, g, base));
        else index = int'((longint'(cycle) - 1 - base) / period);

        // The window time lies before the cycle of entry
        limit = longint'(cycle) - 1 - group_offset(g, index);
        if (limit < decode_hi) decode_hi = limit;
        if (decode_hi < decode_lo)
          tb_error($sformatf("mem %0d entered at %0d, outside window %0d of group %0d (decode time range %0d to %0d)",
                             m, cycle, index, g, decode_lo, decode_hi));

        // Round robin from memory 0 at the start, a refusal moves on
        if (!start_fixed[g]) begin
          fix_start(g, index, agent.collar);
          last_index[g] = start_index[g] - 1;
        end
        if (index < start_index[g])
          tb_error($sformatf("group %0d opened window %0d before its start at window %0d by the late-frame rule",
                             g, index, start_index[g]));
        if (index <= last_index[g])
          tb_error($sformatf("group %0d opened a second window in period %0d (mem %0d)", g, index, m));
        expected = round_robin(g, index - start_index[g]);
        if (agent.collar != expected)
          tb_error($sformatf("window %0d of group %0d took mem %0d, expected mem %0d", index, g, m,
                             g * COLLARS_PER_GROUP + expected));
        for (int j = last_index[g] + 1; j < index; j++) check_refused(g, j);
        last_index[g] = index;
      end

      // Plan the words of the window
      in_window[m]      = 1;
      window_stopped[m] = !engaged;
      window_index[m]   = index;
      window_rise[m]    = cycle;
      window_first[m]   = progress[m];
      window_end[m]     = progress[m] + window_words(window, word_ops, progress[m], mem_words(m));
      window_ops[m]     = 0;
      window_started_words[m] = 0;
      window_last_op[m] = cycle;
      bgs.push_back(0);
      agent.run          = null;
      agent.iter         = new(m, prog, bgs);
      agent.iter.transparent = 1;
      agent.iter.visit   = window_first[m];
      agent.iter.words   = window_end[m];
      agent.sig_job      = 0;
      agent.job_failed   = 0;
      agent.job_fails    = 0;
      agent.job_start    = cycle;
      agent.test_ops     = 0;
      agent.weight_held  = 0;
      agent.have_element = 0;
    endfunction

    // A window time with no window must have met a refusal
    function void check_refused(int unsigned group, int index);
      int unsigned m = group * COLLARS_PER_GROUP + round_robin(group, index - start_index[group]);
      longint      earliest = decode_lo + group_offset(group, index);
      longint      latest = decode_hi + group_offset(group, index) + bound;
      foreach (held[m][i]) begin
        longint first = (longint'(held[m][i].first) > earliest) ? longint'(held[m][i].first) : earliest;
        if (first > latest) break;
        if (longint'(held[m][i].last) >= first + ENTER_WAIT - 1) begin
          refusals[m]++;
          return;
        end
      end
      tb_error($sformatf("window %0d of group %0d (mem %0d) never opened, and its functional side never held a request for %0d cycles",
                         index, group, m, ENTER_WAIT));
    endfunction

    // Called for every operation of a window before it is compared
    function void operation(mem_agent agent, bit write, int unsigned addr);
      int unsigned m = agent.mem;
      if (!in_window[m]) return;

      // Count the words at the port, each one at an address of its own
      if (window_ops[m] == 0 || addr != window_addr[m]) window_started_words[m]++;
      window_addr[m]    = addr;
      window_last_op[m] = cycle;
      window_ops[m]++;
      if (agent.iter == null) return;

      // After a stop only the write-back may follow
      if (window_stopped[m] && !engaged && cycle > end_cycle + env.abort_grace &&
          !(write && agent.iter.dirty && addr == agent.iter.save_addr))
        tb_error($sformatf("mem %0d: %s at 0x%0h %0d cycles after the in-field mode ended", m,
                           write ? "write" : "read", addr, cycle - end_cycle));
    endfunction

    function void window_ended(mem_agent agent);
      int unsigned m = agent.mem;
      int unsigned g = agent.group;
      longint      offset = group_offset(g, window_index[m]);
      longint      limit;
      longint      length = longint'(cycle - window_rise[m]);
      int unsigned whole;
      int unsigned expected;
      in_window[m] = 0;
      windows[m]++;
      if (fault_seen) windows_after_fault[m]++;
      last_length[m] = cycle - window_rise[m];
      last_fall[m]   = cycle;

      if (window_stopped[m]) begin
        stopped_windows++;
        if (cycle > end_cycle + STOP_BOUND)
          tb_error($sformatf("mem %0d left test mode %0d cycles after the in-field mode ended", m,
                             cycle - end_cycle));
        if (agent.iter != null) begin
          stop_position = int'(agent.iter.issued % word_ops);
          stop_inverted = agent.iter.written_back;
          stop_positions[stop_position]++;
          if (stop_inverted) stops_inverted++;
        end
        agent.iter = null;
        return;
      end

      // A window lasts at most the bound from its window time. func_busy
      // fell in the cycle before the edge that first samples it low.
      limit = longint'(cycle) - 1 - longint'(bound) - offset;
      if (limit > decode_lo) decode_lo = limit;
      if (decode_lo > decode_hi)
        tb_error($sformatf("window %0d of group %0d (mem %0d) ended at %0d, later than the window bound %0d allows (decode time range %0d to %0d)",
                           window_index[m], g, m, cycle, bound, decode_lo, decode_hi));
      if (length > longint'(longest_window)) longest_window = length;
      if (longint'(cycle) - 1 - offset > latest_end) latest_end = longint'(cycle) - 1 - offset;

      // Whole words from where the memory stopped, counted at the port. A
      // word also needs the window's time to allow it, which can end a window
      // of a user algorithm early but never one of algorithm 2.
      counted_windows++;
      whole    = window_ops[m] / word_ops;
      expected = window_end[m] - window_first[m];
      if (window_ops[m] % word_ops != 0 || window_started_words[m] != whole) begin
        tb_error($sformatf("window of mem %0d ended inside a word: %0d operations at %0d addresses, %0d operations a word",
                           m, window_ops[m], window_started_words[m], word_ops));
      end else if (whole != expected) begin
        if (whole > 0 && whole < expected && alg != ALG_TRANSPARENT &&
            longint'(window_last_op[m]) - (decode_lo + offset) > window_time_limit(bound, word_ops)) begin
          tb_note($sformatf("infield: window of mem %0d ended after %0d words, on its time", m, whole));
          timed_windows++;
        end else begin
          tb_error($sformatf("window of mem %0d from word %0d: words tested %0d, expected %0d (window %0d, operations a word %0d)",
                             m, window_first[m], whole, expected, window, word_ops));
        end
      end

      // The next window starts where this one stopped
      words_tested[m] += whole;
      if (window_first[m] + whole >= mem_words(m)) begin
        progress[m] = 0;
        wraps[m]++;
      end else begin
        progress[m] = window_first[m] + whole;
      end
      agent.iter = null;
    endfunction

    // Print the totals of the test
    function void summary(string name);
      longint unsigned total_windows = 0;
      longint unsigned total_refusals = 0;
      longint unsigned total_words = 0;
      longint unsigned total_wraps = 0;
      foreach (windows[m]) begin
        total_windows  += windows[m];
        total_refusals += refusals[m];
        total_words    += words_tested[m];
        total_wraps    += wraps[m];
      end
      $display("test %s: %0d windows (%0d stopped), %0d refusals, %0d words, %0d wraps, longest window %0d cycles from entry",
               name, total_windows, stopped_windows, total_refusals, total_words, total_wraps,
               longest_window);
      $display("test %s: %0d windows with their words counted, %0d of them ended on their time",
               name, counted_windows, timed_windows);
      $display("test %s: %0d in-field fails, %0d EVENT records, %0d content checks, %0d requests in a window's last cycle",
               name, total_fails(), event_records, content_checks, last_cycle_requests);
    endfunction

    // -------------------------------------------------------------------------
    // Fails and events
    // -------------------------------------------------------------------------

    function void fail(mem_agent agent, int unsigned addr, int unsigned element, int unsigned bg);
      infield_fail_t item;
      item.addr    = addr;
      item.element = element;
      item.bg      = bg;
      item.seen    = cycle;

      // A read in flight at a stop may be discarded by the design, or raise
      // the fault as any other fail
      item.optional = !engaged;
      fails[agent.mem].push_back(item);
      if (item.optional) begin
        fault_optional = 1;
        return;
      end
      if (!fault_expected) first_fail_cycle = cycle;
      fault_expected = 1;
    endfunction

    // A stop just before a restoring write looks at the port like a stop
    // after it, because the write-back writes the same word
    function bit stop_visible(int unsigned position);
      mop_t ops[$];
      bit   dirty = 0;
      foreach (prog[i]) for (int j = 0; j <= int'(prog[i].op_count); j++) ops.push_back(prog[i].ops[j]);
      if (position == 0 || position >= ops.size()) return 1;
      for (int unsigned i = 0; i < position; i++) if (ops[i].write) dirty = ops[i].polarity;
      return !(ops[position].write && !ops[position].polarity && dirty);
    endfunction

    // Software cleared the fault, and the next fail raises it again
    function void fault_cleared();
      fault_expected     = 0;
      fault_optional     = 0;
      fault_seen         = 0;
      fault_late_flagged = 0;
    endfunction

    function longint unsigned total_windows();
      longint unsigned total = 0;
      foreach (windows[m]) total += windows[m];
      return total;
    endfunction

    function int unsigned total_fails();
      int unsigned total = 0;
      foreach (fails[m]) total += fails[m].size();
      return total;
    endfunction

    function int unsigned unreported();
      int unsigned total = 0;
      foreach (fails[m]) begin
        if (saturated[m]) continue;
        for (int i = reported[m]; i < fails[m].size(); i++) total += !fails[m][i].optional;
      end
      return total;
    endfunction

    // Once the mode has ended and its events have been read, a fail that a
    // stop let the design drop has no EVENT record left to come
    function void close_events();
      foreach (fails[m]) begin
        reported[m]  = fails[m].size();
        saturated[m] = 0;
      end
    endfunction

    function void event_record(word64_t rec);
      int unsigned m = int'(rec[59:53]);
      int unsigned count = int'(rec[25:18]);
      word64_t     expected;
      event_records++;
      if (m >= NUM_MEMS) begin
        tb_error($sformatf("EVENT record 0x%016h names mem %0d", rec, m));
        return;
      end

      // A saturated count hides how many fails it merged
      if (saturated[m]) begin
        int found = -1;
        for (int i = reported[m]; i < fails[m].size(); i++) begin
          if (event_expected(m, fails[m][i], count) == rec) begin
            found = i;
            break;
          end
        end
        if (found < 0) begin
          tb_error($sformatf("EVENT record 0x%016h after a saturated one matches no later fail of mem %0d",
                             rec, m));
          return;
        end
        reported[m]  = found;
        saturated[m] = 0;
      end

      if (reported[m] >= fails[m].size()) begin
        tb_error($sformatf("EVENT record 0x%016h for mem %0d, which has no fail left to report", rec, m));
        return;
      end
      expected = event_expected(m, fails[m][reported[m]], count);
      if (rec !== expected)
        tb_error($sformatf("EVENT record 0x%016h, expected 0x%016h for fail %0d of mem %0d", rec,
                           expected, reported[m], m));
      if (count == 0) tb_error($sformatf("EVENT record of mem %0d with a zero count", m));
      if (reported[m] + count > fails[m].size())
        tb_error($sformatf("EVENT record of mem %0d counts %0d fails, only %0d are unreported", m,
                           count, fails[m].size() - reported[m]));
      reported[m] += count;
      if (reported[m] > fails[m].size()) reported[m] = fails[m].size();
      if (count == 255) saturated[m] = 1;
      tb_note($sformatf("infield: EVENT mem %0d count %0d, %0d of %0d fails reported", m, count,
                        reported[m], fails[m].size()));
    endfunction

    // -------------------------------------------------------------------------
    // Status word
    // -------------------------------------------------------------------------

    function void status_pushed();
      status_pushes.push_back(cycle);
    endfunction

    function void status_taken();
      status_from_record = 1;
      status_reference   = (status_pushes.size() > 0) ? status_pushes.pop_front() : cycle;
    endfunction

    // Hide a MEMORY fault that an in-field fail allows
    function logic [31:0] status_view(logic [31:0] bits);
      status_word_t status = status_of(bits);
      if ((fault_expected || fault_optional) && status.fault &&
          status.fault_code == 4'(FAULT_MEMORY)) begin
        status.fault      = 1'b0;
        status.fault_code = '0;
      end
      return 32'(status);
    endfunction

    // The infield bit is checked only where the mode did not change
    // meanwhile, because the model cannot time the change exactly
    function bit status_matches(bit value);
      longint unsigned reference = status_from_record ? status_reference : cycle;
      status_from_record = 0;
      if (!ever) return value == 1'b0;
      if (change_cycle + 256 > reference) return 1;
      return value == engaged;
    endfunction

    // -------------------------------------------------------------------------
    // Port monitor, once a cycle with the values of the next edge
    // -------------------------------------------------------------------------

    function void track_contents();
      foreach (image[m]) begin
        image[m] = new[1 << ADDR_W];
        exempt[m].delete();
        if (!sram_registry.exists(m)) continue;
        for (int unsigned i = 0; i < mem_words(m); i++) begin
          int unsigned addr = linear_addr(m, i, 0);
          image[m][addr] = sram_registry[m].peek(addr);
        end
      end
      tracking = 1;
    endfunction

    function void store_word(int unsigned mem, int unsigned addr, word_t data);
      word_t masked = data & mem_mask(mem);
      image[mem][addr] = masked;
    endfunction

    function void exempt_word(int unsigned mem, int unsigned addr);
      exempt[mem][addr] = 1;
    endfunction

    function bit check_contents(int unsigned mem, string where);
      int unsigned wrong = 0;
      if (!tracking || !sram_registry.exists(mem)) return 1;
      content_checks++;
      for (int unsigned i = 0; i < mem_words(mem); i++) begin
        int unsigned addr = linear_addr(mem, i, 0);
        word_t       seen;
        if (exempt[mem].exists(addr)) continue;
        seen = sram_registry[mem].peek(addr);
        if (seen === image[mem][addr]) continue;
        if (wrong < 4)
          tb_error($sformatf("%s: mem %0d word 0x%0h holds 0x%0h, the functional side wrote 0x%0h",
                             where, mem, addr, seen, image[mem][addr]));
        wrong++;
      end
      if (wrong > 4) tb_error($sformatf("%s: mem %0d has %0d changed words", where, mem, wrong));
      return wrong == 0;
    endfunction

    function void check_all_contents(string where);
      int unsigned good = 0;
      foreach (image[m]) good += check_contents(m, where);
      tb_note($sformatf("infield: %s: %0d of %0d memories hold their functional contents", where,
                        good, NUM_MEMS));
    endfunction

    function void tick(longint unsigned now, bit rst_n, logic [NUM_MEMS-1:0] busy,
                       logic [NUM_MEMS-1:0] req, logic [NUM_MEMS-1:0] we,
                       logic [NUM_MEMS-1:0] ce, logic [NUM_MEMS-1:0][ADDR_W-1:0] addr,
                       logic [NUM_MEMS-1:0][MAX_WIDTH-1:0] wdata, logic fault,
                       logic [3:0] fault_code);
      int unsigned busy_groups = 0;
      bit          group_busy[NUM_GROUPS];
      if (!env.armed || env.light || !env.infield_built) return;

      foreach (group_busy[g]) group_busy[g] = 0;
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        // Contents once the collar is functional again
        if (prev_busy[m] && busy[m] !== 1'b1)
          void'(check_contents(m, $sformatf("end of a window of mem %0d", m)));

        // Functional writes
        if (tracking && busy[m] === 1'b0 && req[m] === 1'b1 && (rst_n || ce[m] === 1'b1) &&
            we[m] === 1'b1)
          store_word(m, int'(addr[m]), wdata[m]);

        // Requests held long enough for a refusal
        if (req[m] === 1'b1) begin
          if (!prev_req[m]) begin
            held_from[m] = now;
            req_rise[m]  = now;
          end
          if (now - held_from[m] + 1 == ENTER_WAIT) held[m].push_back('{held_from[m], now});
          else if (now - held_from[m] + 1 > ENTER_WAIT) held[m][$].last = now;
        end
        // Keep the spans by age, because traffic at a high rate holds a
        // request for 16 cycles many times between two windows of a memory
        while (held[m].size() > 0 && held[m][0].last + 16 * longint'(period) + 100_000 < now)
          void'(held[m].pop_front());

        // Requests around the start and in the last cycle of a window
        if (busy[m] === 1'b1 && !prev_busy[m] && now - req_rise[m] < 16)
          start_offsets[int'(req_rise[m]) - int'(now)]++;
        if (busy[m] === 1'b1 && prev_busy[m] && req[m] === 1'b1 && !prev_req[m])
          start_offsets[int'(now - busy_rise[m])]++;
        if (prev_busy[m] && busy[m] === 1'b0 && prev_req[m]) last_cycle_requests++;

        if (busy[m] === 1'b1) group_busy[group_of(m)] = 1;
        prev_busy[m] = (busy[m] === 1'b1);
        prev_req[m]  = (req[m] === 1'b1);
      end

      // One group in test mode at a time
      foreach (group_busy[g]) busy_groups += group_busy[g];
      if (engaged && rst_n && busy_groups > 1 && !overlap_flagged) begin
        overlap_flagged = 1;
        tb_error($sformatf("windows of %0d groups overlap (func_busy 0x%0h)", busy_groups, busy));
      end
      if (busy_groups <= 1) overlap_flagged = 0;

      // MEMORY fault after an in-field fail. A fault that a safety test
      // expects is checked by that test. The model forgets the fault when
      // rst_n falls, and the output clears one edge later.
      if (!rst_n && prev_rst_n) begin
        prev_rst_n = rst_n;
        return;
      end
      prev_rst_n = rst_n;
      if (fault === 1'b1 && !(env.status_fault && fault_code === env.status_fault_code)) begin
        if (!fault_expected && !fault_optional)
          tb_error($sformatf("fault raised with code %0d and no in-field fail", fault_code));
        else if (fault_code !== 4'(FAULT_MEMORY))
          tb_error($sformatf("fault code %0d after an in-field fail, expected MEMORY", fault_code));
        if (!fault_seen) tb_note($sformatf("infield: MEMORY fault %0d cycles after the first fail",
                                           now - first_fail_cycle));
        fault_seen = 1;
      end else if (fault_expected && !fault_seen && !fault_late_flagged &&
                   now > first_fail_cycle + MEMORY_FAULT_DELAY) begin
        fault_late_flagged = 1;
        tb_error($sformatf("no MEMORY fault %0d cycles after the first in-field fail",
                           MEMORY_FAULT_DELAY));
      end
    endfunction
  endclass
