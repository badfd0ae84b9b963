// Link central endpoint

module nmb_link_central
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_link_pkg::*;
#(
    parameter int unsigned TIMEOUT_CYCLES = TIMEOUT,
    parameter int unsigned QUIET_CYCLES   = QUIET
) (
    input  logic                             clk,
    input  logic                             rst_n,
           nmb_ring_if.link                  ring,
    output lane_t                            ring_out,
    input  lane_t                            ring_in,
    output logic            [NUM_GROUPS-1:0] stop_out,
    input  logic            [NUM_GROUPS-1:0] idle_in,
    input  logic            [NUM_GROUPS-1:0] fault_in,
    output logic                             protocol_error
);

  localparam int unsigned TIMER_W = $clog2(TIMEOUT_CYCLES + 1);
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);
  localparam int unsigned RETRY_W = $clog2(RETRY_LIMIT + 1);

  typedef logic [GROUP_W-1:0] group_t;

  // Pick the first request at or after a pointer, else the first one
  function automatic group_t round_robin(logic [NUM_GROUPS-1:0] request, group_t pointer);
    group_t pick;
    pick = pointer;
    for (int index = NUM_GROUPS - 1; index >= 0; index--) begin
      if (request[index]) pick = group_t'(index);
    end
    for (int index = NUM_GROUPS - 1; index >= 0; index--) begin
      if (request[index] && index >= int'(pointer)) pick = group_t'(index);
    end
    return pick;
  endfunction

  function automatic group_t next_group(group_t group);
    return (int'(group) == NUM_GROUPS - 1) ? '0 : group + 1'b1;
  endfunction

  logic                                   in_service;

  // Per-group stop state
  logic     [NUM_GROUPS-1:0]              epoch;
  logic     [NUM_GROUPS-1:0]              line;
  logic     [NUM_GROUPS-1:0]              unreachable;
  logic     [NUM_GROUPS-1:0][QUIET_W-1:0] quiet;

  // Per-group command sender
  logic     [NUM_GROUPS-1:0]              dn_busy;
  logic     [NUM_GROUPS-1:0]              dn_due;
  logic     [NUM_GROUPS-1:0]              dn_seq;
  logic     [NUM_GROUPS-1:0]              dn_started;
  logic     [NUM_GROUPS-1:0][TIMER_W-1:0] dn_timer;
  logic     [NUM_GROUPS-1:0][RETRY_W-1:0] dn_retries;
  dn_kind_e [NUM_GROUPS-1:0]              dn_kind;
  logic     [NUM_GROUPS-1:0][   DN_W-1:0] dn_payload;

  // Per-group result receiver
  logic     [NUM_GROUPS-1:0]              rack_due;
  logic     [NUM_GROUPS-1:0]              rack_seq;
  logic     [NUM_GROUPS-1:0]              up_expect;
  logic     [NUM_GROUPS-1:0]              up_started;
  logic     [NUM_GROUPS-1:0]              answer_due;
  up_kind_e [NUM_GROUPS-1:0]              answer_kind;
  logic     [NUM_GROUPS-1:0]              rx_full;
  (* keep *)logic     [NUM_GROUPS-1:0]              rx_hold;
  logic     [NUM_GROUPS-1:0][ FRAG_W-1:0] rx_frag;
  logic     [NUM_GROUPS-1:0][ KIND_W-1:0] rx_kind;
  logic     [NUM_GROUPS-1:0][  MSG_W-1:0] rx_msg;

  // Per-group event register
  logic     [NUM_GROUPS-1:0]              evt_full;
  event_t   [NUM_GROUPS-1:0]              evt_msg;

  // Transmitter
  logic     [    BEAT_W-1:0]              tx_beat;
  logic     [    BODY_W-1:0]              tx_body;
  logic     [   CHECK_W-1:0]              tx_check;
  logic                                   tx_filled;
  group_t                                 tx_pointer;

  // Receiver
  logic     [    LANE_W-1:0]              rx_data;
  logic     [    BEAT_W-1:0]              rx_beat;
  logic     [    BODY_W-1:0]              rx_body;
  logic     [   CHECK_W-1:0]              rx_check;
  logic                                   rx_check_high;

  // Check the slot on its check beat
  header_t                                rx_header;
  logic     [ PAYLOAD_W-1:0]              rx_payload;
  logic                                   rx_end;
  logic                                   rx_ok;
  group_t                                 rx_group;

  always_comb begin
    rx_header = rx_body[BODY_W-1-:HEADER_W];
    rx_payload = rx_body[PAYLOAD_W-1:0];
    rx_group = rx_header.group;
    rx_end = (rx_beat == BEAT_W'(SLOT_BEATS - 1));
    rx_ok = rx_end && rx_check_high && (rx_check[CHECK_W-1-:LANE_W] == rx_data)
            && rx_header.occupied;
  end

  // Act on the slot one cycle later, while rx_body still holds it. The register
  // keeps the slot check and the group decode off the paths into the message
  // buffers.
  logic                  frame_ok;
  logic [NUM_GROUPS-1:0] frame_for;
  logic [NUM_GROUPS-1:0] hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_ok <= 1'b0;
    end else begin
      frame_ok <= rx_ok && (int'(rx_group) < NUM_GROUPS);
    end
    for (int g = 0; g < NUM_GROUPS; g++) frame_for[g] <= (int'(rx_group) == g);
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      hit[g] = frame_ok && frame_for[g] && !line[g] && (rx_header.epoch == epoch[g]);
    end
  end

  // Sort a message fragment for each group. A result answers a job, a DIAG
  // entry a DIAG request and a signature answer a signature fetch, and an event
  // can come at any time. A DIAG entry takes every fragment, and the others
  // exactly one.
  logic                  rx_event;
  logic                  rx_diag;
  logic                  rx_known;
  logic [NUM_GROUPS-1:0] rx_fits;
  logic [NUM_GROUPS-1:0] res_new;
  logic [NUM_GROUPS-1:0] res_again;
  logic [NUM_GROUPS-1:0] msg_store;
  logic [NUM_GROUPS-1:0] evt_store;
  logic [NUM_GROUPS-1:0] cack_again;

  always_comb begin
    rx_event = (rx_header.kind == KIND_W'(UP_EVENT));
    rx_diag = (rx_header.kind == KIND_W'(UP_DIAG));
    rx_known = rx_header.kind inside {KIND_W'(UP_RESULT), KIND_W'(UP_DIAG), KIND_W'(UP_EVENT),
                                      KIND_W'(UP_SIGNATURE)};
    for (int g = 0; g < NUM_GROUPS; g++) begin
      rx_fits[g] = rx_known && (rx_event || (answer_due[g]
                   && (rx_header.kind == KIND_W'(answer_kind[g]))))
                   && (rx_diag ? (rx_header.last == (int'(rx_frag[g]) == FRAGMENTS - 1))
                               : (rx_header.last && (rx_frag[g] == '0)));
      res_new[g]    = hit[g] && (rx_header.frame == FT_RES) && (rx_header.seq == up_expect[g])
                      && rx_fits[g];
      res_again[g]  = hit[g] && (rx_header.frame == FT_RES) && (rx_header.seq != up_expect[g])
                      && up_started[g];
      msg_store[g] = res_new[g] && !rx_event && !rx_full[g];
      evt_store[g] = res_new[g] && rx_event && !evt_full[g];
      cack_again[g] = hit[g] && (rx_header.frame == FT_CACK) && (rx_header.seq != dn_seq[g])
                      && dn_started[g];
    end
  end

  // Up port
  logic                    out_valid;
  logic                    out_event;
  group_t                  out_group;
  logic                    out_side;
  logic   [    KIND_W-1:0] out_kind    [2];
  logic   [      UP_W-1:0] out_msg     [2];
  group_t                  out_pointer;
  group_t                  evt_pointer;

  // Stop requests and retry expiry
  logic   [NUM_GROUPS-1:0] acked;
  logic   [NUM_GROUPS-1:0] expired;
  logic   [NUM_GROUPS-1:0] give_up;
  logic   [NUM_GROUPS-1:0] lost;
  logic   [NUM_GROUPS-1:0] stop_now;
  logic   [NUM_GROUPS-1:0] merge_now;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      acked[g]     = hit[g] && (rx_header.frame == FT_CACK) && (rx_header.seq == dn_seq[g])
                     && dn_busy[g] && !(dn_due[g] && (dn_retries[g] == '0));
      expired[g]   = dn_busy[g] && !dn_due[g] && !acked[g]
                     && (dn_timer[g] == TIMER_W'(TIMEOUT_CYCLES - 1));
      give_up[g] = expired[g] && (dn_retries[g] == RETRY_W'(RETRY_LIMIT));
      lost[g] = give_up[g] || (fault_in[g] && !line[g]);
      stop_now[g] = !line[g] && (ring.stop[g] || lost[g]);
      merge_now[g] = line[g] && ring.stop[g];
    end
  end

  // Select the offered kind by a copy of out_side. out_side also selects the wide message, and
  // that load made the kind reach both scheduler copies late.
  (* keep *) logic kind_side;

  // Scheduler side. The command's group is decoded beside its ready, with no
  // select by dn_group, because dn_valid and dn_group arrive late.
  logic [NUM_GROUPS-1:0] dn_free;
  logic [NUM_GROUPS-1:0] dn_take;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      dn_free[g] = in_service && !line[g] && !dn_busy[g];
      dn_take[g] = ring.dn_valid && (int'(ring.dn_group) == g) && dn_free[g];
    end
  end

  // Offer each ready line a cycle ahead, so that both scheduler copies take it into a register
  // where it enters. The busy flags enable every wide command register, and a ready line decoded
  // behind that load missed the clock at the scheduler's border.
  logic [NUM_GROUPS-1:0] busy_next;
  logic [NUM_GROUPS-1:0] line_next;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      busy_next[g] = !stop_now[g] && !acked[g] && (dn_busy[g] || dn_take[g]);
      line_next[g] = stop_now[g] || (line[g] && !(!merge_now[g] && (quiet[g] == QUIET_W'(1))
                     && !unreachable[g]));
      ring.dn_ready_next[g] = !busy_next[g] && !line_next[g];
    end
  end

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ring.dn_ready[g]    = dn_free[g];
      ring.idle[g]        = idle_in[g] && (quiet[g] == '0);
      ring.unreachable[g] = unreachable[g];
    end
  end

  assign ring.up_valid   = out_valid;
  assign ring.up_group   = out_group;
  assign ring.up_kind    = up_kind_e'(out_kind[kind_side]);
  assign ring.up_payload = out_msg[out_side];
  assign stop_out        = line;

  // Choose the frame of the next slot. Every second slot leaves empty, so that
  // the nodes always find room for their own frames.
  logic    [NUM_GROUPS-1:0] tx_request;
  group_t                   tx_group;
  logic                     tx_send;
  logic                     tx_rack;
  header_t                  tx_header;
  logic    [ PAYLOAD_W-1:0] tx_payload;
  logic    [    BODY_W-1:0] tx_next;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      tx_request[g] = !line[g] && (rack_due[g] || dn_due[g]);
    end
    tx_group           = round_robin(tx_request, tx_pointer);
    tx_send            = (tx_beat == '0) && !tx_filled && (tx_request != '0);
    tx_rack            = rack_due[tx_group];

    tx_header          = '0;
    tx_header.occupied = tx_send;
    tx_header.frame    = tx_rack ? FT_RACK : FT_CMD;
    tx_header.kind     = tx_rack ? '0 : KIND_W'(dn_kind[tx_group]);
    tx_header.group    = tx_group;
    tx_header.seq      = tx_rack ? rack_seq[tx_group] : dn_seq[tx_group];
    tx_header.epoch    = epoch[tx_group];
    tx_header.last     = 1'b1;
    tx_next            = tx_send ? slot_body(tx_header, '0) : '0;
  end

  // Add the payload a beat after the header, which leaves first. The group pick reached every
  // payload bit through a select of 99 loads and made the slot register miss the clock. The
  // command register of the picked group holds still in that beat, because it is busy until its
  // frame is acknowledged or stopped, and a stop blocks a new command for its quiet interval.
  group_t tx_late_group;
  logic   tx_late_due;

  always_comb begin
    tx_payload = '0;
    if (tx_late_due) tx_payload[DN_W-1:0] = dn_payload[tx_late_group];
  end

  if (HEADER_BEATS < 2) begin : g_header_check
    $error("the payload is added in the second beat, so the header needs two beats");
  end

  // Choose the message for the up port. Events go first, since the scheduler
  // takes them at once and each group has at most one waiting. An event stays
  // through a stop of its group, because the group has already let it go.
  // The picks come from registers alone, and a message whose group stops in
  // the cycle of its pick is not offered, to keep the stop decision off the
  // select of the wide output register.
  logic   out_free;
  logic   out_load;
  group_t out_next;
  logic   evt_load;
  group_t evt_next;
  logic   msg_load;

  always_comb begin
    out_free = !out_valid || ring.up_ready;
    out_next = round_robin(rx_full, out_pointer);
    out_load = (!out_valid || ring.up_ready) && ((rx_full & ~stop_now) != '0);
    evt_next = round_robin(evt_full, evt_pointer);
    evt_load = out_free && (evt_full != '0);
    msg_load = out_load && !evt_load && !stop_now[out_next];
  end

  // Transmit slots
  always_ff @(posedge clk) begin
    if (tx_beat == '0) begin
      ring_out.data <= tx_next[BODY_W-1-:LANE_W];
      tx_body       <= tx_next << LANE_W;
      tx_check      <= check_step('0, tx_next[BODY_W-1-:LANE_W]);
    end else if (int'(tx_beat) >= BODY_BEATS) begin
      ring_out.data <= tx_check[CHECK_W-1-:LANE_W];
      tx_check      <= tx_check << LANE_W;
    end else begin
      ring_out.data <= tx_body[BODY_W-1-:LANE_W];
      tx_body       <= (tx_body << LANE_W) | (BODY_W'(tx_payload) << (2 * LANE_W));
      tx_check      <= check_step(tx_check, tx_body[BODY_W-1-:LANE_W]);
    end
    tx_late_group <= tx_group;

    if (!rst_n) begin
      tx_beat        <= '0;
      tx_filled      <= 1'b0;
      tx_pointer     <= '0;
      tx_late_due    <= 1'b0;
      ring_out.start <= 1'b0;
    end else begin
      ring_out.start <= (tx_beat == '0);
      tx_late_due    <= tx_send && !tx_rack;
      if (tx_beat == BEAT_W'(SLOT_BEATS - 1)) begin
        tx_beat <= '0;
      end else begin
        tx_beat <= tx_beat + 1'b1;
      end
      if (tx_beat == '0) begin
        tx_filled <= tx_send;
        if (tx_send) tx_pointer <= next_group(tx_group);
      end
    end
  end

  // Receive slots, comparing the first check beat a cycle ahead of the last
  always_ff @(posedge clk) begin
    rx_data <= ring_in.data;
    if (int'(rx_beat) < BODY_BEATS) begin
      rx_body  <= {rx_body[BODY_W-LANE_W-1:0], rx_data};
      rx_check <= check_step((rx_beat == '0) ? '0 : rx_check, rx_data);
    end else if (rx_beat == BEAT_W'(BODY_BEATS)) begin
      rx_check      <= rx_check << LANE_W;
      rx_check_high <= (rx_check[CHECK_W-1-:LANE_W] == rx_data);
    end

    if (!rst_n) begin
      rx_beat <= BEAT_W'(SLOT_BEATS);
    end else if (ring_in.start) begin
      rx_beat <= '0;
    end else if (rx_beat != BEAT_W'(SLOT_BEATS)) begin
      rx_beat <= rx_beat + 1'b1;
    end
  end

  // Protocol state of each group
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_service     <= 1'b0;
      epoch          <= '0;
      line           <= '0;
      unreachable    <= '0;
      quiet          <= '0;
      dn_busy        <= '0;
      dn_due         <= '0;
      dn_seq         <= '0;
      dn_started     <= '0;
      dn_timer       <= '0;
      dn_retries     <= '0;
      rack_due       <= '0;
      rack_seq       <= '0;
      up_expect      <= '0;
      up_started     <= '0;
      answer_due     <= '0;
      answer_kind    <= {NUM_GROUPS{UP_RESULT}};
      rx_full        <= '0;
      rx_hold        <= '0;
      rx_frag        <= '0;
      out_valid      <= 1'b0;
      out_side       <= 1'b0;
      kind_side      <= 1'b0;
      out_event      <= 1'b0;
      out_group      <= '0;
      out_pointer    <= '0;
      evt_full       <= '0;
      evt_pointer    <= '0;
      protocol_error <= 1'b0;
    end else begin
      in_service     <= 1'b1;
      protocol_error <= 1'b0;

      // Accept a command from the scheduler
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (dn_take[g]) begin
          dn_busy[g] <= 1'b1;
          dn_due[g]  <= 1'b1;
        end
      end

      // Start the retry timer when the frame leaves
      if (tx_send) begin
        if (tx_rack) begin
          rack_due[tx_group] <= 1'b0;
        end else begin
          dn_due[tx_group]   <= 1'b0;
          dn_timer[tx_group] <= '0;
        end
      end

      // Expect one answer to a job, DIAG request or signature fetch from its first send
      if (tx_send && !tx_rack && (dn_retries[tx_group] == '0)
          && (dn_kind[tx_group] inside {DN_JOB, DN_DIAG_REQ, DN_SIG_FETCH})) begin
        answer_due[tx_group] <= 1'b1;
        unique case (dn_kind[tx_group])
          DN_DIAG_REQ:  answer_kind[tx_group] <= UP_DIAG;
          DN_SIG_FETCH: answer_kind[tx_group] <= UP_SIGNATURE;
          default:      answer_kind[tx_group] <= UP_RESULT;
        endcase
      end

      // Time out and retry. The count is cleared while no command is held, so
      // that the take does not reach it.
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (dn_busy[g] && !dn_due[g] && !(tx_send && !tx_rack && int'(tx_group) == g)) begin
          dn_timer[g] <= dn_timer[g] + 1'b1;
        end
        if (!dn_busy[g]) begin
          dn_retries[g] <= '0;
        end else if (expired[g] && !give_up[g]) begin
          dn_due[g]     <= 1'b1;
          dn_retries[g] <= dn_retries[g] + 1'b1;
        end
      end

      // Act on a received frame. A fragment that finds its buffer full is
      // dropped and sent again, and a repeat is acknowledged again.
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (acked[g]) begin
          dn_busy[g]    <= 1'b0;
          dn_due[g]     <= 1'b0;
          dn_seq[g]     <= !dn_seq[g];
          dn_started[g] <= 1'b1;
        end
        if (hit[g] && !acked[g] && !cack_again[g] && !res_new[g] && !res_again[g]) begin
          protocol_error <= 1'b1;
        end
        if (res_again[g] || msg_store[g] || evt_store[g]) begin
          rack_due[g] <= 1'b1;
          rack_seq[g] <= rx_header.seq;
        end
        if (msg_store[g] || evt_store[g]) begin
          up_expect[g]  <= !up_expect[g];
          up_started[g] <= 1'b1;
        end
        if (msg_store[g]) begin
          if (rx_header.last) begin
            rx_full[g]    <= 1'b1;
            rx_hold[g]    <= 1'b1;
            rx_frag[g]    <= '0;
            answer_due[g] <= 1'b0;
          end else begin
            rx_frag[g] <= rx_frag[g] + 1'b1;
          end
        end
        if (evt_store[g]) evt_full[g] <= 1'b1;
      end

      // Offer a message on the up port
      if (out_valid && ring.up_ready) out_valid <= 1'b0;
      if (evt_load || msg_load) begin
        out_side  <= !out_side;
        kind_side <= !kind_side;
      end
      if (evt_load) begin
        out_valid          <= 1'b1;
        out_event          <= 1'b1;
        out_group          <= evt_next;
        evt_pointer        <= next_group(evt_next);
        evt_full[evt_next] <= 1'b0;
      end else if (msg_load) begin
        out_valid         <= 1'b1;
        out_event         <= 1'b0;
        out_group         <= out_next;
        out_pointer       <= next_group(out_next);
        rx_full[out_next] <= 1'b0;
        rx_hold[out_next] <= 1'b0;
      end

      // Stop, merge and quiet period
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (stop_now[g]) begin
          epoch[g]       <= !epoch[g];
          line[g]        <= 1'b1;
          quiet[g]       <= QUIET_W'(QUIET_CYCLES);
          unreachable[g] <= lost[g];
          dn_busy[g]     <= 1'b0;
          dn_due[g]      <= 1'b0;
          dn_seq[g]      <= 1'b0;
          dn_started[g]  <= 1'b0;
          rack_due[g]    <= 1'b0;
          up_expect[g]   <= 1'b0;
          up_started[g]  <= 1'b0;
          answer_due[g]  <= 1'b0;
          rx_full[g]     <= 1'b0;
          rx_hold[g]     <= 1'b0;
          rx_frag[g]     <= '0;
          if (out_valid && !out_event && !ring.up_ready && int'(out_group) == g) out_valid <= 1'b0;
        end else if (merge_now[g]) begin
          quiet[g]       <= QUIET_W'(QUIET_CYCLES);
          unreachable[g] <= 1'b0;
        end else if (quiet[g] != '0) begin
          quiet[g] <= quiet[g] - 1'b1;
          if (quiet[g] == QUIET_W'(1) && !unreachable[g]) line[g] <= 1'b0;
        end
      end
    end
  end

  // Command and message data. A free sender follows the command port, and the
  // take leaves the command held, so no enable waits for dn_valid.
  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (!dn_busy[g]) begin
        dn_kind[g]    <= ring.dn_kind;
        dn_payload[g] <= ring.dn_payload;
      end
    end

    // Let a buffer that waits for a fragment follow the slot payload, since its slot check comes
    // too late to enable the wide register. The store only moves the fragment count on, and the
    // first fragment clears the rest, so a short message arrives zero-extended. The enable is a
    // kept copy of rx_full, whose own load would slow the pick of the up port.
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (!rx_hold[g]) begin
        if (rx_frag[g] == '0) begin
          rx_kind[g] <= rx_header.kind;
          rx_msg[g]  <= MSG_W'(rx_payload);
        end else begin
          rx_msg[g][rx_frag[g]*PAYLOAD_W+:PAYLOAD_W] <= rx_payload;
        end
      end
      if (evt_store[g]) evt_msg[g] <= rx_payload[$bits(event_t)-1:0];
    end

    // Fill the side that is not offered, every cycle. A load only turns the
    // side over, so that up_ready stays off the enables of the wide registers.
    for (int side = 0; side < 2; side++) begin
      if (out_side != 1'(side)) begin
        out_kind[side] <= (evt_full != '0) ? KIND_W'(UP_EVENT) : rx_kind[out_next];
        out_msg[side]  <= (evt_full != '0) ? UP_W'(evt_msg[evt_next]) : rx_msg[out_next][UP_W-1:0];
      end
    end
  end

endmodule
