// Link slot decoder for proofs

module nmb_link_frame_formal
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_link_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  lane_t                lane,
    output logic                 check_beat,
    output logic                 good,
    output header_t              header,
    output logic [PAYLOAD_W-1:0] payload
);

  logic [BEAT_W-1:0] beat;
  logic [BODY_W-1:0] body;
  logic [      15:0] check;
  logic [LANE_W-1:0] check_high;

  // Count beats from the start flag, idle past the last check beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= BEAT_W'(SLOT_BEATS);
    end else if (lane.start) begin
      beat <= BEAT_W'(1);
    end else if (beat != BEAT_W'(SLOT_BEATS)) begin
      beat <= beat + 1'b1;
    end
  end

  // Collect the body and run the CRC over it, first beat most significant
  always_ff @(posedge clk) begin
    if (lane.start) begin
      body  <= BODY_W'(lane.data);
      check <= crc_beat('0, lane.data);
    end else if (int'(beat) < BODY_BEATS) begin
      body  <= {body[BODY_W-LANE_W-1:0], lane.data};
      check <= crc_beat(check, lane.data);
    end else if (int'(beat) == BODY_BEATS) begin
      check_high <= lane.data;
    end
  end

  // Step the CRC-16 (x^16 + x^12 + x^5 + 1) one bit at a time
  function automatic logic [15:0] crc_beat(logic [15:0] crc, logic [LANE_W-1:0] data);
    logic feedback;
    for (int bit_index = LANE_W - 1; bit_index >= 0; bit_index--) begin
      feedback = crc[15] ^ data[bit_index];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  assign check_beat = !lane.start && (beat == BEAT_W'(SLOT_BEATS - 1));
  assign good = check_beat && ({check_high, lane.data} == check);
  assign header = body[BODY_W-1-:HEADER_W];
  assign payload = body[PAYLOAD_W-1:0];

endmodule
