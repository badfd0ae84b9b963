// Link group node checks

module nmb_link_node_chk
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_link_pkg::*;
#(
    parameter int unsigned GROUP = 0
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   stop_next,
    input logic                   stopped,
    input logic                   epoch,
    input logic                   fault,
    input logic                   job_valid,
    input logic                   job_ready,
    input job_t                   job,
    input logic                   dreq_valid,
    input logic                   dreq_ready,
    input diag_req_t              dreq,
    input logic                   ucode_valid,
    input logic                   infield_valid,
    input logic                   sig_valid,
    input logic                   sig_ready,
    input sig_wr_t                sig,
    input logic                   sreq_valid,
    input logic                   sreq_ready,
    input sig_req_t               sreq,
    input logic                   evt_valid,
    input logic                   evt_ready,
    input event_t                 evt,
    input logic                   rx_ok,
    input header_t                rx_header,
    input logic                   up_busy,
    input logic      [FRAG_W-1:0] up_frag,
    input logic      [FRAG_W-1:0] up_last,
    input logic                   up_due,
    input logic                   protocol_error,
    input lane_t                  ring_in,
    input lane_t                  ring_out,
    input dn_kind_e               cmd_kind_seen,
    input logic      [  DN_W-1:0] cmd_payload_seen
);

  // Commands stay offered until taken, unless a stop arrives
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job_ready && !stop_next |=> job_valid && $stable(
      job
  ))
  else $error("group %0d job withdrawn", GROUP);

  a_dreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dreq_valid && !dreq_ready && !stop_next |=> dreq_valid && $stable(
      dreq
  ))
  else $error("group %0d diag request withdrawn", GROUP);

  a_sig_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sig_valid && !sig_ready && !stop_next |=> sig_valid && $stable(
      sig
  ))
  else $error("group %0d signature write withdrawn", GROUP);

  a_sreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sreq_valid && !sreq_ready && !stop_next |=> sreq_valid && $stable(
      sreq
  ))
  else $error("group %0d signature fetch withdrawn", GROUP);

  a_infield_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) infield_valid |=> !infield_valid)
  else $error("group %0d in-field start held", GROUP);

  // Events stay offered until taken, unless a stop arrives
  a_evt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    evt_valid && !evt_ready && !stop_next && !stopped |=> evt_valid && $stable(
      evt
  ))
  else $error("group %0d event withdrawn", GROUP);

  a_ucode_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ucode_valid |=> !ucode_valid)
  else $error("group %0d microcode write held", GROUP);

  // Nothing reaches a stopped group
  a_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    stopped |-> !job_valid && !dreq_valid && !ucode_valid && !infield_valid && !sig_valid
      && !sreq_valid)
  else $error("group %0d given a command while stopped", GROUP);

  a_fault_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(stopped) |-> !fault)
  else $error("group %0d fault kept over a stop", GROUP);

  // A protocol error follows only a frame that passed its check in the current epoch
  a_protocol :
  assert property (@(posedge clk) disable iff (!rst_n)
    protocol_error |-> $past(
      rx_ok && !stopped && !stop_next && !fault && rx_header.epoch == epoch
  ))
  else $error("group %0d protocol error without a good frame of the current epoch", GROUP);

  // A testbench that writes frames of an old epoch onto the ring turns the old-epoch check off
  bit forged_frames;

  initial forged_frames = $test$plusargs("link_forged_frames");

  // The fragment sent stays inside the message buffer
  a_fragment_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_busy |-> up_frag <= up_last && int'(up_last) < FRAGMENTS)
  else $error("group %0d fragment past the end of its message", GROUP);

  // A frame for this group outside a stop is never from an old epoch
  a_old_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || forged_frames)
    rx_ok && !stopped && !stop_next |-> rx_header.epoch == epoch)
  else $error("group %0d frame of an old epoch outlived the quiet period", GROUP);

  // Decode slots independently of the node, with the CRC-16 (x^16 + x^12 +
  // x^5 + 1) run bit by bit over the whole slot, which leaves zero on a good one
  localparam logic [GROUP_W-1:0] ME = GROUP_W'(GROUP);

  function automatic logic [15:0] crc_beat(logic [15:0] crc, logic [LANE_W-1:0] data);
    logic feedback;
    for (int bit_index = LANE_W - 1; bit_index >= 0; bit_index--) begin
      feedback = crc[15] ^ data[bit_index];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  logic [BEAT_W-1:0] in_beat;
  logic [BODY_W-1:0] in_body;
  logic [      15:0] in_crc;
  logic [BEAT_W-1:0] out_beat_seen;
  logic [BODY_W-1:0] out_body;
  logic [      15:0] out_crc;
  logic              in_good;
  logic              out_good;
  logic              out_check;
  header_t           in_header;
  header_t           out_header;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_beat       <= BEAT_W'(SLOT_BEATS);
      out_beat_seen <= BEAT_W'(SLOT_BEATS);
    end else begin
      if (ring_in.start) in_beat <= BEAT_W'(1);
      else if (in_beat != BEAT_W'(SLOT_BEATS)) in_beat <= in_beat + 1'b1;
      if (ring_out.start) out_beat_seen <= BEAT_W'(1);
      else if (out_beat_seen != BEAT_W'(SLOT_BEATS)) out_beat_seen <= out_beat_seen + 1'b1;
    end
    if (ring_in.start) begin
      in_body <= BODY_W'(ring_in.data);
      in_crc  <= crc_beat('0, ring_in.data);
    end else if (int'(in_beat) < SLOT_BEATS - 1) begin
      if (int'(in_beat) < BODY_BEATS) in_body <= {in_body[BODY_W-LANE_W-1:0], ring_in.data};
      in_crc <= crc_beat(in_crc, ring_in.data);
    end
    if (ring_out.start) begin
      out_body <= BODY_W'(ring_out.data);
      out_crc  <= crc_beat('0, ring_out.data);
    end else if (int'(out_beat_seen) < SLOT_BEATS - 1) begin
      if (int'(out_beat_seen) < BODY_BEATS) out_body <= {out_body[BODY_W-LANE_W-1:0], ring_out.data};
      out_crc <= crc_beat(out_crc, ring_out.data);
    end
  end

  assign in_good    = !ring_in.start && in_beat == BEAT_W'(SLOT_BEATS - 1)
                      && crc_beat(in_crc, ring_in.data) == '0;
  assign in_header  = in_body[BODY_W-1-:HEADER_W];
  assign out_check  = !ring_out.start && out_beat_seen == BEAT_W'(SLOT_BEATS - 1);
  assign out_good   = out_check && crc_beat(out_crc, ring_out.data) == '0;
  assign out_header = out_body[BODY_W-1-:HEADER_W];

  // Follow the node with a reference receiver that holds the expected
  // command, acknowledges a repeat of the previous one and hands each command
  // over once
  logic                 frame_good;
  header_t              frame_header;
  logic [PAYLOAD_W-1:0] frame_payload;
  logic                 model_epoch;
  logic                 model_expect;
  logic                 model_started;
  logic                 model_held;
  dn_kind_e             model_kind;
  logic [     DN_W-1:0] model_payload;
  logic                 model_ack_due;
  logic                 model_ack_seq;
  logic                 active;
  logic                 frame_here;
  logic                 handed_over;

  always_ff @(posedge clk) begin
    frame_good    <= in_good && rst_n;
    frame_header  <= in_header;
    frame_payload <= in_body[PAYLOAD_W-1:0];
  end

  assign active = !stopped && !stop_next && !fault;
  assign frame_here = frame_good && frame_header.occupied && frame_header.group == ME
      && frame_header.frame == FT_CMD && active && frame_header.epoch == model_epoch;
  assign handed_over = (job_valid && job_ready) || (dreq_valid && dreq_ready) || ucode_valid
      || infield_valid || (sig_valid && sig_ready) || (sreq_valid && sreq_ready);

  function automatic logic known_kind(logic [KIND_W-1:0] kind);
    return kind inside {KIND_W'(DN_JOB), KIND_W'(DN_DIAG_REQ), KIND_W'(DN_UCODE),
                        KIND_W'(DN_INFIELD), KIND_W'(DN_SIGNATURE), KIND_W'(DN_SIG_FETCH)};
  endfunction

  // Track the slot the node is about to send
  lane_t [2:0] in_history;
  logic        head;
  header_t     head_header;
  logic        head_mine;
  logic        head_fill;
  logic        head_ack;

  always_ff @(posedge clk) begin
    in_history[0].data <= ring_in.data;
    in_history[1].data <= in_history[0].data;
    in_history[2].data <= in_history[1].data;
    if (!rst_n) begin
      in_history[0].start <= 1'b0;
      in_history[1].start <= 1'b0;
      in_history[2].start <= 1'b0;
    end else begin
      in_history[0].start <= ring_in.start;
      in_history[1].start <= in_history[0].start;
      in_history[2].start <= in_history[1].start;
    end
  end

  always_comb begin
    head        = in_history[1].start;
    head_header = header_t'({in_history[1].data, in_history[0].data} >> (2 * LANE_W - HEADER_W));
    head_mine   = head_header.occupied && head_header.group == ME
                  && (head_header.frame == FT_CMD || head_header.frame == FT_RACK);
    head_fill   = active && (model_ack_due || up_due) && (head_mine || !head_header.occupied);
    head_ack    = head_fill && model_ack_due;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_epoch   <= 1'b0;
      model_expect  <= 1'b0;
      model_started <= 1'b0;
      model_held    <= 1'b0;
      model_ack_due <= 1'b0;
    end else begin
      if (head && head_ack) model_ack_due <= 1'b0;
      if (frame_here) begin
        if (frame_header.seq == model_expect) begin
          if (!model_held && known_kind(frame_header.kind)) begin
            model_held    <= 1'b1;
            model_kind    <= dn_kind_e'(frame_header.kind);
            model_payload <= frame_payload[DN_W-1:0];
          end
        end else if (model_started) begin
          model_ack_due <= 1'b1;
          model_ack_seq <= frame_header.seq;
        end
      end
      if (handed_over) begin
        model_held    <= 1'b0;
        model_expect  <= !model_expect;
        model_started <= 1'b1;
        model_ack_due <= 1'b1;
        model_ack_seq <= model_expect;
      end
      if (stop_next && !stopped) begin
        model_epoch   <= !model_epoch;
        model_expect  <= 1'b0;
        model_started <= 1'b0;
        model_held    <= 1'b0;
        model_ack_due <= 1'b0;
      end
    end
  end

  // Hand over exactly the commands the reference holds
  a_hand_over :
  assert property (@(posedge clk) disable iff (!rst_n)
    (job_valid || dreq_valid || ucode_valid || infield_valid || sig_valid || sreq_valid)
      == model_held)
  else $error("group %0d command offered outside the sequence", GROUP);

  a_hand_over_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    model_held |-> cmd_kind_seen == model_kind && cmd_payload_seen == model_payload)
  else $error("group %0d command differs from the frame accepted", GROUP);

  // Send every slot on unchanged, emptied or with the node's frame
  typedef enum logic [1:0] {
    SENT_PASS,
    SENT_FREE,
    SENT_ACK,
    SENT_FRAGMENT
  } sent_e;

  sent_e             sent;
  logic [BEAT_W-1:0] sent_beat;
  logic              sent_seq;
  logic              sent_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent      <= SENT_PASS;
      sent_beat <= BEAT_W'(SLOT_BEATS);
    end else if (head) begin
      sent       <= head_ack ? SENT_ACK : head_fill ? SENT_FRAGMENT : head_mine ? SENT_FREE : SENT_PASS;
      sent_beat  <= '0;
      sent_seq   <= model_ack_seq;
      sent_epoch <= model_epoch;
    end else if (sent_beat != BEAT_W'(SLOT_BEATS)) begin
      sent_beat <= sent_beat + 1'b1;
    end
  end

  a_slot_start :
  assert property (@(posedge clk) disable iff (!rst_n) ring_out.start == in_history[2].start)
  else $error("group %0d slot start moved", GROUP);

  a_slot_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
    sent_beat != BEAT_W'(SLOT_BEATS) && sent == SENT_PASS |-> ring_out.data == in_history[2].data)
  else $error("group %0d changed a slot it does not own", GROUP);

  a_slot_freed :
  assert property (@(posedge clk) disable iff (!rst_n)
    sent_beat != BEAT_W'(SLOT_BEATS) && sent == SENT_FREE |-> ring_out.data == '0)
  else $error("group %0d left a taken slot occupied", GROUP);

  a_slot_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_check && sent_beat != BEAT_W'(SLOT_BEATS) && sent == SENT_ACK |->
      out_good && out_header.occupied && out_header.frame == FT_CACK && out_header.group == ME
      && out_header.seq == sent_seq && out_header.epoch == sent_epoch)
  else $error("group %0d sent a wrong acknowledgement", GROUP);

  a_slot_fragment :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_check && sent_beat != BEAT_W'(SLOT_BEATS) && sent == SENT_FRAGMENT |->
      out_good && out_header.occupied && out_header.frame == FT_RES && out_header.group == ME
      && out_header.epoch == sent_epoch)
  else $error("group %0d sent a damaged fragment", GROUP);

endmodule

bind nmb_link_node nmb_link_node_chk #(
    .GROUP(GROUP)
) u_link_node_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .stop_next     (stop_in[GROUP]),
    .stopped       (stopped),
    .epoch         (epoch),
    .fault         (fault),
    .job_valid     (job.job_valid),
    .job_ready     (job.job_ready),
    .job           (job.job),
    .dreq_valid    (job.dreq_valid),
    .dreq_ready    (job.dreq_ready),
    .dreq          (job.dreq),
    .ucode_valid   (job.ucode_valid),
    .infield_valid (job.infield_valid),
    .sig_valid     (job.sig_valid),
    .sig_ready     (job.sig_ready),
    .sig           (job.sig),
    .sreq_valid    (job.sreq_valid),
    .sreq_ready    (job.sreq_ready),
    .sreq          (job.sreq),
    .evt_valid     (job.evt_valid),
    .evt_ready     (job.evt_ready),
    .evt           (job.evt),
    .rx_ok         (rx_ok),
    .rx_header     (rx_header),
    .up_busy       (up_busy),
    .up_frag       (up_frag),
    .up_last         (up_last),
    .up_due          (up_due),
    .protocol_error  (protocol_error),
    .ring_in         (ring_in),
    .ring_out        (ring_out),
    .cmd_kind_seen   (cmd_kind),
    .cmd_payload_seen(cmd_payload)
);
