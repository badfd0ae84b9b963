// Job pick pipeline

module nmb_sched_pick
  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pass control
    input logic active,
    input logic sweeping,
    input logic stale,

    // Budget
    input logic [BUDGET_W-1:0] budget,
    input logic [BUDGET_W-1:0] reserved,

    // Dispatcher state
    input logic [NUM_GROUPS-1:0][COLLARS_PER_GROUP-1:0][WEIGHT_W-1:0] weight_grid,
    input logic [NUM_GROUPS-1:0][COLLARS_PER_GROUP-1:0]               pending,
    input logic [NUM_GROUPS-1:0][COLLARS_PER_GROUP-1:0]               queued,
    input logic [NUM_GROUPS-1:0][COLLARS_PER_GROUP-1:0]               skip,
    input logic [NUM_GROUPS-1:0][           WORK_W-1:0]               work,
    input logic [NUM_GROUPS-1:0][         COLLAR_W-1:0]               fifo_head_collar,
    input logic [NUM_GROUPS-1:0]                                      fifo_nonempty,
    input logic [NUM_GROUPS-1:0]                                      group_free,

    // Proposal after the last stage
    output logic    pass_ok,
    output retire_t retire_sel,
    output pick_t   dispatch_sel
);

  localparam int unsigned CPG = COLLARS_PER_GROUP;
  localparam int unsigned LEAVES = 8;

  // Clamp the free budget to the weight range
  logic [  BUDGET_W:0] free_wide;
  logic [WEIGHT_W-1:0] free_cap;

  assign free_wide = {1'b0, budget} - {1'b0, reserved};
  assign free_cap = free_wide[BUDGET_W] ? '0 :
      (free_wide[BUDGET_W-1:WEIGHT_W] != '0) ? '1 : free_wide[WEIGHT_W-1:0];

  // Stage 0: check each memory against the free budget. A memory that the RUN must not test
  // is retired like one over the budget.
  logic [4:0] pass_valid;
  logic [NUM_GROUPS-1:0][CPG-1:0] fits_q;
  logic [NUM_GROUPS-1:0][CPG-1:0] over_q;
  logic budget_wide;

  assign budget_wide = (budget[BUDGET_W-1:WEIGHT_W] != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fits_q <= '0;
      over_q <= '0;
    end else begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        for (int unsigned c = 0; c < CPG; c++) begin
          fits_q[g][c] <= weight_grid[g][c] <= free_cap;
          over_q[g][c] <= (!budget_wide && (weight_grid[g][c] > budget[WEIGHT_W-1:0])) || skip[g][c];
        end
      end
    end
  end

  // Stage 1: pick per group the largest fitting memory and any memory to retire
  pick_t   [LEAVES-1:0] leaf_q;
  retire_t [LEAVES-1:0] retire_q;

  for (genvar g = 0; g < LEAVES; g++) begin : g_leaf
    if (g < NUM_GROUPS) begin : g_real
      localparam order_t ORDER = size_order(g);
      localparam word_list_t WORDS = group_word_list(g);

      logic [CPG-1:0] fresh;
      logic [CPG-1:0] fresh_fit;
      logic [CPG-1:0] fresh_over;
      logic [CPG-1:0] ranked;
      logic [COLLAR_W-1:0] head;
      logic head_valid;
      logic free;
      pick_t pick;
      retire_t retire;

      assign fresh = pending[g] & ~queued[g];
      assign fresh_fit = fresh & fits_q[g] & ~over_q[g];
      assign fresh_over = fresh & over_q[g];
      assign head = fifo_head_collar[g];
      assign head_valid = fifo_nonempty[g];
      assign free = group_free[g];

      for (genvar r = 0; r < CPG; r++) begin : g_rank
        assign ranked[r] = fresh_fit[ORDER[r]];
      end

      // Take the first fitting rank, else the queue head once no fresh memory is left. The
      // fields are OR-ed over a one-hot choice so that no mux chain follows the search.
      always_comb begin
        logic [CPG-1:0] first;
        pick = '0;
        pick.group = GROUP_W'(g);
        pick.work = work[g];
        for (int unsigned r = 0; r < CPG; r++) begin
          first[r] = ranked[r] && ((ranked & ((CPG)'(1) << r) - (CPG)'(1)) == '0);
        end
        for (int unsigned r = 0; r < CPG; r++) begin
          if (first[r]) begin
            pick.collar = pick.collar | ORDER[r];
            pick.words  = pick.words | WORDS[ORDER[r]];
            pick.weight = pick.weight | weight_grid[g][ORDER[r]];
          end
        end
        pick.valid = (ranked != '0);
        if ((fresh & ~over_q[g]) == '0 && head_valid && fits_q[g][head] && !over_q[g][head]) begin
          pick.valid = 1'b1;
          pick.collar = head;
          pick.from_fifo = 1'b1;
          pick.words = WORDS[head];
          pick.weight = weight_grid[g][head];
        end
        pick.valid = pick.valid && free;
      end

      // Retire the lowest fresh memory over the budget, else an over-budget queue head
      always_comb begin
        logic seen;
        logic [CPG-1:0] first;
        retire = '0;
        retire.group = GROUP_W'(g);
        seen = 1'b0;
        for (int unsigned c = 0; c < CPG; c++) begin
          first[c] = fresh_over[c] && !seen;
          seen = seen || fresh_over[c];
        end
        for (int unsigned c = 0; c < CPG; c++) begin
          if (first[c]) begin
            retire.collar = retire.collar | COLLAR_W'(c);
            retire.words  = retire.words | WORDS[c];
          end
        end
        retire.valid = seen;
        if (!seen && head_valid && over_q[g][head]) begin
          retire.valid = 1'b1;
          retire.collar = head;
          retire.from_fifo = 1'b1;
          retire.words = WORDS[head];
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          leaf_q[g]   <= '0;
          retire_q[g] <= '0;
        end else begin
          leaf_q[g]   <= pick;
          retire_q[g] <= retire;
        end
      end
    end else begin : g_pad
      assign leaf_q[g]   = '0;
      assign retire_q[g] = '0;
    end
  end

  // Stages 2 to 4: find the most remaining work, one comparison level per stage
  function automatic pick_t most_work(pick_t low, pick_t high);
    if (low.valid && (!high.valid || low.work >= high.work)) return low;
    return high;
  endfunction

  pick_t [3:0] level1_q;
  pick_t [1:0] level2_q;
  pick_t level3_q;
  retire_t [2:0] retire_pipe_q;
  retire_t retire_first;

  always_comb begin
    logic seen;
    retire_first = '0;
    seen = 1'b0;
    for (int unsigned g = 0; g < LEAVES; g++) begin
      if (retire_q[g].valid && !seen) retire_first = retire_q[g];
      seen = seen || retire_q[g].valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level1_q <= '0;
      level2_q <= '0;
      level3_q <= '0;
      retire_pipe_q <= '0;
    end else begin
      for (int unsigned i = 0; i < 4; i++) level1_q[i] <= most_work(leaf_q[2*i], leaf_q[2*i+1]);
      for (int unsigned i = 0; i < 2; i++) level2_q[i] <= most_work(level1_q[2*i], level1_q[2*i+1]);
      level3_q <= most_work(level2_q[0], level2_q[1]);
      retire_pipe_q <= {retire_pipe_q[1:0], retire_first};
    end
  end

  // A pass is good only if nothing it read changed on its way down
  always_ff @(posedge clk) begin
    if (!rst_n) pass_valid <= '0;
    else if (stale) pass_valid <= '0;
    else pass_valid <= {pass_valid[3:0], active && !sweeping};
  end

  // Hand the last stage on
  assign pass_ok = pass_valid[4];
  assign retire_sel = retire_pipe_q[2];
  assign dispatch_sel = level3_q;

endmodule
