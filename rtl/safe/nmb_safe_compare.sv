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

  logic [PADDED_W-1:0] primary_padded;
  logic [PADDED_W-1:0] shadow_padded;
  logic [LANE_IDX_W-1:0] inject_lane;
  logic [LANES-1:0] lane_diff;

  assign primary_padded = PADDED_W'(primary);
  assign shadow_padded  = PADDED_W'(shadow);

  // Move the forced bit to the next lane after every injection
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_lane <= '0;
    end else if (inject) begin
      inject_lane <= (inject_lane == LANE_IDX_W'(LANES - 1)) ? '0 : inject_lane + 1'b1;
    end
  end

  // Reduce each lane, then all lanes, one register stage each
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_diff <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_diff[lane] <= |(primary_padded[lane*LANE_W+:LANE_W] ^ shadow_padded[lane*LANE_W+:LANE_W]
            ^ LANE_W'(inject && (inject_lane == LANE_IDX_W'(lane))));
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
