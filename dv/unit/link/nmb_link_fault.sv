// Ring fault injector and slot monitor

module nmb_link_fault
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_link_pkg::*;
#(
    parameter int unsigned HOP = 0
) (
    input  logic  clk,
    input  logic  rst_n,
    input  lane_t ring_in,
    output lane_t ring_out
);

  // Random faults per thousand slots, and extra latency in cycles
  int unsigned              drop_rate = 0;
  int unsigned              corrupt_rate = 0;
  int unsigned              dup_rate = 0;
  int unsigned              delay = 0;

  // Directed loss of frames matching a group and a set of frame types. The whole
  // last check beat is inverted, so that a bit error elsewhere cannot hide the loss.
  bit                       filter_on = 0;
  int unsigned              filter_group = 0;
  bit          [       3:0] filter_frames = '0;
  int                       filter_left = -1;

  // Directed change of one payload beat of the next frame of a group and type,
  // by an XOR with beat_mask
  bit                       beat_on = 0;
  int unsigned              beat_group = 0;
  frame_e                   beat_frame = FT_CMD;
  int unsigned              beat_index = 0;
  logic        [LANE_W-1:0] beat_mask = '0;
  int unsigned              beats_changed = 0;

  // Directed frame written into the next empty slot, with a good or a broken check beat
  bit                       forge_on = 0;
  bit                       forge_broken = 0;
  logic        [BODY_W-1:0] forge_body;
  int unsigned              forged;
  bit                       forging;
  logic        [      15:0] forge_check;

  // What passed, counted at the output
  int unsigned              frames              [         4] [NUM_GROUPS];
  int unsigned              bad_slots;
  int unsigned              dropped;
  int unsigned              corrupted;
  int unsigned              duplicated;
  int unsigned              filtered;
  event                     frame_seen;
  header_t                  seen_header;

  // Sends of one event frame, counted while no fault is injected
  logic        [       2:0] event_key           [NUM_GROUPS];
  int unsigned              event_sends         [NUM_GROUPS];
  int unsigned              event_sends_max;

  int unsigned              beat;
  logic        [LANE_W-1:0] record              [SLOT_BEATS];
  bit                       replay;
  bit                       dup_next;
  bit                       act_drop;
  bit                       act_corrupt;
  int unsigned              corrupt_beat;
  int unsigned              corrupt_bit;
  logic        [BODY_W-1:0] in_body;
  lane_t                    pipe                [         $];

  // CRC-16 with x^16 + x^12 + x^5 + 1, fed one bit at a time, most significant first
  function automatic logic [15:0] crc_beat(logic [15:0] crc, logic [LANE_W-1:0] beat);
    for (int i = LANE_W - 1; i >= 0; i--) begin
      logic feedback;
      feedback = crc[15] ^ beat[i];
      crc = crc << 1;
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  // Check beat k of a slot, high byte first
  function automatic logic [LANE_W-1:0] check_byte(logic [15:0] crc, int unsigned beat);
    return crc[15-(beat-BODY_BEATS)*LANE_W-:LANE_W];
  endfunction

  function automatic bit roll(int unsigned rate);
    return $urandom_range(999) < rate;
  endfunction

  function automatic void clear_counts();
    foreach (frames[f, g]) frames[f][g] = 0;
    bad_slots  = 0;
    dropped    = 0;
    corrupted  = 0;
    duplicated = 0;
    filtered   = 0;
    event_sends_max = 0;
    foreach (event_sends[g]) begin
      event_sends[g] = 0;
      event_key[g]   = '1;
    end
  endfunction

  initial clear_counts();

  // Change the slots as they pass
  always @(posedge clk) begin
    lane_t lane;
    lane = ring_in;
    if (!rst_n) begin
      beat     = SLOT_BEATS;
      forging  = 0;
      dup_next = 0;
      replay   = 0;
      pipe.delete();
      ring_out.start <= 1'b0;
      ring_out.data  <= '0;
    end else begin
      if (lane.start) begin
        beat         = 0;
        replay       = dup_next;
        dup_next     = roll(dup_rate);
        act_drop     = roll(drop_rate);
        act_corrupt  = roll(corrupt_rate);
        corrupt_beat = $urandom_range(SLOT_BEATS - 1);
        corrupt_bit  = $urandom_range(LANE_W - 1);
        if (replay) duplicated++;
        if (act_drop) dropped++;
        if (act_corrupt) corrupted++;
      end else if (beat < SLOT_BEATS) begin
        beat++;
      end
      if (beat < SLOT_BEATS) begin
        logic [LANE_W-1:0] original;
        original = lane.data;
        if (replay) lane.data = record[beat];
        record[beat] = original;
        if (act_drop) lane.data = '0;
        if (act_corrupt && beat == corrupt_beat) lane.data[corrupt_bit] = !lane.data[corrupt_bit];
        if (beat_on && beat == beat_index && beat >= HEADER_BEATS) begin
          header_t header;
          header = in_body[BODY_W-1-:HEADER_W];
          if (header.occupied && int'(header.group) == beat_group && header.frame == beat_frame) begin
            lane.data = lane.data ^ beat_mask;
            beats_changed++;
            beat_on = 0;
          end
        end
        if (beat == 0) begin
          forging = forge_on && !lane.data[LANE_W-1];
          if (forging) begin
            forge_on = 0;
            forged++;
          end
        end
        if (forging && beat < BODY_BEATS) begin
          lane.data   = forge_body[(BODY_BEATS-1-beat)*LANE_W+:LANE_W];
          forge_check = crc_beat((beat == 0) ? '0 : forge_check, lane.data);
        end else if (forging) begin
          lane.data = forge_broken ? ~check_byte(forge_check, beat) : check_byte(forge_check, beat);
        end
        if (beat < BODY_BEATS) in_body[(BODY_BEATS-1-beat)*LANE_W+:LANE_W] = lane.data;
        if (beat == SLOT_BEATS - 1 && filter_on && filter_left != 0) begin
          header_t header;
          header = in_body[BODY_W-1-:HEADER_W];
          if (header.occupied && int'(header.group) == filter_group
              && filter_frames[header.frame]) begin
            lane.data = ~lane.data;
            filtered++;
            if (filter_left > 0) filter_left--;
          end
        end
      end
      pipe.push_back(lane);
      if (pipe.size() > delay) ring_out <= pipe.pop_front();
      else ring_out <= '0;
    end
  end

  // Decode the slots that leave
  int unsigned              out_beat = SLOT_BEATS;
  logic        [BODY_W-1:0] out_body;
  logic        [      15:0] out_check;
  logic        [LANE_W-1:0] out_high;


  always @(posedge clk) begin
    if (!rst_n) begin
      out_beat = SLOT_BEATS;
    end else begin
      if (ring_out.start) out_beat = 0;
      else if (out_beat < SLOT_BEATS) out_beat++;
      if (out_beat < BODY_BEATS) begin
        out_body[(BODY_BEATS-1-out_beat)*LANE_W+:LANE_W] = ring_out.data;
        out_check = crc_beat((out_beat == 0) ? '0 : out_check, ring_out.data);
      end else if (out_beat < SLOT_BEATS - 1) begin
        out_high = ring_out.data;
      end else if (out_beat == SLOT_BEATS - 1) begin
        header_t header;
        header = out_body[BODY_W-1-:HEADER_W];
        if (out_check != {out_high, ring_out.data}) begin
          bad_slots++;
        end else if (header.occupied && int'(header.group) < NUM_GROUPS) begin
          frames[header.frame][header.group]++;
          seen_header = header;
          if (header.frame == FT_RES && header.kind == KIND_W'(UP_EVENT)) begin
            logic [2:0] key;
            key = {1'b0, header.epoch, header.seq};
            event_sends[header.group] = (key == event_key[header.group])
                                        ? event_sends[header.group] + 1 : 1;
            event_key[header.group] = key;
            if (event_sends[header.group] > event_sends_max) begin
              event_sends_max = event_sends[header.group];
            end
          end else if (header.frame == FT_RES) begin
            event_key[header.group] = '1;
          end
          ->frame_seen;
        end
      end
    end
  end

endmodule
