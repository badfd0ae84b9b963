// Link node slot monitor

module nmb_link_slot_mon
  import nmb_cfg::*;
  import nmb_link_pkg::*;
#(
    parameter int unsigned GROUP = 0
) (
    input logic  clk,
    input logic  rst_n,
    input lane_t ring_in,
    input lane_t ring_out
);

  typedef logic [SLOT_BEATS*LANE_W-1:0] slot_t;

  // Slots that entered the node and are not out yet
  slot_t       inbound               [$];
  slot_t       in_slot;
  slot_t       out_slot;
  int unsigned in_beat = SLOT_BEATS;
  int unsigned out_beat = SLOT_BEATS;

  int unsigned passed;
  int unsigned errors;

  function automatic header_t header_of(slot_t slot);
    return header_t'(slot[SLOT_BEATS*LANE_W-1-:HEADER_W]);
  endfunction

  // A node may take only CMD and RACK frames of its own group
  function automatic bit addressed(header_t header);
    return (header.frame inside {FT_CMD, FT_RACK}) && (int'(header.group) == GROUP);
  endfunction

  // Compare each slot that leaves with the same slot on entry
  function automatic void compare(slot_t entered, slot_t sent);
    header_t header;
    header = header_of(entered);
    if (!header.occupied || addressed(header)) return;
    if (sent == entered) begin
      passed++;
      return;
    end
    // Print only the first four, because a broken node repeats the fault on every slot
    errors++;
    if (errors > 4) return;
    $error("node %0d rewrote a frame it does not own (frame %0d, group %0d): %h became %h", GROUP,
           header.frame, header.group, entered, sent);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      inbound.delete();
      in_beat  = SLOT_BEATS;
      out_beat = SLOT_BEATS;
    end else begin
      // Collect entering slots
      if (ring_in.start) in_beat = 0;
      if (in_beat < SLOT_BEATS) begin
        in_slot[(SLOT_BEATS-1-in_beat)*LANE_W+:LANE_W] = ring_in.data;
        in_beat++;
        if (in_beat == SLOT_BEATS) inbound.push_back(in_slot);
      end

      // Collect leaving slots and pair them in order
      if (ring_out.start) out_beat = 0;
      if (out_beat < SLOT_BEATS) begin
        out_slot[(SLOT_BEATS-1-out_beat)*LANE_W+:LANE_W] = ring_out.data;
        out_beat++;
        if (out_beat == SLOT_BEATS) begin
          if (inbound.size() == 0) begin
            errors++;
            $error("node %0d sent a slot that never entered it", GROUP);
          end else begin
            compare(inbound.pop_front(), out_slot);
          end
        end
      end
    end
  end

endmodule
