// Link testbench

module nmb_link_tb
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_link_pkg::*;
  import nmb_link_tb_pkg::*;
#(
    parameter int unsigned CENTRE_TIMEOUT = TIMEOUT,
    parameter int unsigned NODE_TIMEOUT   = TIMEOUT
);

  localparam int unsigned MID = NUM_GROUPS / 2;
  localparam int unsigned LAST = NUM_GROUPS - 1;

  // With results held for at most TIMEOUT cycles, an event frame is acknowledged
  // by its fourth send
  localparam int unsigned EVENT_SENDS_MAX = 4;

  typedef enum int unsigned {
    WAIT_NONE   = 0,
    WAIT_QUEUED = 1,
    WAIT_ISSUED = 2
  } wait_e;

  typedef struct {
    int unsigned     group;
    dn_kind_e        kind;
    logic [DN_W-1:0] payload;
  } request_t;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  // Design and ring
  nmb_ring_if ring ();
  nmb_job_if jobs[NUM_GROUPS] ();

  lane_t                  hop_src      [NUM_GROUPS+1];
  lane_t                  hop_dst      [NUM_GROUPS+1];
  logic  [NUM_GROUPS-1:0] stop_line    [NUM_GROUPS+1];
  logic  [NUM_GROUPS-1:0] idle_line    [NUM_GROUPS+1];
  logic  [NUM_GROUPS-1:0] fault_line   [NUM_GROUPS+1];
  logic                   centre_error;
  logic  [NUM_GROUPS-1:0] node_error;

  assign idle_line[0]  = '0;
  assign fault_line[0] = '0;

  nmb_link_central #(
      .TIMEOUT_CYCLES(CENTRE_TIMEOUT)
  ) u_central (
      .clk           (clk),
      .rst_n         (rst_n),
      .ring          (ring.link),
      .ring_out      (hop_src[0]),
      .ring_in       (hop_dst[NUM_GROUPS]),
      .stop_out      (stop_line[0]),
      .idle_in       (idle_line[NUM_GROUPS]),
      .fault_in      (fault_line[NUM_GROUPS]),
      .protocol_error(centre_error)
  );

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    nmb_link_node #(
        .GROUP         (g),
        .TIMEOUT_CYCLES(NODE_TIMEOUT)
    ) u_node (
        .clk           (clk),
        .rst_n         (rst_n),
        .ring_in       (hop_dst[g]),
        .ring_out      (hop_src[g+1]),
        .stop_in       (stop_line[g]),
        .stop_out      (stop_line[g+1]),
        .idle_in       (idle_line[g]),
        .idle_out      (idle_line[g+1]),
        .fault_in      (fault_line[g]),
        .fault_out     (fault_line[g+1]),
        .job           (jobs[g].node),
        .protocol_error(node_error[g])
    );

    nmb_link_slot_mon #(
        .GROUP(g)
    ) u_slot_mon (
        .clk     (clk),
        .rst_n   (rst_n),
        .ring_in (hop_dst[g]),
        .ring_out(hop_src[g+1])
    );

    nmb_link_group_agent #(
        .GROUP(g)
    ) u_agent (
        .clk  (clk),
        .rst_n(rst_n),
        .job  (jobs[g].group)
    );
  end

  // Fault injectors after the centre, in the middle and before the centre
  nmb_link_fault #(
      .HOP(0)
  ) u_fault_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .ring_in (hop_src[0]),
      .ring_out(hop_dst[0])
  );

  nmb_link_fault #(
      .HOP(MID)
  ) u_fault_mid (
      .clk     (clk),
      .rst_n   (rst_n),
      .ring_in (hop_src[MID]),
      .ring_out(hop_dst[MID])
  );

  nmb_link_fault #(
      .HOP(NUM_GROUPS)
  ) u_fault_in (
      .clk     (clk),
      .rst_n   (rst_n),
      .ring_in (hop_src[NUM_GROUPS]),
      .ring_out(hop_dst[NUM_GROUPS])
  );

  // Slot monitor counts, copied out of the generate scope
  int unsigned slot_passed  [NUM_GROUPS];
  int unsigned slot_errors  [NUM_GROUPS];
  int unsigned slots_passed;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_mon_count
    always @(posedge clk) begin
      slot_passed[g] <= g_group[g].u_slot_mon.passed;
      slot_errors[g] <= g_group[g].u_slot_mon.errors;
    end
  end

  for (genvar h = 1; h < NUM_GROUPS; h++) begin : g_wire
    if (h != MID) begin : g_plain
      assign hop_dst[h] = hop_src[h];
    end
  end

  // Scheduler side
  logic                      dn_valid;
  logic     [   GROUP_W-1:0] dn_group;
  dn_kind_e                  dn_kind;
  logic     [      DN_W-1:0] dn_payload;
  logic                      up_ready;
  logic                      ready_random;
  logic     [NUM_GROUPS-1:0] stop_random;
  logic     [NUM_GROUPS-1:0] stop_release;
  logic     [NUM_GROUPS-1:0] stop_directed;

  assign ring.dn_valid   = dn_valid;
  assign ring.dn_group   = dn_group;
  assign ring.dn_kind    = dn_kind;
  assign ring.dn_payload = dn_payload;
  assign ring.up_ready   = up_ready;
  assign ring.stop       = stop_random | stop_release | stop_directed;

  // Settings of the run
  string                            test_name = "random";
  int unsigned                      cycles = 20000;
  int unsigned                      traffic_rate = 30;
  int unsigned                      stop_rate = 0;
  int unsigned                      ready_percent = 80;
  bit                               traffic_on;
  logic            [NUM_GROUPS-1:0] traffic_groups = '1;
  bit                               release_on;
  int unsigned                      infield_on = 0;
  int unsigned                      signature_on = 0;
  bit                               hold_model;
  int unsigned                      result_wait = 0;

  // Scheduler state
  request_t                         queue                [         $];
  wait_e                            waiting              [NUM_GROUPS];
  int unsigned                      waiting_era          [NUM_GROUPS];
  int unsigned                      job_serial           [NUM_GROUPS];
  int unsigned                      release_at           [NUM_GROUPS];
  logic            [NUM_GROUPS-1:0] line_seen;
  logic            [NUM_GROUPS-1:0] unreachable_seen;

  // Totals
  int unsigned                      commands;
  int unsigned                      messages;
  int unsigned                      fragments;
  int unsigned                      unreachable_count;
  int unsigned                      failures;
  longint unsigned                  cycle;

  function automatic void fail(string text);
    failures++;
    $error("%s", text);
  endfunction

  // Make a command for a group
  function automatic request_t make_request(int unsigned group, dn_kind_e kind);
    request_t request;
    job_t     job;
    request.group   = group;
    request.kind    = kind;
    request.payload = DN_W'({$urandom, $urandom});
    if (kind == DN_JOB) begin
      job                               = job_t'(request.payload);
      job.pause                         = PAUSE_W'(job_serial[group]);
      job_serial[group]                 = job_serial[group] + 1;
      request.payload                   = '0;
      request.payload[$bits(job_t)-1:0] = job;
    end else if (kind == DN_DIAG_REQ) begin
      request.payload[DN_W-1:$bits(diag_req_t)] = '0;
    end else if (kind == DN_INFIELD) begin
      request.payload = DN_W'(request.payload[$bits(infield_t)-1:0]);
    end else if (kind == DN_SIGNATURE) begin
      request.payload = DN_W'(request.payload[$bits(sig_wr_t)-1:0]);
    end else if (kind == DN_SIG_FETCH) begin
      request.payload = DN_W'(request.payload[$bits(sig_req_t)-1:0]);
    end else begin
      request.payload[DN_W-1:$bits(ucode_wr_t)] = '0;
    end
    return request;
  endfunction

  // Jobs, DIAG requests and signature fetches are answered, microcode writes,
  // in-field starts and signature writes are not
  function automatic bit answered(dn_kind_e kind);
    return kind inside {DN_JOB, DN_DIAG_REQ, DN_SIG_FETCH};
  endfunction

  function automatic void send(int unsigned group, dn_kind_e kind);
    queue.push_back(make_request(group, kind));
    if (answered(kind)) waiting[group] = WAIT_QUEUED;
  endfunction

  // Present queued commands one at a time
  always @(posedge clk) begin
    if (!rst_n) begin
      dn_valid <= 1'b0;
    end else begin
      bit taken;
      taken = dn_valid && ring.dn_ready[dn_group];
      if (taken) begin
        sb_issue(int'(dn_group), int'(dn_kind), data_t'(dn_payload));
        commands++;
        if (answered(dn_kind)) begin
          waiting[dn_group]     = WAIT_ISSUED;
          waiting_era[dn_group] = centre_era[dn_group];
        end
      end
      if (!dn_valid || taken) begin
        if (queue.size() != 0) begin
          request_t request;
          request = queue.pop_front();
          dn_valid   <= 1'b1;
          dn_group   <= GROUP_W'(request.group);
          dn_kind    <= request.kind;
          dn_payload <= request.payload;
        end else begin
          dn_valid <= 1'b0;
        end
      end
    end
  end

  // In the hold model the scheduler keeps one message, as it does in the design:
  // a result waits for the dispatcher, anything else leaves at once
  bit          held;
  int unsigned held_left;

  assign up_ready = hold_model ? (!held || held_left == 0) : ready_random;

  always @(posedge clk) begin
    if (!rst_n) begin
      held      <= 1'b0;
      held_left <= 0;
    end else if (up_ready) begin
      held      <= ring.up_valid;
      held_left <= (ring.up_valid && ring.up_kind == UP_RESULT) ? $urandom_range(result_wait) : 0;
    end else begin
      held_left <= held_left - 1;
    end
  end

  // Take messages, count stops and release unreachable groups
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_random     <= 1'b0;
      stop_release     <= '0;
      line_seen        <= '0;
      unreachable_seen <= '0;
    end else begin
      cycle++;
      if (ring.up_valid && up_ready && ring.up_kind == UP_EVENT) begin
        sb_deliver_event(int'(ring.up_group), data_t'(ring.up_payload));
      end else if (ring.up_valid && up_ready) begin
        sb_deliver(int'(ring.up_group), int'(ring.up_kind), data_t'(ring.up_payload));
        messages++;
        if (waiting[ring.up_group] == WAIT_ISSUED) waiting[ring.up_group] = WAIT_NONE;
      end
      ready_random <= ($urandom_range(99) < ready_percent);

      stop_release <= '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (stop_line[0][g] && !line_seen[g]) begin
          sb_centre_stop(g);
          if (waiting[g] == WAIT_ISSUED && waiting_era[g] < centre_era[g]) waiting[g] = WAIT_NONE;
        end
        if (ring.unreachable[g] && !unreachable_seen[g]) begin
          unreachable_count++;
          release_at[g] = 20 + $urandom_range(300);
          $display("[%0d] group %0d unreachable", cycle, g);
        end
        if (release_on && ring.unreachable[g] && release_at[g] != 0) begin
          release_at[g]--;
          if (release_at[g] == 0) stop_release[g] <= 1'b1;
        end
      end
      line_seen        <= stop_line[0];
      unreachable_seen <= ring.unreachable;
    end
  end

  // Random commands and stops
  always @(posedge clk) begin
    if (!rst_n) begin
      stop_random <= '0;
    end else begin
      stop_random <= '0;
      if (traffic_on) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          if (traffic_groups[g] && $urandom_range(999) < traffic_rate && queue.size() < 4) begin
            int unsigned pick;
            pick = $urandom_range(signature_on ? 13 : 9);
            if (pick >= 12 && waiting[g] == WAIT_NONE) send(g, DN_SIG_FETCH);
            else if (pick >= 10) send(g, DN_SIGNATURE);
            else if (waiting[g] == WAIT_NONE && pick < 6) send(g, DN_JOB);
            else if (waiting[g] == WAIT_NONE && pick < 8) send(g, DN_DIAG_REQ);
            else if (pick == 9 && infield_on) send(g, DN_INFIELD);
            else if (pick >= 8) send(g, DN_UCODE);
          end
        end
        if ($urandom_range(99999) < stop_rate) begin
          if ($urandom_range(1) == 0) stop_random <= '1;
          else stop_random[$urandom_range(NUM_GROUPS-1)] <= 1'b1;
        end
      end
    end
  end

  // Measure how long a slot takes around the ring
  longint unsigned slot_left   [$];
  int unsigned     max_transit;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_left.delete();
    end else begin
      if (hop_src[0].start) slot_left.push_back(cycle);
      if (hop_dst[NUM_GROUPS].start && slot_left.size() != 0) begin
        int unsigned transit;
        transit = int'(cycle - slot_left.pop_front());
        if (transit > max_transit) max_transit = transit;
      end
    end
  end

  // Link error outputs, counted while a test forges frames and a failure otherwise
  bit          errors_expected = 0;
  int unsigned centre_errors = 0;
  int unsigned node_errors         [NUM_GROUPS];

  always @(posedge clk) begin
    if (rst_n && (centre_error || node_error != '0)) begin
      if (!errors_expected) fail("link reported a protocol error");
      if (centre_error) centre_errors++;
      for (int g = 0; g < NUM_GROUPS; g++) if (node_error[g]) node_errors[g]++;
    end
  end

  // Slot geometry of the link specification: the header and slot of each build,
  // and one slot for every message except a DIAG entry
  task automatic check_geometry();
    int unsigned slot_expected;
    slot_expected = (NUM_GROUPS == 2) ? 15 : 17;
    $display("header %0d bits in %0d beats, payload %0d beats, slot %0d beats, %0d fragments",
             HEADER_W, HEADER_BEATS, PAYLOAD_BEATS, SLOT_BEATS, FRAGMENTS);
    if (HEADER_BEATS != 2 || SLOT_BEATS != slot_expected || FRAGMENTS != 2) begin
      fail($sformatf("slot of %0d beats with a %0d-beat header, expected %0d and 2", SLOT_BEATS,
                     HEADER_BEATS, slot_expected));
    end
    if (DN_W > PAYLOAD_W || $bits(jres_t) > PAYLOAD_W || $bits(event_t) > PAYLOAD_W
        || $bits(sig_rsp_t) > PAYLOAD_W) begin
      fail("a command, job result, event or signature answer does not fit one slot");
    end
  endtask

  // Helpers for the directed cases
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_until_ready(int unsigned group, int unsigned limit);
    int unsigned count;
    count = 0;
    while (!(ring.dn_ready[group] && waiting[group] == WAIT_NONE && queue.size() == 0 && !dn_valid)) begin
      @(posedge clk);
      count++;
      if (count > limit) begin
        fail($sformatf("group %0d not ready after %0d cycles", group, limit));
        return;
      end
    end
  endtask

  task automatic abort_all();
    stop_directed <= '1;
    @(posedge clk);
    stop_directed <= '0;
  endtask

  // Parity finds one bit error per slot, so only one hop corrupts in a run
  task automatic set_faults(int unsigned drop, int unsigned corrupt, int unsigned dup);
    int unsigned corrupt_hop;
    corrupt_hop              = $urandom_range(2);
    u_fault_out.drop_rate    = drop;
    u_fault_out.corrupt_rate = (corrupt_hop == 0) ? corrupt : 0;
    u_fault_out.dup_rate     = dup;
    u_fault_mid.drop_rate    = drop;
    u_fault_mid.corrupt_rate = (corrupt_hop == 1) ? corrupt : 0;
    u_fault_mid.dup_rate     = dup;
    u_fault_in.drop_rate     = drop;
    u_fault_in.corrupt_rate  = (corrupt_hop == 2) ? corrupt : 0;
    u_fault_in.dup_rate      = dup;
  endtask

  task automatic apply_reset(int unsigned length);
    rst_n <= 1'b0;
    wait_cycles(length);
    queue.delete();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      waiting[g]    = WAIT_NONE;
      release_at[g] = 0;
    end
    sb_reset();
    rst_n <= 1'b1;
  endtask

  // Let everything in flight arrive, then check nothing is missing
  task automatic drain();
    int unsigned count;
    traffic_on = 0;
    events_on  = 0;
    release_on = 1;
    set_faults(0, 0, 0);
    u_fault_out.filter_on = 0;
    u_fault_mid.filter_on = 0;
    u_fault_in.filter_on  = 0;
    $display("[%0d] draining", cycle);
    count = 0;
    while (1) begin
      bit busy;
      busy = (queue.size() != 0) || dn_valid;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (waiting[g] != WAIT_NONE || !ring.dn_ready[g] || sb_events_pending(g) != 0) busy = 1;
      end
      if (!busy) break;
      @(posedge clk);
      count++;
      if (count > 40 * TIMEOUT) begin
        fail("link did not drain");
        break;
      end
    end
    wait_cycles(4 * TIMEOUT);
    sb_final();
  endtask

  // Traffic with faults, stops and unreachable groups
  task automatic test_random();
    int unsigned drop;
    int unsigned corrupt;
    int unsigned dup;
    drop    = 10;
    corrupt = 10;
    dup     = 5;
    void'($value$plusargs("drop=%d", drop));
    void'($value$plusargs("corrupt=%d", corrupt));
    void'($value$plusargs("dup=%d", dup));
    set_faults(drop, corrupt, dup);
    if (stop_rate == 0) stop_rate = 40;
    traffic_on = 1;
    release_on = 1;
    for (int unsigned step = 0; step < cycles; step += 5000) begin
      // Cut one group off for every other period, so that it becomes unreachable
      u_fault_out.filter_on = 0;
      u_fault_in.filter_on  = 0;
      if ((step / 5000) % 2 == 1) begin
        int unsigned group;
        group = $urandom_range(NUM_GROUPS - 1);
        if ($urandom_range(1) == 0) begin
          u_fault_out.filter_group  = group;
          u_fault_out.filter_frames = 4'((1 << FT_CMD) | (1 << FT_RACK));
          u_fault_out.filter_left   = -1;
          u_fault_out.filter_on     = 1;
        end else begin
          u_fault_in.filter_group  = group;
          u_fault_in.filter_frames = 4'((1 << FT_CACK) | (1 << FT_RES));
          u_fault_in.filter_left   = -1;
          u_fault_in.filter_on     = 1;
        end
      end
      wait_cycles(5000);
      $display("[%0d] %0d commands, %0d messages, %0d stops, %0d unreachable", cycle, commands,
               messages, stops_seen, unreachable_count);
    end
    drain();
  endtask

  // Clean ring: every frame is sent once and the lap fits the quiet period
  task automatic test_smoke();
    int unsigned sent;
    int unsigned lap;
    traffic_on = 1;
    wait_cycles(cycles);
    drain();
    lap = max_transit + SLOT_BEATS + 2;
    $display("[%0d] lap %0d cycles, quiet period %0d", cycle, lap, QUIET);
    if (lap + NUM_GROUPS + 2 > QUIET)
      fail($sformatf("lap of %0d cycles exceeds the quiet period", lap));
    sent = 0;
    for (int g = 0; g < NUM_GROUPS; g++) sent += u_fault_out.frames[FT_CMD][g];
    $display("[%0d] %0d commands sent in %0d frames", cycle, commands, sent);
    if (sent != commands) fail("clean ring needed retries");
    if (executed != commands) fail("not every command ran");
    if (messages != delivered || cancelled != 0) fail("messages lost on a clean ring");
  endtask

  // Stop while a command's acknowledgement is on the ring, then run again
  task automatic test_dr4();
    for (int round = 0; round < 6; round++) begin
      int unsigned group;
      int unsigned ran_before;
      group = (round % 2 == 0) ? LAST : 0;
      wait_until_ready(group, 20 * TIMEOUT);
      send(group, DN_JOB);
      forever begin
        @(u_fault_in.frame_seen);
        if (u_fault_in.seen_header.frame == FT_CACK && int'(u_fault_in.seen_header.group) == group)
          break;
      end
      $display("[%0d] acknowledgement from group %0d on the ring, abort", cycle, group);
      abort_all();
      wait_until_ready(group, 20 * TIMEOUT);
      ran_before = executed_by[group];
      send(group, DN_JOB);
      wait_until_ready(group, 20 * TIMEOUT);
      if (executed_by[group] != ran_before + 1 || sb_pending(group) != 0) begin
        fail("command after the abort did not run exactly once");
      end
    end
    drain();
  endtask

  // Two aborts a few cycles apart while commands are on the ring
  task automatic test_dr5();
    for (int round = 0; round < 24; round++) begin
      int unsigned group;
      int unsigned ran_before;
      group = round % NUM_GROUPS;
      wait_until_ready(group, 20 * TIMEOUT);
      for (int g = 0; g < NUM_GROUPS; g++)
      if (ring.dn_ready[g] && waiting[g] == WAIT_NONE) send(g, DN_JOB);
      wait_cycles(1 + (round * 3) % (NUM_GROUPS * NODE_DELAY + SLOT_BEATS));
      abort_all();
      wait_cycles(2 + round % 4);
      abort_all();
      if (round % 3 == 2) begin
        // A third stop just after the quiet period ends
        wait_until_ready(group, 20 * TIMEOUT);
        send(group, DN_JOB);
        wait_cycles(3);
        abort_all();
      end
      wait_until_ready(group, 20 * TIMEOUT);
      ran_before = executed_by[group];
      send(group, DN_JOB);
      wait_until_ready(group, 20 * TIMEOUT);
      if (executed_by[group] != ran_before + 1 || sb_pending(group) != 0) begin
        fail("command after the aborts did not run exactly once");
      end
    end
    drain();
  endtask

  // Lost commands, then lost acknowledgements, make a group unreachable
  task automatic test_unreachable();
    int unsigned group;
    int unsigned ran_before;
    int unsigned sent_before;
    int unsigned transmissions;
    group                 = LAST;
    release_on            = 0;
    traffic_groups[group] = 1'b0;
    for (int phase = 0; phase < 2; phase++) begin
      wait_until_ready(group, 20 * TIMEOUT);
      u_fault_out.filtered = 0;
      u_fault_in.filtered  = 0;
      sent_before          = u_fault_out.frames[FT_CMD][group];
      if (phase == 0) begin
        // Every command to the group is lost
        u_fault_out.filter_group  = group;
        u_fault_out.filter_frames = 4'b0001 << FT_CMD;
        u_fault_out.filter_left   = -1;
        u_fault_out.filter_on     = 1;
      end else begin
        // Every acknowledgement from the group is lost
        u_fault_in.filter_group  = group;
        u_fault_in.filter_frames = 4'b0001 << FT_CACK;
        u_fault_in.filter_left   = -1;
        u_fault_in.filter_on     = 1;
      end
      traffic_on = 1;
      send(group, DN_JOB);
      while (!ring.unreachable[group]) begin
        @(posedge clk);
        if (cycle > 64'(100 * TIMEOUT * 2 + 10000)) begin
          fail("group never became unreachable");
          break;
        end
      end
      transmissions = (phase == 0) ? u_fault_out.filtered
                                   : u_fault_out.frames[FT_CMD][group] - sent_before;
      $display("[%0d] group %0d unreachable after %0d transmissions", cycle, group, transmissions);
      if (transmissions != RETRY_LIMIT + 1) begin
        fail($sformatf(
             "unreachable after %0d transmissions, expected %0d", transmissions, RETRY_LIMIT + 1));
      end
      wait_cycles(NUM_GROUPS + 2);
      if (!stop_line[group+1][group]) fail("unreachable group has no stop line");
      wait_cycles(QUIET + 200);
      if (!ring.unreachable[group] || !stop_line[group+1][group])
        fail("unreachable group released by itself");
      if (!ring.idle[group]) fail("stopped group does not show idle");
      traffic_on = 0;
      u_fault_out.filter_on = 0;
      u_fault_in.filter_on = 0;
      wait_cycles(100);
      stop_directed[group] <= 1'b1;
      @(posedge clk);
      stop_directed[group] <= 1'b0;
      wait_until_ready(group, 20 * TIMEOUT);
      ran_before = executed_by[group];
      send(group, DN_JOB);
      wait_until_ready(group, 20 * TIMEOUT);
      if (executed_by[group] != ran_before + 1 || sb_pending(group) != 0) begin
        fail("released group did not run its next command exactly once");
      end
    end
    traffic_groups[group] = 1'b1;
    drain();
  endtask

  // The node gives up a result while acknowledgements are still on their way
  task automatic test_giveup();
    int unsigned good_before;
    wait_until_ready(0, 20 * TIMEOUT);
    u_fault_out.filter_group  = 0;
    u_fault_out.filter_frames = 4'b0001 << FT_RACK;
    u_fault_out.filter_left   = RETRY_LIMIT;
    u_fault_out.filter_on     = 1;
    send(0, DN_JOB);
    while (!fault_line[1][0]) @(posedge clk);
    good_before = u_fault_out.frames[FT_RACK][0];
    $display("[%0d] group 0 gave up its result", cycle);
    while (!ring.unreachable[0]) @(posedge clk);
    wait_cycles(LAP);
    if (u_fault_out.frames[FT_RACK][0] == good_before) begin
      $display("[%0d] no acknowledgement arrived after the give-up in this run", cycle);
    end else begin
      $display("[%0d] %0d acknowledgements arrived after the give-up and were dropped", cycle,
               u_fault_out.frames[FT_RACK][0] - good_before);
    end
    if (messages != 1) fail("given-up result not delivered exactly once");
    drain();
    traffic_on = 1;
    wait_cycles(cycles);
    drain();
  endtask

  // Resets in the middle of traffic, with a command in the first cycle after each
  task automatic test_reset();
    set_faults(5, 5, 2);
    traffic_on = 1;
    release_on = 1;
    for (int round = 0; round < 8; round++) begin
      int unsigned group;
      int unsigned ran_before;
      group = round % NUM_GROUPS;
      wait_cycles(500 + $urandom_range(2000));
      $display("[%0d] reset in mid-traffic", cycle);
      traffic_on = 0;
      apply_reset(2 + $urandom_range(4));
      send(group, DN_JOB);
      ran_before = executed_by[group];
      wait_until_ready(group, 20 * TIMEOUT);
      if (executed_by[group] != ran_before + 1 || sb_pending(group) != 0) begin
        fail("command after reset did not run exactly once");
      end
      traffic_on = 1;
    end
    drain();
  endtask

  // Results held by the scheduler while every group sends events: no event
  // frame may be refused long enough to cost its group more than a few retries
  task automatic test_backpressure();
    @(negedge clk) hold_model = 1;
    result_wait = TIMEOUT;
    infield_on  = 1;
    traffic_on  = 1;
    release_on  = 1;
    for (int unsigned step = 0; step < cycles; step += 5000) begin
      wait_cycles(5000);
      $display("[%0d] %0d commands, %0d messages, %0d events, most sends of one event %0d", cycle,
               commands, messages, events_delivered, u_fault_in.event_sends_max);
    end
    @(negedge clk) hold_model = 0;
    drain();
    if (unreachable_count != 0) fail("a group became unreachable under backpressure");
    if (u_fault_in.event_sends_max > EVENT_SENDS_MAX) begin
      fail($sformatf(
           "an event frame was sent %0d times, at most %0d allowed",
           u_fault_in.event_sends_max,
           EVENT_SENDS_MAX
           ));
    end
    if (events_delivered == 0 || events_dropped != 0) fail("events lost without a stop");
  endtask

  // In-field starts reach every group once, also when commands or their
  // acknowledgements are lost
  task automatic test_infield();
    for (int round = 0; round < 4 * NUM_GROUPS; round++) begin
      int unsigned group;
      int unsigned ran_before;
      group = round % NUM_GROUPS;
      wait_until_ready(group, 20 * TIMEOUT);
      u_fault_out.filter_on = 0;
      u_fault_in.filter_on  = 0;
      case (round / NUM_GROUPS)
        1: begin
          u_fault_out.filter_group  = group;
          u_fault_out.filter_frames = 4'b0001 << FT_CMD;
          u_fault_out.filter_left   = 2;
          u_fault_out.filter_on     = 1;
        end
        2: begin
          u_fault_in.filter_group  = group;
          u_fault_in.filter_frames = 4'b0001 << FT_CACK;
          u_fault_in.filter_left   = 3;
          u_fault_in.filter_on     = 1;
        end
        default: ;
      endcase
      ran_before = executed_by[group];
      send(group, DN_INFIELD);
      if (round / NUM_GROUPS == 3) send(group, DN_INFIELD);
      wait_cycles(2);
      wait_until_ready(group, 20 * TIMEOUT);
      if (executed_by[group] != ran_before + ((round / NUM_GROUPS == 3) ? 2 : 1) || sb_pending(
              group
          ) != 0) begin
        fail($sformatf("in-field start to group %0d not delivered exactly once", group));
      end
    end
    $display("[%0d] %0d in-field starts delivered, %0d commands lost, %0d acknowledgements lost",
             cycle, executed, u_fault_out.filtered, u_fault_in.filtered);
    drain();
  endtask

  // Two payload beats of one command, each a single 1 in the same bit position,
  // lost at two hops: the slot check must drop the frame, so that the command
  // runs once and unchanged after its retry
  task automatic test_beats();
    for (int round = 0; round < 8; round++) begin
      request_t    request;
      int unsigned first;
      int unsigned second;
      int unsigned ran_before;
      first  = round % 4;
      second = first + 1 + (round / 4);
      wait_until_ready(LAST, 20 * TIMEOUT);
      request.group                          = LAST;
      request.kind                           = DN_JOB;
      request.payload                        = '0;
      request.payload[first*LANE_W+:LANE_W]  = LANE_W'(1) << (round % LANE_W);
      request.payload[second*LANE_W+:LANE_W] = LANE_W'(1) << (round % LANE_W);
      u_fault_out.beat_group                 = LAST;
      u_fault_out.beat_frame                 = FT_CMD;
      u_fault_out.beat_index                 = BODY_BEATS - 1 - first;
      u_fault_out.beat_mask                  = LANE_W'(1) << (round % LANE_W);
      u_fault_out.beat_on                    = 1;
      u_fault_mid.beat_group                 = LAST;
      u_fault_mid.beat_frame                 = FT_CMD;
      u_fault_mid.beat_index                 = BODY_BEATS - 1 - second;
      u_fault_mid.beat_mask                  = LANE_W'(1) << (round % LANE_W);
      u_fault_mid.beat_on                    = 1;
      ran_before                             = executed_by[LAST];
      queue.push_back(request);
      waiting[LAST] = WAIT_QUEUED;
      wait_cycles(2);
      wait_until_ready(LAST, 20 * TIMEOUT);
      if (executed_by[LAST] != ran_before + 1 || sb_pending(LAST) != 0) begin
        fail("command with two lost beats did not run exactly once");
      end
    end
    $display("[%0d] %0d and %0d beats lost at two hops", cycle, u_fault_out.beats_changed,
             u_fault_mid.beats_changed);
    if (u_fault_out.beats_changed != 8 || u_fault_mid.beats_changed != 8) fail("beats were not lost");
    drain();
  endtask

  // CRC of a slot body from zero, bit by bit, most significant first
  function automatic logic [15:0] body_crc(logic [BODY_W-1:0] body, int unsigned width,
                                           logic [15:0] poly);
    logic [15:0] crc;
    crc = '0;
    for (int i = BODY_W - 1; i >= 0; i--) begin
      logic feedback;
      feedback = crc[width-1] ^ body[i];
      crc = (crc << 1) & ((17'(1) << width) - 1);
      if (feedback) crc = crc ^ poly;
    end
    return crc;
  endfunction

  function automatic logic [BODY_W-1:0] beat_error(int unsigned beat, logic [LANE_W-1:0] mask);
    logic [BODY_W-1:0] error;
    error = '0;
    error[(BODY_BEATS-1-beat)*LANE_W+:LANE_W] = mask;
    return error;
  endfunction

  // Two payload beats of one command changed by different values at two hops,
  // the second value chosen so that a CRC-8 (x^8 + x^4 + x^3 + x^2 + 1) over
  // the body would not see the error. The frame must be dropped and the
  // command run once, unchanged, after its retry. Even rounds change adjacent
  // beats, which the CRC-16 always finds. Odd rounds change beats further
  // apart, and a pattern that the CRC-16 also misses is drawn again.
  task automatic test_pairs();
    int unsigned redrawn;
    redrawn = 0;
    for (int round = 0; round < 16; round++) begin
      request_t          request;
      int unsigned       first;
      int unsigned       second;
      logic [LANE_W-1:0] first_mask;
      logic [LANE_W-1:0] second_mask;
      int unsigned       ran_before;
      int unsigned       bad_before;
      int unsigned       sent_before;
      forever begin
        logic [BODY_W-1:0] error;
        if (round % 2 == 0) begin
          first  = HEADER_BEATS + $urandom_range(PAYLOAD_BEATS - 2);
          second = first + 1;
        end else begin
          first  = HEADER_BEATS + $urandom_range(PAYLOAD_BEATS - 3);
          second = first + 2 + $urandom_range(BODY_BEATS - 3 - first);
        end
        first_mask  = LANE_W'($urandom_range(1, (1 << LANE_W) - 1));
        second_mask = '0;
        for (int value = 1; value < (1 << LANE_W); value++) begin
          if (body_crc(beat_error(second, LANE_W'(value)), 8, 16'h1D)
              == body_crc(beat_error(first, first_mask), 8, 16'h1D)) begin
            second_mask = LANE_W'(value);
          end
        end
        error = beat_error(first, first_mask) | beat_error(second, second_mask);
        if (second_mask == '0 || second_mask == first_mask) begin
          fail($sformatf("no CRC-8 blind pair for beats %0d and %0d", first, second));
        end
        if (body_crc(error, 16, 16'h1021) != '0) break;
        if (round % 2 == 0) fail($sformatf("CRC-16 misses a change of beats %0d and %0d", first, second));
        redrawn++;
      end
      wait_until_ready(LAST, 20 * TIMEOUT);
      request                = make_request(LAST, DN_JOB);
      u_fault_out.beat_group = LAST;
      u_fault_out.beat_frame = FT_CMD;
      u_fault_out.beat_index = first;
      u_fault_out.beat_mask  = first_mask;
      u_fault_out.beat_on    = 1;
      u_fault_mid.beat_group = LAST;
      u_fault_mid.beat_frame = FT_CMD;
      u_fault_mid.beat_index = second;
      u_fault_mid.beat_mask  = second_mask;
      u_fault_mid.beat_on    = 1;
      ran_before             = executed_by[LAST];
      bad_before             = u_fault_mid.bad_slots;
      sent_before            = u_fault_mid.frames[FT_CMD][LAST];
      queue.push_back(request);
      waiting[LAST] = WAIT_QUEUED;
      wait_cycles(2);
      wait_until_ready(LAST, 20 * TIMEOUT);
      $display("[%0d] beat %0d ^ %h, beat %0d ^ %h: %0d dropped, %0d good copies", cycle, first,
               first_mask, second, second_mask, u_fault_mid.bad_slots - bad_before,
               u_fault_mid.frames[FT_CMD][LAST] - sent_before);
      if (u_fault_mid.bad_slots - bad_before != 1 || u_fault_mid.frames[FT_CMD][LAST] - sent_before != 1)
        fail("changed command was not dropped once and sent again");
      if (executed_by[LAST] != ran_before + 1 || sb_pending(LAST) != 0) begin
        fail("command with two changed beats did not run exactly once");
      end
    end
    $display("[%0d] %0d and %0d beats changed at two hops, %0d patterns drawn again", cycle,
             u_fault_out.beats_changed, u_fault_mid.beats_changed, redrawn);
    if (u_fault_out.beats_changed != 16 || u_fault_mid.beats_changed != 16) fail("beats were not changed");
    drain();
  endtask

  // Group agents of the directed cases, which use group 0 and the last group
  task automatic set_agent_ready(int unsigned group, int unsigned percent);
    if (group == 0) g_group[0].u_agent.ready_percent = percent;
    else g_group[LAST].u_agent.ready_percent = percent;
  endtask

  // Lose the next frames of some types of a group, commands and fragment
  // acknowledgements after the centre, the others before it
  task automatic lose_frames(int unsigned group, frame_e frame, int count);
    if (frame inside {FT_CMD, FT_RACK}) begin
      u_fault_out.filter_group  = group;
      u_fault_out.filter_frames = 4'b0001 << frame;
      u_fault_out.filter_left   = count;
      u_fault_out.filter_on     = 1;
    end else begin
      u_fault_in.filter_group  = group;
      u_fault_in.filter_frames = 4'b0001 << frame;
      u_fault_in.filter_left   = count;
      u_fault_in.filter_on     = 1;
    end
  endtask

  task automatic lose_none();
    u_fault_out.filter_on = 0;
    u_fault_in.filter_on  = 0;
  endtask

  // Send one command and check that it runs once, and that a fetch is answered once
  task automatic run_once(int unsigned group, dn_kind_e kind, string label);
    int unsigned ran_before;
    int unsigned delivered_before;
    wait_until_ready(group, 20 * TIMEOUT);
    ran_before       = executed_by[group];
    delivered_before = delivered;
    send(group, kind);
    wait_cycles(2);
    wait_until_ready(group, 40 * TIMEOUT);
    if (executed_by[group] != ran_before + 1 || sb_pending(group) != 0) begin
      fail($sformatf("%s: %s to group %0d did not run exactly once", label, kind.name(), group));
    end
    if (answered(kind) && delivered != delivered_before + 1) begin
      fail($sformatf("%s: %s to group %0d not answered exactly once", label, kind.name(), group));
    end
    lose_none();
  endtask

  // Wait for a frame of a group and type, and of a message kind for a fragment
  task automatic wait_frame(int unsigned group, frame_e frame, up_kind_e kind);
    forever begin
      @(u_fault_in.frame_seen);
      if (u_fault_in.seen_header.frame == frame && int'(u_fault_in.seen_header.group) == group
          && (frame != FT_RES || u_fault_in.seen_header.kind == KIND_W'(kind)))
        break;
    end
  endtask

  // Signature writes and fetches with lost frames, retries, duplicates and stops.
  // Events wait for the random part, because in the large build events from
  // every group at the test's rate fill every slot that the centre can
  // acknowledge in, which holds the directed commands back past their bounds.
  task automatic test_signature();
    events_on = 0;
    for (int round = 0; round < 2; round++) begin
      int unsigned group;
      int unsigned ran_before;
      int unsigned sent_before;
      group = (round == 0) ? LAST : 0;
      $display("[%0d] group %0d: signature writes and fetches on a clean ring", cycle, group);
      run_once(group, DN_SIGNATURE, "clean");
      run_once(group, DN_SIG_FETCH, "clean");
      run_once(group, DN_SIGNATURE, "clean, back to back");

      $display("[%0d] group %0d: lost commands and acknowledgements", cycle, group);
      lose_frames(group, FT_CMD, 2);
      run_once(group, DN_SIGNATURE, "two commands lost");
      lose_frames(group, FT_CACK, 3);
      run_once(group, DN_SIGNATURE, "three acknowledgements lost");
      lose_frames(group, FT_CMD, 1);
      run_once(group, DN_SIG_FETCH, "fetch lost once");
      lose_frames(group, FT_CACK, 2);
      run_once(group, DN_SIG_FETCH, "fetch acknowledgements lost");
      lose_frames(group, FT_RES, 2);
      run_once(group, DN_SIG_FETCH, "two answers lost");
      lose_frames(group, FT_RACK, 3);
      run_once(group, DN_SIG_FETCH, "three answer acknowledgements lost");

      // A write that the group holds back is sent again, and the copies are dropped
      $display("[%0d] group %0d: signature write held by the group", cycle, group);
      wait_until_ready(group, 20 * TIMEOUT);
      set_agent_ready(group, 0);
      sent_before = u_fault_out.frames[FT_CMD][group];
      ran_before  = executed_by[group];
      send(group, DN_SIGNATURE);
      wait_cycles(2 * CENTRE_TIMEOUT + LAP);
      if (u_fault_out.frames[FT_CMD][group] - sent_before < 2) fail("held write was not sent again");
      if (executed_by[group] != ran_before) fail("held write ran");
      set_agent_ready(group, 70);
      wait_until_ready(group, 20 * TIMEOUT);
      if (executed_by[group] != ran_before + 1 || sb_pending(group) != 0) begin
        fail("held write did not run exactly once");
      end

      // A stop while the write waits at the node drops it. The group stays
      // unready until the stop line has reached its node.
      $display("[%0d] group %0d: stop while a signature write waits at the node", cycle, group);
      set_agent_ready(group, 0);
      ran_before = executed_by[group];
      send(group, DN_SIGNATURE);
      wait_cycles(2 * LAP);
      abort_all();
      wait_cycles(NUM_GROUPS + 4);
      set_agent_ready(group, 70);
      wait_until_ready(group, 20 * TIMEOUT);
      if (executed_by[group] != ran_before || sb_pending(group) != 0) begin
        fail("write stopped at the node ran");
      end
      run_once(group, DN_SIGNATURE, "after a stop at the node");

      // A stop while the acknowledgement of a write is on the ring
      $display("[%0d] group %0d: stop while a signature write is acknowledged", cycle, group);
      wait_until_ready(group, 20 * TIMEOUT);
      send(group, DN_SIGNATURE);
      wait_frame(group, FT_CACK, UP_RESULT);
      abort_all();
      run_once(group, DN_SIGNATURE, "after a stop in the acknowledgement");

      // A stop while a fetch answer is on the ring
      $display("[%0d] group %0d: stop while a signature answer is on the ring", cycle, group);
      wait_until_ready(group, 20 * TIMEOUT);
      send(group, DN_SIG_FETCH);
      wait_frame(group, FT_RES, UP_SIGNATURE);
      abort_all();
      run_once(group, DN_SIG_FETCH, "after a stop in the answer");

      // A stop while a fetch waits at the node
      $display("[%0d] group %0d: stop while a signature fetch waits at the node", cycle, group);
      set_agent_ready(group, 0);
      send(group, DN_SIG_FETCH);
      wait_cycles(2 * LAP);
      abort_all();
      wait_cycles(NUM_GROUPS + 4);
      set_agent_ready(group, 70);
      run_once(group, DN_SIG_FETCH, "after a stop of a waiting fetch");
    end

    // Writes and fetches among other traffic with random loss, copies and stops
    $display("[%0d] signature traffic with faults", cycle);
    events_on    = 1;
    signature_on = 1;
    set_faults(10, 10, 5);
    stop_rate  = 20;
    traffic_on = 1;
    wait_cycles(cycles);
    drain();
    $display("[%0d] %0d commands, %0d messages, %0d stops", cycle, commands, messages, stops_seen);
  endtask

  // Write one frame into the next empty slot after the centre (hop 0) or before it
  task automatic forge_start(int unsigned hop, frame_e frame, int unsigned group, int unsigned kind,
                             bit seq, bit epoch, bit last, bit broken);
    header_t                 header;
    logic    [PAYLOAD_W-1:0] payload;
    header          = '0;
    header.occupied = 1'b1;
    header.frame    = frame;
    header.kind     = KIND_W'(kind);
    header.group    = GROUP_W'(group);
    header.seq      = seq;
    header.epoch    = epoch;
    header.last     = last;
    payload         = PAYLOAD_W'({$urandom, $urandom, $urandom, $urandom});
    if (hop == 0) begin
      u_fault_out.forge_body   = slot_body(header, payload);
      u_fault_out.forge_broken = broken;
      u_fault_out.forge_on     = 1;
    end else begin
      u_fault_in.forge_body   = slot_body(header, payload);
      u_fault_in.forge_broken = broken;
      u_fault_in.forge_on     = 1;
    end
  endtask

  // Let forged frames and their answers go round, then count the errors reported
  task automatic forge_check(string name, int unsigned centre_expected, int unsigned group,
                             int unsigned node_expected);
    int unsigned centre_before;
    int unsigned node_before;
    centre_before = centre_errors;
    node_before   = node_errors[group];
    while (u_fault_out.forge_on || u_fault_in.forge_on) @(posedge clk);
    wait_cycles(3 * LAP);
    $display("[%0d] %s: %0d errors at the centre, %0d at group %0d", cycle, name,
             centre_errors - centre_before, node_errors[group] - node_before, group);
    if (centre_errors - centre_before != centre_expected || node_errors[group] - node_before
        != node_expected) begin
      fail($sformatf(
           "%s: expected %0d errors at the centre and %0d at group %0d",
           name,
           centre_expected,
           node_expected,
           group
           ));
    end
  endtask

  task automatic forge(string name, int unsigned hop, frame_e frame, int unsigned group,
                       int unsigned kind, bit seq, bit epoch, bit last, bit broken,
                       int unsigned centre_expected, int unsigned node_expected);
    forge_start(hop, frame, group, kind, seq, epoch, last, broken);
    forge_check(name, centre_expected, group, node_expected);
  endtask

  // Forged frames: a frame that passes its check in the current epoch, is no
  // repeat and is expected by no state is reported, and nothing else is
  task automatic test_protocol();
    errors_expected = 1;

    // Nothing sent yet in epoch 0
    forge("acknowledgement of a fragment never sent", 0, FT_RACK, LAST, 0, 0, 0, 1, 0, 0, 1);
    forge("acknowledgement with sequence 1 before any", 0, FT_RACK, LAST, 0, 1, 0, 1, 0, 0, 1);
    forge("command out of sequence at the start of an epoch", 0, FT_CMD, LAST, DN_JOB, 1, 0, 1, 0,
          0, 1);
    forge("command out of sequence to group 0", 0, FT_CMD, 0, DN_UCODE, 1, 0, 1, 0, 0, 1);
    forge("command of an unknown kind", 0, FT_CMD, LAST, 7, 0, 0, 1, 0, 0, 1);
    forge("acknowledgement of a command never sent", NUM_GROUPS, FT_CACK, LAST, 0, 0, 0, 1, 0, 1,
          0);
    forge("command acknowledgement with sequence 1 before any", NUM_GROUPS, FT_CACK, LAST, 0, 1, 0,
          1, 0, 1, 0);
    forge("result with no job sent", NUM_GROUPS, FT_RES, LAST, UP_RESULT, 0, 0, 1, 0, 1, 0);
    forge("signature answer with no fetch sent", NUM_GROUPS, FT_RES, LAST, UP_SIGNATURE, 0, 0, 1,
          0, 1, 0);
    forge("fragment with sequence 1 before any", NUM_GROUPS, FT_RES, LAST, UP_EVENT, 1, 0, 1, 0, 1,
          0);
    forge("command that reaches the centre", NUM_GROUPS, FT_CMD, LAST, DN_JOB, 0, 0, 1, 0, 1, 0);
    forge("fragment acknowledgement that reaches the centre", NUM_GROUPS, FT_RACK, LAST, 0, 0, 0, 1,
          0, 1, 0);

    // The same frames with a broken check beat or of the old epoch
    forge("acknowledgement with a broken check", 0, FT_RACK, LAST, 0, 0, 0, 1, 1, 0, 0);
    forge("command acknowledgement with a broken check", NUM_GROUPS, FT_CACK, LAST, 0, 0, 0, 1, 1,
          0, 0);
    forge("fragment with a broken check", NUM_GROUPS, FT_RES, LAST, UP_EVENT, 1, 0, 1, 1, 0, 0);
    forge("acknowledgement of epoch 1", 0, FT_RACK, LAST, 0, 0, 1, 1, 0, 0, 0);
    forge("command of epoch 1", 0, FT_CMD, LAST, DN_JOB, 1, 1, 1, 0, 0, 0);
    forge("command acknowledgement of epoch 1", NUM_GROUPS, FT_CACK, LAST, 0, 0, 1, 1, 0, 0, 0);
    forge("fragment of epoch 1", NUM_GROUPS, FT_RES, LAST, UP_RESULT, 1, 1, 1, 0, 0, 0);

    // One job each way, then repeats of its frames
    send(LAST, DN_JOB);
    wait_until_ready(LAST, 20 * TIMEOUT);
    wait_cycles(3 * LAP);
    forge("repeat of the last command", 0, FT_CMD, LAST, DN_JOB, 0, 0, 1, 0, 0, 0);
    forge("repeat of the last command acknowledgement", NUM_GROUPS, FT_CACK, LAST, 0, 0, 0, 1, 0, 0,
          0);
    forge("repeat of the last result", NUM_GROUPS, FT_RES, LAST, UP_RESULT, 0, 0, 1, 0, 0, 0);
    forge("repeat of the last fragment acknowledgement", 0, FT_RACK, LAST, 0, 0, 0, 1, 0, 0, 0);
    forge("acknowledgement of the next fragment", 0, FT_RACK, LAST, 0, 1, 0, 1, 0, 0, 1);
    forge("acknowledgement of the next command", NUM_GROUPS, FT_CACK, LAST, 0, 1, 0, 1, 0, 1, 0);

    // A job held at the node, so that its result is due: fragments of the
    // wrong shape or kind
    g_group[LAST].u_agent.ready_percent = 0;
    send(LAST, DN_JOB);
    wait_cycles(2 * LAP);
    forge("result with a second fragment", NUM_GROUPS, FT_RES, LAST, UP_RESULT, 1, 0, 0, 0, 1, 0);
    forge("event with a second fragment", NUM_GROUPS, FT_RES, LAST, UP_EVENT, 1, 0, 0, 0, 1, 0);
    forge("DIAG entry where a result is due", NUM_GROUPS, FT_RES, LAST, UP_DIAG, 1, 0, 0, 0, 1, 0);
    forge("signature answer where a result is due", NUM_GROUPS, FT_RES, LAST, UP_SIGNATURE, 1,
          0, 1, 0, 1, 0);
    forge("fragment of an unknown kind", NUM_GROUPS, FT_RES, LAST, 7, 1, 0, 1, 0, 1, 0);
    g_group[LAST].u_agent.ready_percent = 70;
    wait_until_ready(LAST, 20 * TIMEOUT);
    wait_cycles(3 * LAP);

    // A signature fetch held at the node, so that its answer is due
    g_group[LAST].u_agent.ready_percent = 0;
    send(LAST, DN_SIG_FETCH);
    wait_cycles(2 * LAP);
    forge("result where a signature answer is due", NUM_GROUPS, FT_RES, LAST, UP_RESULT, 0, 0, 1,
          0, 1, 0);
    forge("DIAG entry where a signature answer is due", NUM_GROUPS, FT_RES, LAST, UP_DIAG, 0, 0,
          0, 0, 1, 0);
    forge("signature answer with a second fragment", NUM_GROUPS, FT_RES, LAST, UP_SIGNATURE, 0, 0,
          0, 0, 1, 0);
    g_group[LAST].u_agent.ready_percent = 70;
    wait_until_ready(LAST, 20 * TIMEOUT);
    wait_cycles(3 * LAP);
    forge("repeat of the last signature answer", NUM_GROUPS, FT_RES, LAST, UP_SIGNATURE, 0, 0, 1,
          0, 0, 0);

    // Frames of the new epoch during the stop, then of the old one after it
    abort_all();
    forge_start(0, FT_RACK, LAST, 0, 0, 1, 1, 0);
    forge_start(NUM_GROUPS, FT_CACK, LAST, 0, 0, 1, 1, 0);
    forge_check("frames of the new epoch during the stop", 0, LAST, 0);
    wait_until_ready(LAST, 20 * TIMEOUT);
    forge("acknowledgement of epoch 0 after the stop", 0, FT_RACK, LAST, 0, 0, 0, 1, 0, 0, 0);
    forge("command of epoch 0 after the stop", 0, FT_CMD, LAST, DN_JOB, 1, 0, 1, 0, 0, 0);
    forge("command acknowledgement of epoch 0 after the stop", NUM_GROUPS, FT_CACK, LAST, 0, 0, 0,
          1, 0, 0, 0);
    forge("fragment of epoch 0 after the stop", NUM_GROUPS, FT_RES, LAST, UP_RESULT, 1, 0, 1, 0, 0,
          0);
    forge("acknowledgement of epoch 1 after the stop", 0, FT_RACK, LAST, 0, 0, 1, 1, 0, 0, 1);
    forge("command acknowledgement of epoch 1 after the stop", NUM_GROUPS, FT_CACK, LAST, 0, 0, 1,
          1, 0, 1, 0);
    forge("DIAG entry with no DIAG request sent", NUM_GROUPS, FT_RES, LAST, UP_DIAG, 0, 1, 0, 0, 1,
          0);

    errors_expected = 0;
    traffic_on = 1;
    wait_cycles(cycles);
    drain();
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("traffic=%d", traffic_rate));
    void'($value$plusargs("stops=%d", stop_rate));
    void'($value$plusargs("up_ready=%d", ready_percent));
    void'($value$plusargs("infield=%d", infield_on));
    void'($value$plusargs("signature=%d", signature_on));
    $display("link test %s: %0d groups, slot of %0d beats, lap %0d, quiet %0d, timeout %0d/%0d",
             test_name, NUM_GROUPS, SLOT_BEATS, LAP, QUIET, CENTRE_TIMEOUT, NODE_TIMEOUT);
    traffic_on    = 0;
    release_on    = 1;
    stop_directed = '0;
    check_geometry();

    // Add latency in the middle of the ring, within the margin the quiet period allows
    if (test_name == "random") begin
      int unsigned delay;
      delay = $urandom_range(RING_MARGIN - 3);
      void'($value$plusargs("delay=%d", delay));
      u_fault_mid.delay = delay;
      $display("extra ring latency %0d cycles", delay);
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      waiting[g]     = WAIT_NONE;
      job_serial[g]  = 0;
      release_at[g]  = 0;
      node_errors[g] = 0;
    end
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);

    case (test_name)
      "smoke":        test_smoke();
      "random":       test_random();
      "dr4":          test_dr4();
      "dr5":          test_dr5();
      "unreachable":  test_unreachable();
      "giveup":       test_giveup();
      "reset":        test_reset();
      "backpressure": test_backpressure();
      "infield":      test_infield();
      "beats":        test_beats();
      "pairs":        test_pairs();
      "protocol":     test_protocol();
      "signature":    test_signature();
      default:        fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%0d commands, %0d ran, %0d messages, %0d cancelled, %0d stops, %0d unreachable",
             commands, executed, delivered, cancelled, stops_seen, unreachable_count);
    $display("%0d events made, %0d delivered, %0d dropped by stops", events_made, events_delivered,
             events_dropped);
    // Total the slot monitors
    for (int g = 0; g < NUM_GROUPS; g++) begin
      slots_passed += slot_passed[g];
      failures += slot_errors[g];
    end
    $display("%0d foreign frames passed the nodes unchanged", slots_passed);
    if (slots_passed == 0) fail("no foreign frame crossed a node, the slot monitors saw nothing");

    if (failures != 0 || errors != 0) begin
      $display("FAIL: link test %s, %0d failures", test_name, failures + errors);
      $fatal(1, "link test failed");
    end
    $display("PASS: link test %s", test_name);
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #(2 * 64'd4000000);
    $display("FAIL: link test %s timed out", test_name);
    $fatal(1, "link test timed out");
  end

endmodule
