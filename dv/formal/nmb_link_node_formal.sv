// Link node proof harness

module nmb_link_node_formal
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_link_pkg::*;
#(
    parameter int unsigned GROUP  = 0,
    parameter bit          CENTRE = 1'b0,
    parameter bit          REUSE  = CENTRE
) (
    input logic                  clk,
    input logic                  rst_n,
    input lane_t                 ring_in,
    input logic [NUM_GROUPS-1:0] stop_in,
    input logic [NUM_GROUPS-1:0] idle_in,
    input logic [NUM_GROUPS-1:0] fault_in,
    input logic                  job_ready,
    input logic                  dreq_ready,
    input logic                  sig_ready,
    input logic                  sreq_ready,
    input logic                  group_idle,
    input logic                  advance,
    input dn_kind_e              next_kind,
    input logic [      DN_W-1:0] next_payload
);

  localparam logic [GROUP_W-1:0] ME = GROUP_W'(GROUP);

  // Use the node's own mode codes
  typedef enum logic [1:0] {
    OUT_PASS = 2'd0,
    OUT_FILL = 2'd1,
    OUT_FREE = 2'd2
  } out_mode_e;

  lane_t                  ring_out;
  logic [NUM_GROUPS-1:0]  stop_out;
  logic [NUM_GROUPS-1:0]  idle_out;
  logic [NUM_GROUPS-1:0]  fault_out;
  logic                   protocol_error;

  nmb_job_if job ();

  nmb_link_node #(
      .GROUP(GROUP)
  ) u_node (
      .clk           (clk),
      .rst_n         (rst_n),
      .ring_in       (ring_in),
      .ring_out      (ring_out),
      .stop_in       (stop_in),
      .stop_out      (stop_out),
      .idle_in       (idle_in),
      .idle_out      (idle_out),
      .fault_in      (fault_in),
      .fault_out     (fault_out),
      .job           (job.node),
      .protocol_error(protocol_error)
  );

  // Keep the group's message side quiet
  assign job.job_ready  = job_ready;
  assign job.dreq_ready = dreq_ready;
  assign job.idle       = group_idle;
  assign job.res_valid  = 1'b0;
  assign job.res        = '0;
  assign job.drsp_valid = 1'b0;
  assign job.drsp       = '0;
  assign job.evt_valid  = 1'b0;
  assign job.evt        = '0;
  assign job.sig_ready  = sig_ready;
  assign job.sreq_ready = sreq_ready;
  assign job.srsp_valid = 1'b0;
  assign job.srsp       = '0;

  // Start in reset and hold every reset for two cycles
  logic       checking = 1'b0;
  logic [1:0] reset_cycles = 2'd0;
  logic       reset_q = 1'b1;

  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
    if (rst_n) begin
      reset_cycles <= 2'd0;
    end else if (reset_cycles != 2'd3) begin
      reset_cycles <= reset_cycles + 2'd1;
    end
    if (!rst_n) checking <= 1'b1;
  end

  assume property (@(posedge clk) checking || !rst_n);
  assume property (@(posedge clk) !rst_n || !reset_q || reset_cycles >= 2'd2);

  // Keep slots at least one slot length apart, none starting in or just after reset
  logic [BEAT_W-1:0] since_start = BEAT_W'(SLOT_BEATS);

  always_ff @(posedge clk) begin
    if (ring_in.start) since_start <= BEAT_W'(1);
    else if (since_start != BEAT_W'(SLOT_BEATS)) since_start <= since_start + 1'b1;
  end

  assume property (@(posedge clk) !ring_in.start || since_start == BEAT_W'(SLOT_BEATS));
  assume property (@(posedge clk) !ring_in.start || (rst_n && !reset_q));

  // Decode the slots on both sides
  logic                 in_check;
  logic                 in_good;
  header_t              in_header;
  logic [PAYLOAD_W-1:0] in_payload;
  logic                 out_check;
  logic                 out_good;
  header_t              out_header;
  logic [PAYLOAD_W-1:0] out_payload;

  nmb_link_frame_formal u_in_frame (
      .clk       (clk),
      .rst_n     (rst_n),
      .lane      (ring_in),
      .check_beat(in_check),
      .good      (in_good),
      .header    (in_header),
      .payload   (in_payload)
  );

  nmb_link_frame_formal u_out_frame (
      .clk       (clk),
      .rst_n     (rst_n),
      .lane      (ring_out),
      .check_beat(out_check),
      .good      (out_good),
      .header    (out_header),
      .payload   (out_payload)
  );

  // Leave acknowledgements and fragments of the group to this node
  assume property (@(posedge clk) !in_good || !in_header.occupied || in_header.group != ME
                   || in_header.frame == FT_CMD || in_header.frame == FT_RACK);

  // Delay the input as the node does, starts cleared in reset
  lane_t [2:0] in_history;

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

  // Model the receiver as the link specification states it
  logic                 model_stopped;
  logic                 model_epoch;
  logic                 model_expect;
  logic                 model_started;
  logic                 model_held;
  dn_kind_e             model_kind;
  logic [     DN_W-1:0] model_payload;
  logic                 model_ack_due;
  logic                 model_ack_seq;
  logic                 model_error;
  logic                 frame_known;

  logic                 frame_good;
  header_t              frame_header;
  logic [PAYLOAD_W-1:0] frame_payload;
  logic                 stop_rise;
  logic                 active;
  logic                 frame_here;
  logic                 taken;
  logic                 head;
  header_t              head_header;
  logic                 head_mine;
  out_mode_e            head_mode;

  always_ff @(posedge clk) begin
    frame_good    <= in_good && rst_n;
    frame_header  <= in_header;
    frame_payload <= in_payload;
  end

  always_comb begin
    stop_rise   = stop_in[GROUP] && !model_stopped;
    active      = !model_stopped && !stop_rise;
    frame_here  = frame_good && frame_header.occupied && frame_header.group == ME
                  && (frame_header.frame == FT_CMD || frame_header.frame == FT_RACK)
                  && active && frame_header.epoch == model_epoch;
    frame_known = frame_header.kind inside {KIND_W'(DN_JOB), KIND_W'(DN_DIAG_REQ),
                  KIND_W'(DN_UCODE), KIND_W'(DN_INFIELD), KIND_W'(DN_SIGNATURE),
                  KIND_W'(DN_SIG_FETCH)};
    taken       = model_held && ((model_kind == DN_JOB && job_ready)
                  || (model_kind == DN_DIAG_REQ && dreq_ready)
                  || model_kind == DN_UCODE || model_kind == DN_INFIELD
                  || (model_kind == DN_SIGNATURE && sig_ready)
                  || (model_kind == DN_SIG_FETCH && sreq_ready));
    head        = in_history[1].start;
    head_header = header_t'({in_history[1].data, in_history[0].data} >> (2 * LANE_W - HEADER_W));
    head_mine   = head_header.occupied && head_header.group == ME
                  && (head_header.frame == FT_CMD || head_header.frame == FT_RACK);
    if (active && model_ack_due && (head_mine || !head_header.occupied)) head_mode = OUT_FILL;
    else if (head_mine) head_mode = OUT_FREE;
    else head_mode = OUT_PASS;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_stopped <= 1'b0;
      model_epoch   <= 1'b0;
      model_expect  <= 1'b0;
      model_started <= 1'b0;
      model_held    <= 1'b0;
      model_ack_due <= 1'b0;
      model_ack_seq <= 1'b0;
      model_error   <= 1'b0;
    end else begin
      model_stopped <= stop_in[GROUP];
      model_error   <= 1'b0;

      // Send the pending acknowledgement
      if (head && head_mode == OUT_FILL) model_ack_due <= 1'b0;

      // Hold a new command, acknowledge a repeat, refuse a gap or an unknown kind
      if (frame_here && frame_header.frame == FT_CMD) begin
        if (frame_header.seq == model_expect && !frame_known) begin
          model_error <= 1'b1;
        end else if (frame_header.seq == model_expect) begin
          if (!model_held) begin
            model_held    <= 1'b1;
            model_kind    <= dn_kind_e'(frame_header.kind);
            model_payload <= frame_payload[DN_W-1:0];
          end
        end else if (model_started) begin
          model_ack_due <= 1'b1;
          model_ack_seq <= frame_header.seq;
        end else begin
          model_error <= 1'b1;
        end
      end

      // Refuse every acknowledgement, since the group sends no fragment
      if (frame_here && frame_header.frame == FT_RACK) model_error <= 1'b1;

      // Hand the command over and acknowledge it
      if (taken) begin
        model_held    <= 1'b0;
        model_expect  <= !model_expect;
        model_started <= 1'b1;
        model_ack_due <= 1'b1;
        model_ack_seq <= model_expect;
      end

      // Start a new epoch
      if (stop_rise) begin
        model_epoch   <= !model_epoch;
        model_expect  <= 1'b0;
        model_started <= 1'b0;
        model_held    <= 1'b0;
        model_ack_due <= 1'b0;
      end
    end
  end

  // Predict the output slot
  out_mode_e         out_mode;
  logic [BEAT_W-1:0] out_beat;
  logic              out_seq;
  logic              out_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_mode <= OUT_PASS;
      out_beat <= BEAT_W'(SLOT_BEATS);
    end else if (head) begin
      out_mode  <= head_mode;
      out_beat  <= '0;
      out_seq   <= model_ack_seq;
      out_epoch <= model_epoch;
    end else if (out_beat != BEAT_W'(SLOT_BEATS)) begin
      out_beat <= out_beat + 1'b1;
    end
  end

  // Compare the node with the reference, and tie the node's own state to it
  // so that induction closes. The order proof takes these as proved by the
  // acceptance proof, whose ring is freer.
  if (!REUSE) begin : g_accept
    always_ff @(posedge clk) begin
      if (checking) begin
        a_stop : assert (stop_out[GROUP] == model_stopped && job.stop == model_stopped);
        a_fault : assert (!fault_out[GROUP] || !rst_n);
        a_error : assert (protocol_error == model_error);
        a_job_valid : assert (job.job_valid == (model_held && model_kind == DN_JOB));
        a_dreq_valid : assert (job.dreq_valid == (model_held && model_kind == DN_DIAG_REQ));
        a_ucode_valid : assert (job.ucode_valid == (model_held && model_kind == DN_UCODE));
        a_infield_valid : assert (job.infield_valid == (model_held && model_kind == DN_INFIELD));
        a_sig_valid : assert (job.sig_valid == (model_held && model_kind == DN_SIGNATURE));
        a_sreq_valid : assert (job.sreq_valid == (model_held && model_kind == DN_SIG_FETCH));
        a_job : assert (!job.job_valid || job.job == job_t'(model_payload[$bits(job_t)-1:0]));
        a_dreq : assert (!job.dreq_valid || job.dreq == diag_req_t'(model_payload[$bits(diag_req_t)-1:0]));
        a_ucode : assert (!job.ucode_valid || job.ucode == ucode_wr_t'(model_payload[$bits(ucode_wr_t)-1:0]));
        a_infield : assert (!job.infield_valid || job.infield == infield_t'(model_payload[$bits(infield_t)-1:0]));
        a_sig : assert (!job.sig_valid || job.sig == sig_wr_t'(model_payload[$bits(sig_wr_t)-1:0]));
        a_sreq : assert (!job.sreq_valid || job.sreq == sig_req_t'(model_payload[$bits(sig_req_t)-1:0]));
        a_start : assert (ring_out.start == in_history[2].start);
        a_pass : assert (out_beat == BEAT_W'(SLOT_BEATS) || out_mode != OUT_PASS
                         || ring_out.data == in_history[2].data);
        a_free : assert (out_beat == BEAT_W'(SLOT_BEATS) || out_mode != OUT_FREE || ring_out.data == '0);
        a_fill : assert (!out_check || out_mode != OUT_FILL || (out_good && out_header.occupied
                         && out_header.frame == FT_CACK && out_header.group == ME
                         && out_header.seq == out_seq && out_header.epoch == out_epoch));
      end
    end

    always_ff @(posedge clk) begin
      if (checking) begin
        i_epoch : assert (u_node.epoch == model_epoch);
        i_expect : assert (u_node.expect_seq == model_expect && u_node.started == model_started);
        i_held : assert (u_node.cmd_full == model_held);
        i_command : assert (!model_held || (u_node.cmd_kind == model_kind
                            && u_node.cmd_payload == model_payload));
        i_ack : assert (u_node.cack_due == model_ack_due && (!model_ack_due
                        || u_node.cack_seq == model_ack_seq));
        i_ack_started : assert (!model_ack_due || model_started);
        i_quiet : assert (!u_node.fault && !u_node.up_busy && !u_node.up_due && !u_node.up_seq
                          && !u_node.up_started);
        i_beat : assert (out_beat == BEAT_W'(SLOT_BEATS) ? u_node.out_beat == BEAT_W'(SLOT_BEATS)
                         : u_node.out_beat == out_beat + 1'b1 || (u_node.out_beat == BEAT_W'(SLOT_BEATS)
                         && out_beat == BEAT_W'(SLOT_BEATS - 1)));
        i_mode : assert (out_beat == BEAT_W'(SLOT_BEATS) || u_node.mode == 2'(out_mode));
      end
    end
  end else begin : g_accepted
    always_ff @(posedge clk) begin
      if (checking) begin
        a_stop : assume (stop_out[GROUP] == model_stopped && job.stop == model_stopped);
        a_fault : assume (!fault_out[GROUP] || !rst_n);
        a_error : assume (protocol_error == model_error);
        a_job_valid : assume (job.job_valid == (model_held && model_kind == DN_JOB));
        a_dreq_valid : assume (job.dreq_valid == (model_held && model_kind == DN_DIAG_REQ));
        a_ucode_valid : assume (job.ucode_valid == (model_held && model_kind == DN_UCODE));
        a_infield_valid : assume (job.infield_valid == (model_held && model_kind == DN_INFIELD));
        a_sig_valid : assume (job.sig_valid == (model_held && model_kind == DN_SIGNATURE));
        a_sreq_valid : assume (job.sreq_valid == (model_held && model_kind == DN_SIG_FETCH));
        a_job : assume (!job.job_valid || job.job == job_t'(model_payload[$bits(job_t)-1:0]));
        a_dreq : assume (!job.dreq_valid || job.dreq == diag_req_t'(model_payload[$bits(diag_req_t)-1:0]));
        a_ucode : assume (!job.ucode_valid || job.ucode == ucode_wr_t'(model_payload[$bits(ucode_wr_t)-1:0]));
        a_infield : assume (!job.infield_valid || job.infield == infield_t'(model_payload[$bits(infield_t)-1:0]));
        a_sig : assume (!job.sig_valid || job.sig == sig_wr_t'(model_payload[$bits(sig_wr_t)-1:0]));
        a_sreq : assume (!job.sreq_valid || job.sreq == sig_req_t'(model_payload[$bits(sig_req_t)-1:0]));
        a_start : assume (ring_out.start == in_history[2].start);
        a_pass : assume (out_beat == BEAT_W'(SLOT_BEATS) || out_mode != OUT_PASS
                         || ring_out.data == in_history[2].data);
        a_free : assume (out_beat == BEAT_W'(SLOT_BEATS) || out_mode != OUT_FREE || ring_out.data == '0);
        a_fill : assume (!out_check || out_mode != OUT_FILL || (out_good && out_header.occupied
                         && out_header.frame == FT_CACK && out_header.group == ME
                         && out_header.seq == out_seq && out_header.epoch == out_epoch));
      end
    end

    always_ff @(posedge clk) begin
      if (checking) begin
        i_epoch : assume (u_node.epoch == model_epoch);
        i_expect : assume (u_node.expect_seq == model_expect && u_node.started == model_started);
        i_held : assume (u_node.cmd_full == model_held);
        i_command : assume (!model_held || (u_node.cmd_kind == model_kind
                            && u_node.cmd_payload == model_payload));
        i_ack : assume (u_node.cack_due == model_ack_due && (!model_ack_due
                        || u_node.cack_seq == model_ack_seq));
        i_ack_started : assume (!model_ack_due || model_started);
        i_quiet : assume (!u_node.fault && !u_node.up_busy && !u_node.up_due && !u_node.up_seq
                          && !u_node.up_started);
        i_beat : assume (out_beat == BEAT_W'(SLOT_BEATS) ? u_node.out_beat == BEAT_W'(SLOT_BEATS)
                         : u_node.out_beat == out_beat + 1'b1 || (u_node.out_beat == BEAT_W'(SLOT_BEATS)
                         && out_beat == BEAT_W'(SLOT_BEATS - 1)));
        i_mode : assume (out_beat == BEAT_W'(SLOT_BEATS) || u_node.mode == 2'(out_mode));
      end
    end
  end

  // Reach a repeat acknowledged, and from a free ring also a gap refused, a
  // second command acknowledged and a signature write and fetch handed over
  logic [1:0] handed = 2'd0;

  always_ff @(posedge clk) begin
    if (rst_n && taken && handed != 2'd3) handed <= handed + 2'd1;
  end

  always_ff @(posedge clk) begin
    if (checking && rst_n) begin
      c_repeat : cover (frame_here && frame_header.frame == FT_CMD && frame_header.seq != model_expect
                        && model_started);
    end
  end

  if (!CENTRE) begin : g_free_covers
    always_ff @(posedge clk) begin
      if (checking && rst_n) begin
        c_gap : cover (protocol_error);
        c_second : cover (handed == 2'd2 && out_check && out_mode == OUT_FILL);
        c_signature : cover (job.sig_valid && sig_ready);
        c_fetch : cover (job.sreq_valid && sreq_ready);
      end
    end
  end

  // Stop-and-wait sender of the centre, for the ordering proof. The ring keeps
  // frames in order, so a copy of the previous command can arrive only before
  // the first copy of the current one, and the centre moves on only after the
  // node has sent the acknowledgement of the current command.
  if (CENTRE) begin : g_centre
    logic             centre_seq;
    dn_kind_e         centre_kind;
    logic [DN_W-1:0]  centre_payload;
    logic             previous_valid;
    dn_kind_e         previous_kind;
    logic [DN_W-1:0]  previous_payload;
    logic             current_seen;
    logic             ack_seen;
    logic             delivered;
    logic             arrival;
    logic             ack_out;
    logic             handed_over;

    assign arrival = in_good && in_header.occupied && in_header.group == ME
                     && in_header.epoch == model_epoch && !stop_in[GROUP];
    assign ack_out = out_good && out_header.occupied && out_header.frame == FT_CACK
                     && out_header.group == ME && out_header.epoch == model_epoch;
    assign handed_over = (job.job_valid && job_ready) || (job.dreq_valid && dreq_ready)
                         || job.ucode_valid || job.infield_valid || (job.sig_valid && sig_ready)
                         || (job.sreq_valid && sreq_ready);

    // Send commands of the kinds that the link defines
    assume property (@(posedge clk) next_kind inside {DN_JOB, DN_DIAG_REQ, DN_UCODE, DN_INFIELD,
                                                      DN_SIGNATURE, DN_SIG_FETCH});

    // Hold the stop line for the quiet period, which outlasts every slot
    logic [$clog2(QUIET + 1)-1:0] quiet;

    always_ff @(posedge clk) begin
      if (stop_rise) quiet <= ($clog2(QUIET + 1))'(QUIET);
      else if (quiet != '0) quiet <= quiet - 1'b1;
    end

    assume property (@(posedge clk) stop_in[GROUP] || !model_stopped || quiet == '0);

    // Send only the current command, or the previous one before it
    assume property (@(posedge clk) !arrival || in_header.frame == FT_CMD);
    assume property (@(posedge clk) !arrival || (in_header.seq == centre_seq
                     && dn_kind_e'(in_header.kind) == centre_kind
                     && in_payload[DN_W-1:0] == centre_payload)
                     || (previous_valid && !current_seen && in_header.seq != centre_seq
                     && dn_kind_e'(in_header.kind) == previous_kind
                     && in_payload[DN_W-1:0] == previous_payload));

    always_ff @(posedge clk) begin
      if (!rst_n || stop_rise) begin
        centre_seq     <= 1'b0;
        centre_kind    <= next_kind;
        centre_payload <= next_payload;
        previous_valid <= 1'b0;
        current_seen   <= 1'b0;
        ack_seen       <= 1'b0;
        delivered      <= 1'b0;
      end else if (advance && ack_seen) begin
        centre_seq       <= !centre_seq;
        centre_kind      <= next_kind;
        centre_payload   <= next_payload;
        previous_valid   <= 1'b1;
        previous_kind    <= centre_kind;
        previous_payload <= centre_payload;
        current_seen     <= 1'b0;
        ack_seen         <= 1'b0;
        delivered        <= 1'b0;
      end else begin
        if (arrival && in_header.seq == centre_seq) current_seen <= 1'b1;
        if (ack_out && out_header.seq == centre_seq) ack_seen <= 1'b1;
        if (handed_over) delivered <= 1'b1;
      end
    end

    // Hand over each command once and in order, acknowledge only what was handed over
    always_ff @(posedge clk) begin
      if (checking && rst_n) begin
        a_once : assert (!handed_over || !delivered);
        a_in_order : assert (!handed_over || centre_kind == model_kind);
        a_job_order : assert (!job.job_valid || job.job == job_t'(centre_payload[$bits(job_t)-1:0]));
        a_dreq_order : assert (!job.dreq_valid || job.dreq == diag_req_t'(centre_payload[$bits(diag_req_t)-1:0]));
        a_ucode_order : assert (!job.ucode_valid || job.ucode == ucode_wr_t'(centre_payload[$bits(ucode_wr_t)-1:0]));
        a_infield_order : assert (!job.infield_valid || job.infield == infield_t'(centre_payload[$bits(infield_t)-1:0]));
        a_sig_order : assert (!job.sig_valid || job.sig == sig_wr_t'(centre_payload[$bits(sig_wr_t)-1:0]));
        a_sreq_order : assert (!job.sreq_valid || job.sreq == sig_req_t'(centre_payload[$bits(sig_req_t)-1:0]));
        a_ack_after_run : assert (!ack_out || out_header.seq != centre_seq || delivered || handed_over);
        a_no_error : assert (!protocol_error);
      end
    end

    // Keep the node one command behind or level with the centre
    always_ff @(posedge clk) begin
      if (checking && rst_n) begin
        i_expect_centre : assert (model_expect == (centre_seq ^ delivered));
        i_started_centre : assert (model_started == (previous_valid || delivered));
        i_held_centre : assert (!model_held || (!delivered && current_seen && model_kind == centre_kind
                                && model_payload == centre_payload));
        i_out_frame : assert (out_beat == '0 || out_beat == BEAT_W'(SLOT_BEATS)
                              ? u_out_frame.beat == BEAT_W'(SLOT_BEATS) : u_out_frame.beat == out_beat);
        i_passed : assert (!out_check || out_mode != OUT_PASS || !out_good || !out_header.occupied
                           || out_header.group != ME || out_header.frame == FT_CMD
                           || out_header.frame == FT_RACK);
        i_ack_centre : assert (!ack_seen || delivered);
        i_kind_centre : assert (centre_kind inside {DN_JOB, DN_DIAG_REQ, DN_UCODE, DN_INFIELD,
                                DN_SIGNATURE, DN_SIG_FETCH} && (!previous_valid || previous_kind
                                inside {DN_JOB, DN_DIAG_REQ, DN_UCODE, DN_INFIELD, DN_SIGNATURE,
                                DN_SIG_FETCH}));
        i_seen_centre : assert (!delivered || current_seen);
        i_sending_centre : assert (out_beat == BEAT_W'(SLOT_BEATS) || out_mode != OUT_FILL
                                   || out_epoch != model_epoch
                                   || (out_seq == centre_seq ? delivered : !ack_seen && previous_valid));
        i_due_centre : assert (!model_ack_due || model_ack_seq != centre_seq || delivered);
        i_repeat_centre : assert (!model_ack_due || model_ack_seq == centre_seq
                                  || (!delivered && previous_valid));
      end
    end
  end

endmodule
