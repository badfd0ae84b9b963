// End-of-test solve over the remaining spares

module nmb_bira_solve
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_bira_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic launch,

    // Points and spares left, held stable from launch to result
    input logic [  CAM_DEPTH-1:0]                cam_valid,
    input logic [  CAM_DEPTH-1:0][  RADDR_W-1:0] cam_row,
    input logic [  CAM_DEPTH-1:0][    BIT_W-1:0] cam_col,
    input logic [  CAM_DEPTH-1:0][CAM_DEPTH-1:0] same_row,
    input logic [  CAM_DEPTH-1:0][CAM_DEPTH-1:0] same_col,
    input logic [SPARE_CNT_W-1:0]                rows_left,
    input logic [SPARE_CNT_W-1:0]                cols_left,

    // Loaded spares, which a solution should rather not replace
    input logic [SPARE_ROWS-1:0]              loaded_row_used,
    input logic [SPARE_ROWS-1:0][RADDR_W-1:0] loaded_row_line,
    input logic [SPARE_COLS-1:0]              loaded_col_used,
    input logic [SPARE_COLS-1:0][  BIT_W-1:0] loaded_col_bit,

    output logic                               result_valid,
    output logic                               success,
    output logic [SPARE_ROWS-1:0]              row_used,
    output logic [SPARE_ROWS-1:0][RADDR_W-1:0] row_line,
    output logic [SPARE_COLS-1:0]              col_used,
    output logic [SPARE_COLS-1:0][  BIT_W-1:0] col_bit
);

  localparam int unsigned KEY_W = 2 * SPARE_CNT_W;

  typedef struct packed {
    logic [CAM_DEPTH-1:0]               alive;
    logic [SPARE_ROWS-1:0]              row_used;
    logic [SPARE_ROWS-1:0][RADDR_W-1:0] row_line;
    logic [SPARE_COLS-1:0]              col_used;
    logic [SPARE_COLS-1:0][BIT_W-1:0]   col_bit;
  } trial_t;

  logic [STEPS:0] token;
  trial_t [STEPS-1:0][ORDERS-1:0] trial;
  trial_t [STEPS-1:0][ORDERS-1:0] trial_next;
  trial_t [STEPS:1][ORDERS-1:0] stage;

  logic score_valid;
  logic [ORDERS-1:0] score_success;
  logic [ORDERS-1:0][KEY_W-1:0] score_key;
  trial_t [ORDERS-1:0] score_trial;
  logic [ORDERS-1:0] best;

  function automatic logic [CAM_DEPTH-1:0] first_one(logic [CAM_DEPTH-1:0] vector);
    logic [CAM_DEPTH-1:0] onehot;
    onehot = '0;
    for (int i = CAM_DEPTH - 1; i >= 0; i--) begin
      if (vector[i]) onehot = CAM_DEPTH'(1) << i;
    end
    return onehot;
  endfunction

  // Start every order from the held points
  assign token[0] = launch && !clear;

  always_comb begin
    for (int o = 0; o < ORDERS; o++) begin
      trial[0][o]       = '0;
      trial[0][o].alive = cam_valid;
    end
    for (int t = 1; t < STEPS; t++) begin
      trial[t] = stage[t];
    end
  end

  // Give each order's next spare to its first uncovered point
  always_comb begin
    for (int t = 0; t < STEPS; t++) begin
      for (int o = 0; o < ORDERS; o++) begin
        logic [CAM_DEPTH-1:0] pick;
        logic [RADDR_W-1:0] pick_row;
        logic [BIT_W-1:0] pick_col;
        logic [CAM_DEPTH-1:0] covered;
        logic take_col;
        logic can_take;
        int unsigned rows_taken;
        int unsigned cols_taken;

        trial_next[t][o] = trial[t][o];
        pick = first_one(trial[t][o].alive);
        pick_row = '0;
        pick_col = '0;
        covered = '0;
        take_col = ORDER_TABLE[o][t];
        for (int i = 0; i < CAM_DEPTH; i++) begin
          if (pick[i]) begin
            pick_row = cam_row[i];
            pick_col = cam_col[i];
            covered  = take_col ? same_col[i] : same_row[i];
          end
        end
        rows_taken = $countones(trial[t][o].row_used);
        cols_taken = $countones(trial[t][o].col_used);
        can_take = (pick != '0) &&
            (take_col ? (SPARE_CNT_W'(cols_taken) < cols_left) :
                        (SPARE_CNT_W'(rows_taken) < rows_left));
        if (can_take) begin
          trial_next[t][o].alive = trial[t][o].alive & ~covered;
          if (take_col) begin
            for (int k = 0; k < SPARE_COLS; k++) begin
              if (k == cols_taken) begin
                trial_next[t][o].col_used[k] = 1'b1;
                trial_next[t][o].col_bit[k]  = pick_col;
              end
            end
          end else begin
            for (int k = 0; k < SPARE_ROWS; k++) begin
              if (k == rows_taken) begin
                trial_next[t][o].row_used[k] = 1'b1;
                trial_next[t][o].row_line[k] = pick_row;
              end
            end
          end
        end
      end
    end
  end

  // Register one step per stage
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      token[STEPS:1] <= '0;
    end else begin
      token[STEPS:1] <= token[STEPS-1:0];
    end
  end

  // Load the first stage in every cycle, so that the launch drives only the
  // token and not the enables of every order's trial
  always_ff @(posedge clk) begin
    stage[1] <= trial_next[0];
    for (int t = 1; t < STEPS; t++) begin
      if (token[t]) stage[t+1] <= trial_next[t];
    end
  end

  // Score each order by the loaded spares it would replace, then by spares used
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      score_valid <= 1'b0;
    end else begin
      score_valid <= token[STEPS];
    end
  end

  always_ff @(posedge clk) begin
    if (token[STEPS]) begin
      for (int o = 0; o < ORDERS; o++) begin
        logic [SPARE_CNT_W-1:0] replaced;
        replaced = '0;
        for (int k = 0; k < SPARE_ROWS; k++) begin
          for (int j = 0; j < SPARE_ROWS; j++) begin
            if (stage[STEPS][o].row_used[k] && loaded_row_used[j] &&
                stage[STEPS][o].row_line[k] == loaded_row_line[j]) begin
              replaced = replaced + 1'b1;
            end
          end
        end
        for (int k = 0; k < SPARE_COLS; k++) begin
          for (int j = 0; j < SPARE_COLS; j++) begin
            if (stage[STEPS][o].col_used[k] && loaded_col_used[j] &&
                stage[STEPS][o].col_bit[k] == loaded_col_bit[j]) begin
              replaced = replaced + 1'b1;
            end
          end
        end
        score_success[o] <= (stage[STEPS][o].alive == '0);
        score_key[o] <= {
          replaced,
          SPARE_CNT_W'($countones(stage[STEPS][o].row_used) + $countones(stage[STEPS][o].col_used))
        };
        score_trial[o] <= stage[STEPS][o];
      end
    end
  end

  // Pick the successful order with the lowest key, the lowest order on a tie
  always_comb begin
    for (int o = 0; o < ORDERS; o++) begin
      best[o] = score_success[o];
      for (int p = 0; p < ORDERS; p++) begin
        if (p < o && score_success[p] && score_key[p] <= score_key[o]) best[o] = 1'b0;
        if (p > o && score_success[p] && score_key[p] < score_key[o]) best[o] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= score_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (score_valid) begin
      success  <= (score_success != '0);
      row_used <= '0;
      row_line <= '0;
      col_used <= '0;
      col_bit  <= '0;
      for (int o = 0; o < ORDERS; o++) begin
        if (best[o]) begin
          row_used <= score_trial[o].row_used;
          row_line <= score_trial[o].row_line;
          col_used <= score_trial[o].col_used;
          col_bit  <= score_trial[o].col_bit;
        end
      end
    end
  end

endmodule
