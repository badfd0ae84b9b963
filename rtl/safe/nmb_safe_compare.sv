// Lockstep comparator

module nmb_safe_compare #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned LANE_W = 32
) (
    input logic clk,
    input logic rst_n,

    input  logic [WIDTH-1:0] primary,
    input  logic [WIDTH-1:0] shadow,
    input  logic             inject,
    output logic             mismatch
);

  localparam int unsigned LANES = (WIDTH + LANE_W - 1) / LANE_W;
  localparam int unsigned PADDED_W = LANES * LANE_W;
  localparam int unsigned LANE_IDX_W = (LANES > 1) ? $clog2(LANES) : 1;

  logic [LANE_IDX_W-1:0] inject_lane;
  logic [PADDED_W-1:0] inject_bit;
  logic [PADDED_W-1:0] difference;
  logic [LANES-1:0] lane_diff;

  // Move the forced bit to the next lane after every injection
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_lane <= '0;
    end else if (inject) begin
      inject_lane <= (inject_lane == LANE_IDX_W'(LANES - 1)) ? '0 : inject_lane + 1'b1;
    end
  end

  always_comb begin
    inject_bit = '0;
    inject_bit[inject_lane*LANE_W] = inject;
  end

  // Register the bitwise difference first, so that the copies' own output
  // paths see only one XOR, then reduce each lane and all lanes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      difference <= '0;
    end else begin
      difference <= PADDED_W'(primary ^ shadow) ^ inject_bit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_diff <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_diff[lane] <= |difference[lane*LANE_W+:LANE_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mismatch <= 1'b0;
    end else begin
      mismatch <= |lane_diff;
    end
  end

endmodule
