// Redundancy analysis proof harness

module nmb_bira_formal
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_bira_pkg::*;
#(
    parameter bit WATCH_FAIL = 1'b1
) (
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
    end
  end

  // Repair the watched fail point. PDR does not prove this within minutes, so
  // a task of its own checks it to a bounded depth.
  if (WATCH_FAIL) begin : g_watch_fail
    always_ff @(posedge clk) begin
      if (checking && rst_n) begin
        a_fail_repaired : assert (!repairable || !watch_seen || watch_repaired);
      end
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
