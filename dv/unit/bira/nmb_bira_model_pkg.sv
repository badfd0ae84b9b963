// Redundancy analysis reference model

package nmb_bira_model_pkg;

  import nmb_cfg::*;
  import nmb_pkg::*;

  typedef enum int {
    SP_FREE,
    SP_LOADED,
    SP_KEPT,
    SP_DEFECTIVE
  } spare_state_e;

  // A fail point: row line {bank, row} and data bit
  typedef struct {
    int unsigned line;
    int unsigned bit_index;
  } point_t;

  // A set of spare lines chosen for the job
  typedef struct {
    int unsigned rows[$];
    int unsigned cols[$];
  } choice_t;

  function automatic string verdict_name(verdict_e verdict);
    case (verdict)
      VD_CLEAN:        return "clean";
      VD_REPAIRABLE:   return "repairable";
      VD_EXHAUSTED:    return "spares exhausted";
      VD_UNREPAIRABLE: return "unrepairable";
      default:         return "unknown";
    endcase
  endfunction

  function automatic string repair_name(repair_t repair);
    string text = "";
    for (int s = 0; s < SPARE_ROWS; s++) begin
      text = {
        text,
        $sformatf(
            "row%0d %s%s%0d ",
            s,
            repair.rows[s].used ? "U" : "-",
            repair.rows[s].defective ? "D" : "-",
            repair.rows[s].row
        )
      };
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      text = {
        text,
        $sformatf(
            "col%0d %s%s%0d ",
            s,
            repair.cols[s].used ? "U" : "-",
            repair.cols[s].defective ? "D" : "-",
            repair.cols[s].bit_index
        )
      };
    end
    return text.substr(0, text.len() - 2);
  endfunction

  function automatic int unsigned row_line(maddr_t addr);
    return int'({addr.bank, addr.row});
  endfunction

  class bira_model;
    repair_t loaded;
    repair_t kept;
    spare_state_e row_state[SPARE_ROWS];
    spare_state_e col_state[SPARE_COLS];
    int unsigned row_line_of[SPARE_ROWS];
    int unsigned col_bit_of[SPARE_COLS];
    int unsigned free_rows;
    int unsigned free_cols;

    point_t points[$];
    bit known[longint];
    int unsigned fails;

    verdict_e verdict;
    repair_t alloc;
    bit overflow;
    int unsigned open_count;
    int unsigned remaining;
    int unsigned least_replaced;
    choice_t best;

    // Search state
    local point_t search_points[$];
    local bit found;
    local int best_cost;

    function new();
      start('0, '0);
    endfunction

    // Take the start state of every spare
    function void start(repair_t loaded_in, repair_t kept_in);
      loaded = loaded_in;
      kept = kept_in;
      free_rows = 0;
      free_cols = 0;
      for (int s = 0; s < SPARE_ROWS; s++) begin
        if (loaded.rows[s].defective || kept.rows[s].defective) begin
          row_state[s]   = SP_DEFECTIVE;
          row_line_of[s] = kept.rows[s].row;
        end else if (loaded.rows[s].used) begin
          row_state[s]   = SP_LOADED;
          row_line_of[s] = loaded.rows[s].row;
        end else if (kept.rows[s].used) begin
          row_state[s]   = SP_KEPT;
          row_line_of[s] = kept.rows[s].row;
        end else begin
          row_state[s]   = SP_FREE;
          row_line_of[s] = 0;
          free_rows++;
        end
      end
      for (int s = 0; s < SPARE_COLS; s++) begin
        if (loaded.cols[s].defective || kept.cols[s].defective) begin
          col_state[s]  = SP_DEFECTIVE;
          col_bit_of[s] = kept.cols[s].bit_index;
        end else if (loaded.cols[s].used) begin
          col_state[s]  = SP_LOADED;
          col_bit_of[s] = loaded.cols[s].bit_index;
        end else if (kept.cols[s].used) begin
          col_state[s]  = SP_KEPT;
          col_bit_of[s] = kept.cols[s].bit_index;
        end else begin
          col_state[s]  = SP_FREE;
          col_bit_of[s] = 0;
          free_cols++;
        end
      end
      points.delete();
      known.delete();
      fails = 0;
    endfunction

    // Add every set bit of one failing read
    function void add_fail(fail_t fail);
      int unsigned line = row_line(fail.addr);
      fails++;
      for (int b = 0; b < MAX_WIDTH; b++) begin
        if (fail.map[b]) begin
          longint key = longint'(line) * 1024 + b;
          if (!known.exists(key)) begin
            point_t point;
            known[key] = 1;
            point.line = line;
            point.bit_index = b;
            points.push_back(point);
          end
        end
      end
    endfunction

    function bit kept_row(int unsigned line);
      for (int s = 0; s < SPARE_ROWS; s++) begin
        if (row_state[s] == SP_KEPT && row_line_of[s] == line) return 1;
      end
      return 0;
    endfunction

    function bit kept_col(int unsigned bit_index);
      for (int s = 0; s < SPARE_COLS; s++) begin
        if (col_state[s] == SP_KEPT && col_bit_of[s] == bit_index) return 1;
      end
      return 0;
    endfunction

    // Points that no kept spare covers
    function void open_points(ref point_t result[$]);
      result.delete();
      foreach (points[p]) begin
        if (!kept_row(points[p].line) && !kept_col(points[p].bit_index))
          result.push_back(points[p]);
      end
    endfunction

    static function bit covered(point_t point, const ref choice_t choice);
      foreach (choice.rows[r]) if (choice.rows[r] == point.line) return 1;
      foreach (choice.cols[c]) if (choice.cols[c] == point.bit_index) return 1;
      return 0;
    endfunction

    // Count chosen lines that land on a loaded spare of their kind
    function int unsigned replaced(const ref choice_t choice);
      int unsigned count = 0;
      for (int s = 0; s < SPARE_ROWS; s++) begin
        if (row_state[s] == SP_LOADED) begin
          foreach (choice.rows[r]) if (choice.rows[r] == row_line_of[s]) count++;
        end
      end
      for (int s = 0; s < SPARE_COLS; s++) begin
        if (col_state[s] == SP_LOADED) begin
          foreach (choice.cols[c]) if (choice.cols[c] == col_bit_of[s]) count++;
        end
      end
      return count;
    endfunction

    // Branch on the row or the bit of the first uncovered point
    local function void branch(int unsigned rows_left, int unsigned cols_left, ref choice_t choice,
                               input bit keep_best);
      int first = -1;
      if (found && !keep_best) return;
      foreach (search_points[p]) begin
        if (!covered(search_points[p], choice)) begin
          first = p;
          break;
        end
      end
      if (first < 0) begin
        int cost;
        found = 1;
        if (!keep_best) return;
        cost = int'(replaced(choice)) * 16 + choice.rows.size() + choice.cols.size();
        if (best_cost < 0 || cost < best_cost) begin
          best_cost = cost;
          best = choice;
        end
        return;
      end
      if (rows_left > 0) begin
        choice.rows.push_back(search_points[first].line);
        branch(rows_left - 1, cols_left, choice, keep_best);
        void'(choice.rows.pop_back());
      end
      if (cols_left > 0) begin
        choice.cols.push_back(search_points[first].bit_index);
        branch(rows_left, cols_left - 1, choice, keep_best);
        void'(choice.cols.pop_back());
      end
    endfunction

    // Search for a cover, keeping the one that replaces fewest loaded spares
    function bit find_cover(const ref point_t targets[$], input int unsigned rows,
                            int unsigned cols, input bit keep_best);
      choice_t choice;
      search_points = targets;
      found = 0;
      best_cost = -1;
      branch(rows, cols, choice, keep_best);
      return found;
    endfunction

    // Allocate must-repair lines and count the points left for the CAM
    function void must_repair(const ref point_t open[$]);
      choice_t must;
      int unsigned rows_left = free_rows;
      int unsigned cols_left = free_cols;
      bit changed = 1;
      bit short_of_spares = 0;
      int unsigned per_line[int unsigned];
      int unsigned per_bit[int unsigned];
      while (changed && !short_of_spares) begin
        per_line.delete();
        per_bit.delete();
        changed = 0;
        foreach (open[p]) begin
          if (!covered(open[p], must)) begin
            per_line[open[p].line] = per_line.exists(open[p].line) ? per_line[open[p].line] + 1 : 1;
            per_bit[open[p].bit_index] = per_bit.exists(open[p].bit_index) ?
                per_bit[open[p].bit_index] + 1 : 1;
          end
        end
        foreach (per_line[line]) begin
          if (!changed && per_line[line] > cols_left) begin
            if (rows_left == 0) short_of_spares = 1;
            else begin
              must.rows.push_back(line);
              rows_left--;
              changed = 1;
            end
          end
        end
        foreach (per_bit[b]) begin
          if (!changed && !short_of_spares && per_bit[b] > rows_left) begin
            if (cols_left == 0) short_of_spares = 1;
            else begin
              must.cols.push_back(b);
              cols_left--;
              changed = 1;
            end
          end
        end
      end
      remaining = 0;
      foreach (open[p]) if (!covered(open[p], must)) remaining++;
      overflow = !short_of_spares && remaining > CAM_DEPTH;
    endfunction

    // Verdict and allocation at the end of the job
    function void finish();
      point_t open[$];
      open_points(open);
      open_count = open.size();
      overflow = 0;
      remaining = 0;
      least_replaced = 0;
      best.rows.delete();
      best.cols.delete();
      alloc = old_allocation();
      if (points.size() == 0) begin
        verdict = VD_CLEAN;
        return;
      end
      must_repair(open);
      if (overflow) begin
        verdict = VD_UNREPAIRABLE;
      end else if (find_cover(open, free_rows, free_cols, 1)) begin
        verdict = VD_REPAIRABLE;
        least_replaced = replaced(best);
        alloc = apply(best);
      end else if (find_cover(points, SPARE_ROWS, SPARE_COLS, 0)) begin
        verdict = VD_EXHAUSTED;
      end else begin
        verdict = VD_UNREPAIRABLE;
      end
    endfunction

    // Allocation before the job, as the image holds it
    function repair_t old_allocation();
      repair_t old = '0;
      for (int s = 0; s < SPARE_ROWS; s++) begin
        old.rows[s].used = (row_state[s] == SP_DEFECTIVE) ? kept.rows[s].used : row_state[s] != SP_FREE;
        old.rows[s].defective = row_state[s] == SP_DEFECTIVE;
        if (old.rows[s].used) old.rows[s].row = RADDR_W'(row_line_of[s]);
      end
      for (int s = 0; s < SPARE_COLS; s++) begin
        old.cols[s].used = (col_state[s] == SP_DEFECTIVE) ? kept.cols[s].used : col_state[s] != SP_FREE;
        old.cols[s].defective = col_state[s] == SP_DEFECTIVE;
        if (old.cols[s].used) old.cols[s].bit_index = BIT_W'(col_bit_of[s]);
      end
      return old;
    endfunction

    // Place the chosen lines on free spares in index order
    function repair_t apply(const ref choice_t choice);
      repair_t result = old_allocation();
      int s = 0;
      foreach (choice.rows[r]) begin
        while (row_state[s] != SP_FREE) s++;
        result.rows[s].used = 1'b1;
        result.rows[s].row  = RADDR_W'(choice.rows[r]);
        for (int l = 0; l < SPARE_ROWS; l++) begin
          if (row_state[l] == SP_LOADED && row_line_of[l] == choice.rows[r]) begin
            result.rows[l].defective = 1'b1;
          end
        end
        s++;
      end
      s = 0;
      foreach (choice.cols[c]) begin
        while (col_state[s] != SP_FREE) s++;
        result.cols[s].used = 1'b1;
        result.cols[s].bit_index = BIT_W'(choice.cols[c]);
        for (int l = 0; l < SPARE_COLS; l++) begin
          if (col_state[l] == SP_LOADED && col_bit_of[l] == choice.cols[c]) begin
            result.cols[l].defective = 1'b1;
          end
        end
        s++;
      end
      return result;
    endfunction

    function bit same_spare_rows(repair_t a, repair_t b, int s);
      return a.rows[s].used == b.rows[s].used && a.rows[s].defective == b.rows[s].defective &&
          (!a.rows[s].used || a.rows[s].row == b.rows[s].row);
    endfunction

    function bit same_spare_cols(repair_t a, repair_t b, int s);
      return a.cols[s].used == b.cols[s].used && a.cols[s].defective == b.cols[s].defective &&
          (!a.cols[s].used || a.cols[s].bit_index == b.cols[s].bit_index);
    endfunction

    // Check an allocation against the rules, an empty answer means accepted
    function string check_alloc(repair_t got);
      repair_t old = old_allocation();
      point_t open[$];
      choice_t chosen;
      int unsigned replaced_count = 0;

      // Compare the spares the job may not change
      if (verdict != VD_REPAIRABLE) begin
        for (int s = 0; s < SPARE_ROWS; s++) begin
          if (!same_spare_rows(got, old, s)) return $sformatf("spare row %0d changed", s);
        end
        for (int s = 0; s < SPARE_COLS; s++) begin
          if (!same_spare_cols(got, old, s)) return $sformatf("spare column %0d changed", s);
        end
        return "";
      end
      for (int s = 0; s < SPARE_ROWS; s++) begin
        case (row_state[s])
          SP_FREE: begin
            if (got.rows[s].defective) return $sformatf("free spare row %0d marked defective", s);
            if (got.rows[s].used) chosen.rows.push_back(got.rows[s].row);
          end
          SP_LOADED: begin
            if (!got.rows[s].used || got.rows[s].row != old.rows[s].row) begin
              return $sformatf("loaded spare row %0d lost its line", s);
            end
            if (got.rows[s].defective) replaced_count++;
          end
          default: begin
            if (!same_spare_rows(got, old, s)) return $sformatf("spare row %0d changed", s);
          end
        endcase
      end
      for (int s = 0; s < SPARE_COLS; s++) begin
        case (col_state[s])
          SP_FREE: begin
            if (got.cols[s].defective)
              return $sformatf("free spare column %0d marked defective", s);
            if (got.cols[s].used) chosen.cols.push_back(got.cols[s].bit_index);
          end
          SP_LOADED: begin
            if (!got.cols[s].used || got.cols[s].bit_index != old.cols[s].bit_index) begin
              return $sformatf("loaded spare column %0d lost its line", s);
            end
            if (got.cols[s].defective) replaced_count++;
          end
          default: begin
            if (!same_spare_cols(got, old, s)) return $sformatf("spare column %0d changed", s);
          end
        endcase
      end

      // Enabled lines must not collide, and a replaced spare needs a new one on its line
      for (int s = 0; s < SPARE_ROWS; s++) begin
        for (int t = 0; t < SPARE_ROWS; t++) begin
          if (s != t && got.rows[s].used && !got.rows[s].defective && got.rows[t].used &&
              !got.rows[t].defective && got.rows[s].row == got.rows[t].row) begin
            return $sformatf("spare rows %0d and %0d both on line %0d", s, t, got.rows[s].row);
          end
        end
        if (row_state[s] == SP_LOADED) begin
          bit on_line = 0;
          foreach (chosen.rows[r]) if (chosen.rows[r] == row_line_of[s]) on_line = 1;
          if (on_line != got.rows[s].defective) begin
            return $sformatf(
                "loaded spare row %0d defective %0d with a new row on its line %0d",
                s,
                got.rows[s].defective,
                on_line
            );
          end
        end
      end
      for (int s = 0; s < SPARE_COLS; s++) begin
        for (int t = 0; t < SPARE_COLS; t++) begin
          if (s != t && got.cols[s].used && !got.cols[s].defective && got.cols[t].used &&
              !got.cols[t].defective && got.cols[s].bit_index == got.cols[t].bit_index) begin
            return
                $sformatf("spare columns %0d and %0d both on bit %0d", s, t, got.cols[s].bit_index);
          end
        end
        if (col_state[s] == SP_LOADED) begin
          bit on_line = 0;
          foreach (chosen.cols[c]) if (chosen.cols[c] == col_bit_of[s]) on_line = 1;
          if (on_line != got.cols[s].defective) begin
            return $sformatf(
                "loaded spare column %0d defective %0d with a new column on its bit %0d",
                s,
                got.cols[s].defective,
                on_line
            );
          end
        end
      end

      // Every point covered, and every new spare covers one
      open_points(open);
      foreach (open[p]) begin
        if (!covered(open[p], chosen)) begin
          return
              $sformatf("point line %0d bit %0d left uncovered", open[p].line, open[p].bit_index);
        end
      end
      foreach (chosen.rows[r]) begin
        bit useful = 0;
        foreach (open[p]) if (open[p].line == chosen.rows[r]) useful = 1;
        if (!useful) return $sformatf("new spare row on line %0d covers no point", chosen.rows[r]);
      end
      foreach (chosen.cols[c]) begin
        bit useful = 0;
        foreach (open[p]) if (open[p].bit_index == chosen.cols[c]) useful = 1;
        if (!useful)
          return $sformatf("new spare column on bit %0d covers no point", chosen.cols[c]);
      end
      if (chosen.rows.size() + chosen.cols.size() != best.rows.size() + best.cols.size() &&
          replaced_count == least_replaced) begin
        return $sformatf(
            "%0d new spares, %0d are enough",
            chosen.rows.size() + chosen.cols.size(),
            best.rows.size() + best.cols.size()
        );
      end
      if (replaced_count != least_replaced) begin
        return $sformatf("%0d loaded spares marked defective, %0d needed", replaced_count,
                         least_replaced);
      end
      return "";
    endfunction

  endclass

endpackage
