// Scheduler side of the ring

module nmb_sched_ring
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Link endpoint
    output logic                      dn_valid,
    output logic     [   GROUP_W-1:0] dn_group,
    output dn_kind_e                  dn_kind,
    output logic     [      DN_W-1:0] dn_payload,
    input  logic     [NUM_GROUPS-1:0] dn_ready,
    output logic     [NUM_GROUPS-1:0] link_ready,
    input  logic                      up_valid,
    input  logic     [   GROUP_W-1:0] up_group,
    input  up_kind_e                  up_kind,
    input  logic     [      UP_W-1:0] up_payload,
    output logic                      up_ready,
    output logic     [NUM_GROUPS-1:0] stop,

    input logic                  abort,
    input logic [NUM_GROUPS-1:0] stop_request,
    input logic [NUM_GROUPS-1:0] lost_edge,

    // Jobs
    input  logic               job_valid,
    input  logic [GROUP_W-1:0] job_group,
    input  job_t               job,
    output logic               job_ready,
    output logic               job_withdrawn,
    output logic [GROUP_W-1:0] withdrawn_group,

    // DIAG requests
    input  logic                    diag_valid,
    input  logic      [GROUP_W-1:0] diag_group,
    input  diag_req_t               diag_req,
    output logic                    diag_ready,

    // SIGNATURE chunk writes and signature fetches
    input  logic                   sig_valid,
    input  logic     [GROUP_W-1:0] sig_group,
    input  dn_kind_e               sig_kind,
    input  logic     [   DN_W-1:0] sig_payload,
    output logic                   sig_ready,
    output logic                   sig_taken,

    // In-field start frames
    input  logic                   infield_valid,
    input  logic     [GROUP_W-1:0] infield_group,
    input  infield_t               infield,
    output logic                   infield_ready,
    output logic                   infield_taken,

    // Microcode copies
    input  logic                     ucode_write,
    input  logic   [   UCODE_AW-1:0] ucode_entry,
    input  instr_t [UCODE_DEPTH-1:0] ucode,
    output logic   [ NUM_GROUPS-1:0] ucode_pending,

    // Messages from the groups
    output logic                    res_valid,
    output logic      [GROUP_W-1:0] res_group,
    output jres_t                   res,
    input  logic                    res_ready,
    output logic                    drsp_valid,
    output logic      [GROUP_W-1:0] drsp_group,
    output diag_rsp_t               drsp,
    output logic                    srsp_valid,
    output logic      [GROUP_W-1:0] srsp_group,
    output sig_rsp_t                srsp,
    output logic                    evt_valid,
    output logic      [GROUP_W-1:0] evt_group,
    output event_t                  evt
);

  // Hold one incoming message
  logic up_held;
  logic [GROUP_W-1:0] up_group_q;
  up_kind_e up_kind_q;
  logic [UP_W-1:0] up_payload_q;
  logic up_done;

  // Results wait for the dispatcher, everything else is taken at once. Events pass beside the
  // held message, so that a full result FIFO or a waiting result never stalls them.
  logic up_event;

  assign up_event = up_valid && (up_kind == UP_EVENT);
  assign up_done  = (up_kind_q != UP_RESULT) || res_ready;
  assign up_ready = !up_held || up_done || (up_kind == UP_EVENT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_held <= 1'b0;
      up_group_q <= '0;
      up_kind_q <= UP_RESULT;
      up_payload_q <= '0;
    end else if (!up_held || up_done) begin
      up_held <= up_valid && !up_event;
      up_group_q <= up_group;
      up_kind_q <= up_kind;
      up_payload_q <= up_payload;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
      evt_group <= '0;
      evt <= '0;
    end else begin
      evt_valid <= up_event;
      if (up_event) begin
        evt_group <= up_group;
        evt <= event_t'(up_payload[$bits(event_t)-1:0]);
      end
    end
  end

  assign res_valid = up_held && (up_kind_q == UP_RESULT);
  assign res_group = up_group_q;
  assign res = jres_t'(up_payload_q[$bits(jres_t)-1:0]);
  assign drsp_valid = up_held && (up_kind_q == UP_DIAG);
  assign drsp_group = up_group_q;
  assign drsp = diag_rsp_t'(up_payload_q[$bits(diag_rsp_t)-1:0]);
  assign srsp_valid = up_held && (up_kind_q == UP_SIGNATURE);
  assign srsp_group = up_group_q;
  assign srsp = sig_rsp_t'(up_payload_q[$bits(sig_rsp_t)-1:0]);

  // Track the microcode copies still to send, per group and entry
  logic [NUM_GROUPS-1:0][UCODE_DEPTH-1:0] dirty;
  logic [NUM_GROUPS-1:0] dirty_any_q;
  logic [NUM_GROUPS-1:0][UCODE_AW-1:0] dirty_first_q;
  logic [NUM_GROUPS-1:0] sent_q;
  logic ucode_valid;
  logic [GROUP_W-1:0] ucode_group;
  logic ucode_load;
  ucode_wr_t ucode_message;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_dirty
    assign ucode_pending[g] = |dirty[g];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        dirty_any_q[g]   <= 1'b0;
        dirty_first_q[g] <= '0;
      end else begin
        dirty_any_q[g]   <= |dirty[g];
        dirty_first_q[g] <= '0;
        for (int e = UCODE_DEPTH - 1; e >= 0; e--) begin
          if (dirty[g][e]) dirty_first_q[g] <= UCODE_AW'(e);
        end
      end
    end
  end

  // Send to the lowest ready group. A group just served waits a cycle, until its first dirty
  // entry is found again.
  logic [NUM_GROUPS-1:0] ready_q;

  always_comb begin
    ucode_valid = 1'b0;
    ucode_group = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (dirty_any_q[g] && ready_q[g] && !sent_q[g]) begin
        ucode_valid = 1'b1;
        ucode_group = GROUP_W'(g);
      end
    end
  end

  assign ucode_message.entry = dirty_first_q[ucode_group];
  assign ucode_message.instr = ucode[dirty_first_q[ucode_group]];

  // Hold one outgoing message
  logic dn_fire;
  logic dn_free;
  (* keep *)logic dn_held;
  logic withdraw;
  logic job_load;
  logic diag_load;
  logic sig_load;
  logic infield_load;

  // Load a message only into an empty port, and choose it from registered ready lines, so that
  // the link's ready reaches the hand-over alone and never the choice or the payload. A group
  // whose message leaves or that is stopped is not ready in the next cycle. A message loaded
  // for a group that the link has lost meanwhile is withdrawn with the loss.
  assign dn_fire = dn_valid && dn_ready[dn_group];
  assign dn_free = !dn_valid;
  assign link_ready = ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        ready_q[g] <= dn_ready[g] && !stop[g] && !(dn_fire && (dn_group == GROUP_W'(g)));
      end
    end
  end
  assign ucode_load = dn_free && ucode_valid;
  assign job_ready = !dn_held && !ucode_valid && !abort;
  assign job_load = job_valid && job_ready;
  assign diag_ready = !dn_held && !ucode_valid && !job_valid && !abort;
  assign diag_load = diag_valid && diag_ready;
  assign sig_ready = !dn_held && !ucode_valid && !job_valid && !diag_valid && !abort;
  assign sig_load = sig_valid && sig_ready;
  assign sig_taken = dn_fire && (dn_kind == DN_SIGNATURE);
  assign infield_ready = !dn_held && !ucode_valid && !job_valid && !diag_valid && !sig_valid &&
      !abort;
  assign infield_load = infield_valid && infield_ready;
  assign infield_taken = dn_fire && (dn_kind == DN_INFIELD);

  // Withdraw a job, DIAG request or signature message that has not left at ABORT, so that it
  // never runs after the stop. Withdraw any message to a group just lost, as the link takes nothing for it until
  // the next command tries it again, and a message held here would block every other group.
  assign withdraw = dn_held && !dn_ready[dn_group] &&
      ((abort && (dn_kind != DN_UCODE)) || lost_edge[dn_group]);
  assign job_withdrawn = withdraw && (dn_kind == DN_JOB);
  assign withdrawn_group = dn_group;

  // Choose the next message by the requests alone, and let an empty port take it every cycle.
  // Only the valid bit waits for a load, so dn_valid enables the wide registers and selects
  // nothing.
  logic [GROUP_W-1:0] next_group;
  dn_kind_e next_kind;
  logic next_from_job;
  logic [DN_W-1:0] next_side;

  always_comb begin
    next_from_job = 1'b0;
    if (ucode_valid) begin
      next_group = ucode_group;
      next_kind  = DN_UCODE;
    end else if (job_valid) begin
      next_group    = job_group;
      next_kind     = DN_JOB;
      next_from_job = 1'b1;
    end else if (diag_valid) begin
      next_group = diag_group;
      next_kind  = DN_DIAG_REQ;
    end else if (sig_valid) begin
      next_group = sig_group;
      next_kind  = sig_kind;
    end else begin
      next_group = infield_group;
      next_kind  = DN_INFIELD;
    end
  end

  // Pick every payload but the job's without job_valid
  always_comb begin
    if (ucode_valid) next_side = DN_W'(ucode_message);
    else if (diag_valid) next_side = DN_W'(diag_req);
    else if (sig_valid) next_side = sig_payload;
    else next_side = DN_W'(infield);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dn_valid <= 1'b0;
    end else if (withdraw || dn_fire) begin
      dn_valid <= 1'b0;
    end else if (dn_free) begin
      dn_valid <= ucode_load || job_load || diag_load || sig_load || infield_load;
    end
  end

  // Copy the valid bit for the ready lines and the withdrawal. Synthesis must keep the copy
  // apart, because dn_valid also enables every wide message register and its load made the
  // dispatcher's hand-over miss the clock.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dn_held <= 1'b0;
    end else if (withdraw || dn_fire) begin
      dn_held <= 1'b0;
    end else if (!dn_held) begin
      dn_held <= ucode_load || job_load || diag_load || sig_load || infield_load;
    end
  end

  // Hold the job apart from the other payloads and select between the two registers at the
  // output. job_valid comes late from the dispatcher, and as the select of every payload bit
  // ahead of the register it made the payload miss the clock.
  job_t dn_job;
  logic [DN_W-1:0] dn_side;
  logic dn_from_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dn_group <= '0;
      dn_kind <= DN_JOB;
      dn_from_job <= 1'b0;
    end else if (dn_free) begin
      dn_group <= next_group;
      dn_kind <= next_kind;
      dn_from_job <= next_from_job;
    end
  end

  // Leave the payload registers without reset. They load in every cycle of an empty port, reset
  // included, and count only while dn_valid is high.
  always_ff @(posedge clk) begin
    if (dn_free) begin
      dn_job  <= job;
      dn_side <= next_side;
    end
  end

  assign dn_payload = dn_from_job ? DN_W'(dn_job) : dn_side;

  // Follow the copy that the link holds for each group until the group has it. The link drops
  // the command it holds at a stop, so a copy that a stop meets there is sent again.
  logic [UCODE_AW-1:0] held_entry;
  logic [NUM_GROUPS-1:0] ucode_fire;
  logic [NUM_GROUPS-1:0] ucode_open;
  logic [NUM_GROUPS-1:0][UCODE_AW-1:0] ucode_open_entry;
  logic [NUM_GROUPS-1:0] stopped;

  // Read the entry from dn_side, which holds every microcode copy
  assign held_entry = dn_side[$bits(instr_t)+:UCODE_AW];

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_open
    assign ucode_fire[g] = dn_fire && (dn_kind == DN_UCODE) && (dn_group == GROUP_W'(g));
    assign stopped[g] = stop[g] || lost_edge[g];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ucode_open[g] <= 1'b0;
        ucode_open_entry[g] <= '0;
      end else if (stopped[g]) begin
        ucode_open[g] <= 1'b0;
      end else if (ucode_fire[g]) begin
        ucode_open[g] <= 1'b1;
        ucode_open_entry[g] <= held_entry;
      end else if (dn_ready[g]) begin
        ucode_open[g] <= 1'b0;
      end
    end
  end

  // Mark every copy on a write, clear one as it is loaded, mark it again if it is withdrawn or
  // dropped by a stop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dirty  <= '0;
      sent_q <= '0;
    end else begin
      sent_q <= '0;
      if (ucode_load) begin
        dirty[ucode_group][dirty_first_q[ucode_group]] <= 1'b0;
        sent_q[ucode_group] <= 1'b1;
      end
      if (withdraw && (dn_kind == DN_UCODE)) begin
        dirty[dn_group][held_entry] <= 1'b1;
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (stopped[g] && ucode_open[g]) dirty[g][ucode_open_entry[g]] <= 1'b1;
        if (stopped[g] && ucode_fire[g]) dirty[g][held_entry] <= 1'b1;
      end
      if (ucode_write) begin
        for (int g = 0; g < NUM_GROUPS; g++) dirty[g][ucode_entry] <= 1'b1;
      end
    end
  end

  // Pulse the stop lines

  always_ff @(posedge clk) begin
    if (!rst_n) stop <= '0;
    else stop <= {NUM_GROUPS{abort}} | stop_request;
  end

endmodule
