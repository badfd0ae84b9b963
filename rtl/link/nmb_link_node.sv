// Link group node

module nmb_link_node
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_link_pkg::*;
#(
    parameter int unsigned GROUP          = 0,
    parameter int unsigned TIMEOUT_CYCLES = TIMEOUT
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  lane_t                           ring_in,
    output lane_t                           ring_out,
    input  logic           [NUM_GROUPS-1:0] stop_in,
    output logic           [NUM_GROUPS-1:0] stop_out,
    input  logic           [NUM_GROUPS-1:0] idle_in,
    output logic           [NUM_GROUPS-1:0] idle_out,
    input  logic           [NUM_GROUPS-1:0] fault_in,
    output logic           [NUM_GROUPS-1:0] fault_out,
           nmb_job_if.node                  job,
    output logic                            protocol_error
);

  localparam int unsigned TIMER_W = $clog2(TIMEOUT_CYCLES + 1);
  localparam int unsigned RETRY_W = $clog2(RETRY_LIMIT + 1);
  localparam logic [GROUP_W-1:0] ME = GROUP_W'(GROUP);

  typedef enum logic [1:0] {
    MODE_PASS = 2'd0,
    MODE_FILL = 2'd1,
    MODE_FREE = 2'd2
  } mode_e;

  // Stop line and epoch
  logic                        stopped;
  logic                        stop_rise;
  logic                        epoch;
  logic                        fault;

  // Command receiver
  logic                        expect_seq;
  logic                        started;
  logic                        cmd_full;
  dn_kind_e                    cmd_kind;
  logic     [        DN_W-1:0] cmd_payload;
  logic                        cack_due;
  logic                        cack_seq;

  // Message sender
  logic                        up_busy;
  logic                        up_due;
  logic                        up_seq;
  logic                        up_started;
  up_kind_e                    up_kind;
  logic     [       MSG_W-1:0] up_msg;
  logic     [      FRAG_W-1:0] up_frag;
  logic     [      FRAG_W-1:0] up_last;
  logic     [     TIMER_W-1:0] up_timer;
  logic     [     RETRY_W-1:0] up_retries;
  logic                        event_turn;

  // Ring path
  lane_t    [HEADER_BEATS-1:0] delay;
  mode_e                       mode;
  logic     [      BEAT_W-1:0] out_beat;
  logic     [      BODY_W-1:0] tx_body;
  logic     [     CHECK_W-1:0] tx_check;

  // Receiver
  logic     [      BEAT_W-1:0] rx_beat;
  logic     [      BODY_W-1:0] rx_body;
  logic     [     CHECK_W-1:0] rx_check;
  logic                        rx_check_high;

  assign stopped   = stop_out[GROUP];
  assign stop_rise = stop_in[GROUP] && !stopped;
  assign job.stop  = stopped;

  // Pass the dedicated lines one hop on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_out  <= '0;
      idle_out  <= '0;
      fault_out <= '0;
    end else begin
      stop_out         <= stop_in;
      idle_out         <= idle_in;
      idle_out[GROUP]  <= job.idle;
      fault_out        <= fault_in;
      fault_out[GROUP] <= fault;
    end
  end

  // Decide what to do with the slot whose header has arrived. A slot addressed
  // here is taken before its check beat is known, since a corrupt frame is lost
  // either way.
  // The node steers on the occupied, frame and group fields alone
  // verilator lint_off UNUSEDSIGNAL
  header_t                 seen;
  // verilator lint_on UNUSEDSIGNAL
  logic                    slot_head;
  logic                    mine;
  logic                    have_frame;
  logic                    send_cack;
  header_t                 own_header;
  logic    [PAYLOAD_W-1:0] own_payload;
  logic    [   BODY_W-1:0] own_body;
  mode_e                   head_mode;

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    logic [HEADER_BEATS*LANE_W-1:0] header_bits;
    // verilator lint_on UNUSEDSIGNAL
    for (int beat = 0; beat < HEADER_BEATS; beat++) begin
      header_bits[beat*LANE_W+:LANE_W] = delay[beat].data;
    end
    seen = header_bits[HEADER_BEATS*LANE_W-1-:HEADER_W];
    slot_head = delay[HEADER_BEATS-1].start;
    mine       = seen.occupied && (seen.group == ME)
                 && ((seen.frame == FT_CMD) || (seen.frame == FT_RACK));
    have_frame = !stopped && !stop_rise && !fault && (cack_due || up_due);
    send_cack = cack_due;

    own_header = '0;
    own_header.occupied = 1'b1;
    own_header.frame = send_cack ? FT_CACK : FT_RES;
    own_header.kind = send_cack ? '0 : KIND_W'(up_kind);
    own_header.group = ME;
    own_header.seq = send_cack ? cack_seq : up_seq;
    own_header.epoch = epoch;
    own_header.last = send_cack || (up_frag == up_last);
    own_payload = '0;
    for (int fragment = 0; fragment < FRAGMENTS; fragment++) begin
      if (!send_cack && up_frag == FRAG_W'(fragment)) begin
        own_payload = up_msg[fragment*PAYLOAD_W+:PAYLOAD_W];
      end
    end
    own_body = slot_body(own_header, own_payload);

    if (have_frame && (mine || !seen.occupied)) begin
      head_mode = MODE_FILL;
    end else if (mine) begin
      head_mode = MODE_FREE;
    end else begin
      head_mode = MODE_PASS;
    end
  end

  logic fill_now;
  assign fill_now = slot_head && (head_mode == MODE_FILL);

  // Forward, fill or free the slot
  always_ff @(posedge clk) begin
    delay[0].data <= ring_in.data;
    for (int beat = 1; beat < HEADER_BEATS; beat++) delay[beat].data <= delay[beat-1].data;

    if (slot_head) begin
      tx_body  <= own_body << LANE_W;
      tx_check <= check_step('0, own_body[BODY_W-1-:LANE_W]);
      case (head_mode)
        MODE_FILL: ring_out.data <= own_body[BODY_W-1-:LANE_W];
        MODE_FREE: ring_out.data <= '0;
        default:   ring_out.data <= delay[HEADER_BEATS-1].data;
      endcase
    end else begin
      case (mode)
        MODE_FILL: begin
          if (int'(out_beat) >= BODY_BEATS) begin
            ring_out.data <= tx_check[CHECK_W-1-:LANE_W];
            tx_check      <= tx_check << LANE_W;
          end else begin
            ring_out.data <= tx_body[BODY_W-1-:LANE_W];
            tx_body       <= tx_body << LANE_W;
            tx_check      <= check_step(tx_check, tx_body[BODY_W-1-:LANE_W]);
          end
        end
        MODE_FREE: ring_out.data <= '0;
        default:   ring_out.data <= delay[HEADER_BEATS-1].data;
      endcase
    end

    if (!rst_n) begin
      for (int beat = 0; beat < HEADER_BEATS; beat++) delay[beat].start <= 1'b0;
      ring_out.start <= 1'b0;
      mode           <= MODE_PASS;
      out_beat       <= BEAT_W'(SLOT_BEATS);
    end else begin
      delay[0].start <= ring_in.start;
      for (int beat = 1; beat < HEADER_BEATS; beat++) delay[beat].start <= delay[beat-1].start;
      ring_out.start <= slot_head;
      if (slot_head) begin
        mode     <= head_mode;
        out_beat <= BEAT_W'(1);
      end else if (out_beat != BEAT_W'(SLOT_BEATS)) begin
        out_beat <= out_beat + 1'b1;
      end
    end
  end

  // Collect every slot and check it. The first check beat is compared a cycle
  // ahead, so that the decision sees one byte compare as before.
  logic [LANE_W-1:0] rx_data;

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

  // A command fills the payload from bit 0, and the last flag only matters to the centre
  // verilator lint_off UNUSEDSIGNAL
  header_t                 rx_header;
  logic    [PAYLOAD_W-1:0] rx_payload;
  // verilator lint_on UNUSEDSIGNAL
  logic                    rx_ok;
  logic                    rx_match;
  logic                    rx_known;
  logic                    cmd_new;
  logic                    cmd_again;
  logic                    rack_new;
  logic                    rack_again;
  logic                    up_sent;

  // Judge a command or acknowledgement of this group that passed its check in
  // the current epoch. Anything else that arrives is dropped silently.
  always_comb begin
    rx_header = rx_body[BODY_W-1-:HEADER_W];
    rx_payload = rx_body[PAYLOAD_W-1:0];
    rx_ok      = (rx_beat == BEAT_W'(SLOT_BEATS - 1)) && rx_check_high
                 && (rx_check[CHECK_W-1-:LANE_W] == rx_data)
                 && rx_header.occupied && (rx_header.group == ME)
                 && ((rx_header.frame == FT_CMD) || (rx_header.frame == FT_RACK));
    rx_match = rx_ok && !stopped && !stop_rise && !fault && (rx_header.epoch == epoch);
    rx_known = rx_header.kind inside {KIND_W'(DN_JOB), KIND_W'(DN_DIAG_REQ), KIND_W'(DN_UCODE),
                                      KIND_W'(DN_INFIELD), KIND_W'(DN_SIGNATURE),
                                      KIND_W'(DN_SIG_FETCH)};
    up_sent = up_busy && !(up_due && (up_retries == '0));
    cmd_new = rx_match && (rx_header.frame == FT_CMD) && (rx_header.seq == expect_seq) && rx_known;
    cmd_again = rx_match && (rx_header.frame == FT_CMD) && (rx_header.seq != expect_seq) && started;
    rack_new = rx_match && (rx_header.frame == FT_RACK) && (rx_header.seq == up_seq) && up_sent;
    rack_again = rx_match && (rx_header.frame == FT_RACK) && (rx_header.seq != up_seq) && up_started;
  end

  // Hand commands to the group
  logic cmd_taken;

  always_comb begin
    job.job_valid = cmd_full && (cmd_kind == DN_JOB);
    job.job = job_t'(cmd_payload[$bits(job_t)-1:0]);
    job.dreq_valid = cmd_full && (cmd_kind == DN_DIAG_REQ);
    job.dreq = diag_req_t'(cmd_payload[$bits(diag_req_t)-1:0]);
    job.ucode_valid = cmd_full && (cmd_kind == DN_UCODE);
    job.ucode = ucode_wr_t'(cmd_payload[$bits(ucode_wr_t)-1:0]);
    job.infield_valid = cmd_full && (cmd_kind == DN_INFIELD);
    job.infield = infield_t'(cmd_payload[$bits(infield_t)-1:0]);
    job.sig_valid = cmd_full && (cmd_kind == DN_SIGNATURE);
    job.sig = sig_wr_t'(cmd_payload[$bits(sig_wr_t)-1:0]);
    job.sreq_valid = cmd_full && (cmd_kind == DN_SIG_FETCH);
    job.sreq = sig_req_t'(cmd_payload[$bits(sig_req_t)-1:0]);
    cmd_taken       = (job.job_valid && job.job_ready) || (job.dreq_valid && job.dreq_ready)
                      || job.ucode_valid || job.infield_valid || (job.sig_valid && job.sig_ready)
                      || (job.sreq_valid && job.sreq_ready);
  end

  // Take messages from the group, and drop them while stopped. An event and a
  // result, DIAG answer or signature answer offered together take turns, so
  // that neither side can hold the other off.
  logic up_free;
  logic hold_other;
  logic hold_event;
  logic res_take;
  logic drsp_take;
  logic srsp_take;
  logic evt_take;
  logic answer_ahead;

  always_comb begin
    up_free        = !stopped && !up_busy && !fault;
    hold_other     = job.evt_valid && event_turn;
    hold_event     = !event_turn && (job.res_valid || job.drsp_valid || job.srsp_valid);
    answer_ahead   = job.res_valid || job.drsp_valid;
    job.res_ready  = stopped || (!up_busy && !fault && !hold_other);
    job.drsp_ready = stopped || (!up_busy && !fault && !hold_other && !job.res_valid);
    job.srsp_ready = stopped || (!up_busy && !fault && !hold_other && !answer_ahead);
    job.evt_ready  = stopped || (!up_busy && !fault && !hold_event);
    res_take       = up_free && !hold_other && job.res_valid;
    drsp_take      = up_free && !hold_other && !job.res_valid && job.drsp_valid;
    srsp_take      = up_free && !hold_other && !answer_ahead && job.srsp_valid;
    evt_take       = up_free && !hold_event && job.evt_valid;
  end

  // Protocol state
  logic expired;

  assign expired = up_busy && !up_due && (up_timer == TIMER_W'(TIMEOUT_CYCLES - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch          <= 1'b0;
      fault          <= 1'b0;
      expect_seq     <= 1'b0;
      started        <= 1'b0;
      cmd_full       <= 1'b0;
      cack_due       <= 1'b0;
      cack_seq       <= 1'b0;
      up_busy        <= 1'b0;
      up_due         <= 1'b0;
      up_seq         <= 1'b0;
      up_started     <= 1'b0;
      up_frag        <= '0;
      up_last        <= '0;
      up_timer       <= '0;
      up_retries     <= '0;
      event_turn     <= 1'b0;
      protocol_error <= 1'b0;
    end else begin
      protocol_error <= 1'b0;

      // Send the acknowledgement or a fragment
      if (fill_now) begin
        if (send_cack) begin
          cack_due <= 1'b0;
        end else begin
          up_due   <= 1'b0;
          up_timer <= '0;
        end
      end

      // Time out and retry, then give up
      if (up_busy && !up_due && !(fill_now && !send_cack)) up_timer <= up_timer + 1'b1;
      if (expired) begin
        if (up_retries == RETRY_W'(RETRY_LIMIT)) begin
          fault   <= 1'b1;
          up_busy <= 1'b0;
        end else begin
          up_due     <= 1'b1;
          up_retries <= up_retries + 1'b1;
        end
      end

      // Take a message from the group
      if (res_take || drsp_take) begin
        up_busy    <= 1'b1;
        up_due     <= 1'b1;
        up_frag    <= '0;
        up_last    <= res_take ? '0 : FRAG_W'(FRAGMENTS - 1);
        up_retries <= '0;
        event_turn <= 1'b1;
      end else if (srsp_take || evt_take) begin
        up_busy    <= 1'b1;
        up_due     <= 1'b1;
        up_frag    <= '0;
        up_last    <= '0;
        up_retries <= '0;
        event_turn <= srsp_take;
      end

      // Act on a frame for this group. A repeat of the command held or of an
      // acknowledgement already taken is dropped.
      if (cmd_new) begin
        if (!cmd_full) cmd_full <= 1'b1;
      end
      if (cmd_again) begin
        cack_due <= 1'b1;
        cack_seq <= rx_header.seq;
      end
      if (rack_new) begin
        up_seq     <= !up_seq;
        up_started <= 1'b1;
        up_retries <= '0;
        up_timer   <= '0;
        if (up_frag == up_last) begin
          up_busy <= 1'b0;
          up_due  <= 1'b0;
        end else begin
          up_frag <= up_frag + 1'b1;
          up_due  <= 1'b1;
        end
      end
      if (rx_match && !cmd_new && !cmd_again && !rack_new && !rack_again) protocol_error <= 1'b1;

      // Hand a command over and acknowledge it
      if (cmd_taken) begin
        cmd_full   <= 1'b0;
        expect_seq <= !expect_seq;
        started    <= 1'b1;
        cack_due   <= 1'b1;
        cack_seq   <= expect_seq;
      end

      // Start a new epoch on the stop line
      if (stop_rise) begin
        epoch      <= !epoch;
        fault      <= 1'b0;
        expect_seq <= 1'b0;
        started    <= 1'b0;
        cmd_full   <= 1'b0;
        cack_due   <= 1'b0;
        up_busy    <= 1'b0;
        up_due     <= 1'b0;
        up_seq     <= 1'b0;
        up_started <= 1'b0;
        event_turn <= 1'b0;
      end
    end
  end

  // Command and message data
  always_ff @(posedge clk) begin
    if (cmd_new && !cmd_full) begin
      cmd_kind    <= dn_kind_e'(rx_header.kind);
      cmd_payload <= rx_payload[DN_W-1:0];
    end
    if (res_take) begin
      up_kind <= UP_RESULT;
      up_msg  <= MSG_W'(job.res);
    end else if (drsp_take) begin
      up_kind <= UP_DIAG;
      up_msg  <= MSG_W'(job.drsp);
    end else if (srsp_take) begin
      up_kind <= UP_SIGNATURE;
      up_msg  <= MSG_W'(job.srsp);
    end else if (evt_take) begin
      up_kind <= UP_EVENT;
      up_msg  <= MSG_W'(job.evt);
    end
  end

endmodule
