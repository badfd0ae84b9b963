// Link protocol errors, and old-epoch frames after ABORT

localparam int unsigned RING_IN_HOP = NUM_GROUPS;

typedef struct {
  nmb_link_pkg::header_t header;
  logic [nmb_link_pkg::PAYLOAD_W-1:0] payload;
  longint unsigned at;
} slot_seen_t;

// Last frame of each type and group seen leaving the centre (CMD, RACK) and
// entering it (CACK, RES), and the frames leaving each node
slot_seen_t tap_last[4][NUM_GROUPS];
bit tap_valid[4][NUM_GROUPS];
longint unsigned tap_res_out[NUM_GROUPS];
int unsigned tap_bad_checks = 0;

initial begin
  foreach (tap_valid[f, g]) tap_valid[f][g] = 0;
  foreach (tap_res_out[g]) tap_res_out[g] = 0;
end

// Beats of a slot body, header first
function automatic logic [nmb_link_pkg::LANE_W-1:0] body_beat(
    logic [nmb_link_pkg::BODY_W-1:0] body, int unsigned beat);
  return body[nmb_link_pkg::BODY_W-1-beat*nmb_link_pkg::LANE_W-:nmb_link_pkg::LANE_W];
endfunction

// CRC-16 (x^16 + x^12 + x^5 + 1) of a slot body from zero, bit by bit, first beat most significant
function automatic logic [15:0] body_check(logic [nmb_link_pkg::BODY_W-1:0] body);
  logic [15:0] check = '0;
  for (int i = nmb_link_pkg::BODY_W - 1; i >= 0; i--) begin
    logic feedback;
    feedback = check[15] ^ body[i];
    check = check << 1;
    if (feedback) check = check ^ 16'h1021;
  end
  return check;
endfunction

// Check beat b of a slot, high byte first
function automatic logic [nmb_link_pkg::LANE_W-1:0] check_beat(logic [15:0] check, int unsigned beat);
  return check[15-(beat-nmb_link_pkg::BODY_BEATS)*nmb_link_pkg::LANE_W-:nmb_link_pkg::LANE_W];
endfunction

// Collect every slot of one hop at its driver, one beat per cycle
task automatic slot_tap(int unsigned hop);
  int unsigned beat = nmb_link_pkg::SLOT_BEATS;
  logic [nmb_link_pkg::BODY_W-1:0] body = '0;
  logic [nmb_link_pkg::LANE_W-1:0] check_high = '0;
  forever begin
    nmb_link_pkg::lane_t lane;
    @(posedge clk);
    #0.2;
    lane = link_driver(hop);
    if (lane.start) beat = 0;
    if (beat < nmb_link_pkg::BODY_BEATS) begin
      body[nmb_link_pkg::BODY_W-1-beat*nmb_link_pkg::LANE_W-:nmb_link_pkg::LANE_W] = lane.data;
    end else if (beat < nmb_link_pkg::SLOT_BEATS - 1) begin
      check_high = lane.data;
    end else if (beat == nmb_link_pkg::SLOT_BEATS - 1) begin
      nmb_link_pkg::header_t header;
      header = body[nmb_link_pkg::BODY_W-1-:nmb_link_pkg::HEADER_W];
      if (header.occupied && int'(header.group) < NUM_GROUPS) begin
        if ({check_high, lane.data} !== body_check(body)) tap_bad_checks++;
        if (hop == 0 && header.frame inside {nmb_link_pkg::FT_CMD, nmb_link_pkg::FT_RACK} ||
            hop == RING_IN_HOP && header.frame inside {nmb_link_pkg::FT_CACK, nmb_link_pkg::FT_RES}) begin
          tap_last[header.frame][header.group].header = header;
          tap_last[header.frame][header.group].payload = body[nmb_link_pkg::PAYLOAD_W-1:0];
          tap_last[header.frame][header.group].at = cycle;
          tap_valid[header.frame][header.group] = 1;
        end
      end
    end
    if (beat == nmb_link_pkg::HEADER_BEATS - 1) begin
      nmb_link_pkg::header_t header;
      header = body[nmb_link_pkg::BODY_W-1-:nmb_link_pkg::HEADER_W];
      if (header.occupied && header.frame == nmb_link_pkg::FT_RES && hop == int'(header.group) + 1)
        tap_res_out[header.group] = cycle;
    end
    if (beat < nmb_link_pkg::SLOT_BEATS) beat++;
  end
endtask

// Write one frame into the next empty slot of a hop, with a good check beat
task automatic slot_write(int unsigned hop, nmb_link_pkg::header_t header,
                          logic [nmb_link_pkg::PAYLOAD_W-1:0] payload, output longint unsigned done);
  logic [nmb_link_pkg::BODY_W-1:0] body;
  logic [15:0] check;
  nmb_link_pkg::lane_t lane;
  body  = nmb_link_pkg::slot_body(header, payload);
  check = body_check(body);

  // Wait for the first beat of an empty slot
  forever begin
    @(posedge clk);
    #0.1;
    lane = link_driver(hop);
    if (lane.start && lane.data == '0) break;
  end

  for (int unsigned b = 0; b < nmb_link_pkg::SLOT_BEATS; b++) begin
    if (b > 0) begin
      @(posedge clk);
      #0.1;
      lane = link_driver(hop);
      if (lane.start || lane.data != '0)
        tb_error($sformatf("hop %0d: slot beat %0d was not empty while a frame was written", hop, b));
    end
    link_forced[hop].start = (b == 0);
    link_forced[hop].data  = (b < nmb_link_pkg::BODY_BEATS) ? body_beat(body, b) : check_beat(check, b);
    link_force(hop);
  end
  @(posedge clk);
  #0.1;
  link_release(hop);
  done = cycle;
endtask

function automatic string header_text(nmb_link_pkg::header_t header);
  return $sformatf("%s kind %0d group %0d seq %0d epoch %0d last %0d", header.frame.name(), header.kind,
                   header.group, header.seq, header.epoch, header.last);
endfunction

// Inject one frame during a RUN and expect LINK_PROTOCOL, the RUN aborted,
// then clear the fault and pass a RUN
task automatic protocol_case(string why, int unsigned hop, nmb_link_pkg::header_t header,
                             logic [nmb_link_pkg::PAYLOAD_W-1:0] payload, int unsigned next_mem);
  longint unsigned done;
  longint unsigned start;
  tb_note($sformatf("%s: write %s onto hop %0d", why, header_text(header), hop));
  expect_fault_abort();
  slot_write(hop, header, payload, done);
  start = cycle;
  while (fault !== 1'b1 && cycle - start < 64) @(posedge clk);
  #0.1;
  if (fault !== 1'b1) begin
    tb_error($sformatf("%s: no fault within 64 cycles of the frame", why));
    fault_allowed = 0;
    env.abort_cycle = cycle;
    command_expect(op_word(OP_ABORT));
    wait_all_idle(STOP_BOUND, why);
    env.drain(50_000, why);
    env.check_results();
    env.run_and_check(border_run(next_mem));
    return;
  end
  tb_note($sformatf("%s: fault with code %0d, %0d cycles after the frame", why, fault_code,
                    mon_fault_edge - done));
  env.abort_edge_seen(mon_fault_edge + 1);
  border_clear(why, next_mem, FAULT_LINK_PROTOCOL);
endtask

task automatic test_protocol_error();
  cmd_rec cmd;
  nmb_link_pkg::header_t header;

  env.collector_on = 1;
  env.link_view = 1;
  traffic(0);
  fork
    slot_tap(0);
    slot_tap(1);
    slot_tap(RING_IN_HOP);
  join_none

  // Fill the taps with genuine frames of both groups
  tb_note("protocol_error: one RUN on each group, every frame's check beat verified");
  env.run_and_check(border_run(5));
  env.run_and_check(border_run(14));
  for (int unsigned g = 0; g < NUM_GROUPS; g++)
    if (!tap_valid[nmb_link_pkg::FT_CACK][g] || !tap_valid[nmb_link_pkg::FT_RES][g] ||
        !tap_valid[nmb_link_pkg::FT_CMD][g] || !tap_valid[nmb_link_pkg::FT_RACK][g])
      tb_error($sformatf("protocol_error: not every frame type of group %0d was seen", g));

  // A stray acknowledgement: the command of the running job was acknowledged,
  // and an acknowledgement of the other sequence number arrives
  begin
    longint unsigned acked;
    env.issue_run(border_run(0), cmd);
    while (!(tap_valid[nmb_link_pkg::FT_CACK][0] && tap_last[nmb_link_pkg::FT_CACK][0].at > cmd.push_cycle))
      @(posedge clk);
    acked = tap_last[nmb_link_pkg::FT_CACK][0].at;
    wait_busy(0);
    wait_cycles(50);
    header = tap_last[nmb_link_pkg::FT_CACK][0].header;
    tb_note($sformatf("protocol_error: job command acknowledged at cycle %0d by %s", acked,
                      header_text(header)));
    header.seq = !header.seq;
    protocol_case("protocol_error: stray acknowledgement", RING_IN_HOP, header,
                  tap_last[nmb_link_pkg::FT_CACK][0].payload, 14);
  end

  // A DIAG fragment of the current epoch with the expected sequence number
  // while no DIAG runs: the centre collects no DIAG entry
  begin
    bit next_seq;
    env.issue_run(border_run(8), cmd);
    while (!(tap_valid[nmb_link_pkg::FT_CMD][1] && tap_last[nmb_link_pkg::FT_CMD][1].at > cmd.push_cycle))
      @(posedge clk);
    wait_busy(8);
    wait_cycles(50);

    // RUN 14 after the last stop left one result of group 1, acknowledged
    next_seq = !tap_last[nmb_link_pkg::FT_RACK][1].header.seq;
    header = tap_last[nmb_link_pkg::FT_RES][1].header;
    header.kind  = 2'(UP_DIAG);
    header.seq   = next_seq;
    header.epoch = tap_last[nmb_link_pkg::FT_CMD][1].header.epoch;
    header.last  = 1'b0;
    protocol_case("protocol_error: unexpected DIAG fragment", RING_IN_HOP, header,
                  tap_last[nmb_link_pkg::FT_RES][1].payload, 5);
  end

  // A command of the new epoch out of sequence, at the start of the epoch
  begin
    nmb_link_pkg::header_t old;
    env.run_and_check(border_run(5));
    old = tap_last[nmb_link_pkg::FT_CMD][0].header;
    command_expect(op_word(OP_ABORT));
    wait_cycles(4 * nmb_link_pkg::QUIET);
    header = old;
    header.epoch = !old.epoch;
    header.seq   = 1'b1;
    protocol_case("protocol_error: command out of sequence at the start of an epoch", 0, header,
                  tap_last[nmb_link_pkg::FT_CMD][0].payload, 14);
  end

  // A later fault keeps the latched code and aborts again: RUN 0 is stopped
  // by a stray acknowledgement, a RUN pushed while the fault is latched runs,
  // and a lockstep upset stops it
  begin
    string why = "protocol_error: a lockstep fault while LINK_PROTOCOL is latched";
    logic [3:0] arriving[$];
    longint unsigned done;
    longint unsigned start;
    int unsigned stops;
    env.issue_run(border_run(0), cmd);
    while (!(tap_valid[nmb_link_pkg::FT_CACK][0] && tap_last[nmb_link_pkg::FT_CACK][0].at > cmd.push_cycle))
      @(posedge clk);
    wait_busy(0);
    wait_cycles(50);
    header = tap_last[nmb_link_pkg::FT_CACK][0].header;
    header.seq = !header.seq;
    tb_note($sformatf("%s: write %s onto hop %0d", why, header_text(header), RING_IN_HOP));
    expect_fault_abort();
    slot_write(RING_IN_HOP, header, tap_last[nmb_link_pkg::FT_CACK][0].payload, done);
    start = cycle;
    while (fault !== 1'b1 && cycle - start < 64) @(posedge clk);
    #0.1;
    env.abort_edge_seen(mon_fault_edge + 1);
    wait_all_idle(STOP_BOUND, why);
    env.drain(50_000, why);

    env.issue_run(border_run(8), cmd);
    wait_busy(8);
    wait_cycles(50);
    expect_fault_abort();
    stops = mon_stop_edges.size();
    upset_comparator();
    start = cycle;
    while (mon_stop_edges.size() == stops && cycle - start < 64) @(posedge clk);
    #0.1;
    if (mon_stop_edges.size() == stops) tb_error($sformatf("%s: the later fault stopped nothing", why));
    else env.abort_edge_seen(mon_stop_edges[$] - 1);
    arriving.push_back(FAULT_LOCKSTEP_SCHD);
    wait_cycles(4);
    if (fault_code !== fault_latch(FAULT_LINK_PROTOCOL, arriving))
      tb_error($sformatf("%s: fault code %0d, expected %0d", why, fault_code,
                         fault_latch(FAULT_LINK_PROTOCOL, arriving)));
    border_clear(why, 14, FAULT_LINK_PROTOCOL);
  end

  if (tap_bad_checks != 0)
    tb_error($sformatf("protocol_error: %0d genuine frames failed their check beat in the tap",
                       tap_bad_checks));
  env.link_view = 0;
  report_stops("protocol_error");
  finish("protocol_error");
endtask

// A job of the group was handed over before the abort cycle and the
// scheduler took no result of it before that cycle, so its result frame was
// on the ring or never sent
function automatic bit result_dropped(int unsigned group, longint unsigned after,
                                      longint unsigned abort_edge);
  for (int unsigned c = 0; c < COLLARS_PER_GROUP; c++) begin
    int unsigned m = group * COLLARS_PER_GROUP + c;
    longint unsigned handed = 0;
    bit taken = 0;
    foreach (env.handovers[m][i])
      if (env.handovers[m][i] > after && env.handovers[m][i] <= abort_edge) handed = env.handovers[m][i];
    if (handed == 0) continue;
    foreach (env.results[m][i]) if (env.results[m][i] >= handed && env.results[m][i] < abort_edge) taken = 1;
    if (!taken && tap_res_out[group] > handed) return 1;
  end
  return 0;
endfunction

// A memory without compare data fails by its signature: expect the signature
// of March C on background 0 of the memory without its faults
task automatic sign_fault_free(int unsigned mem);
  setting_t setting = setting_of(0, 0, 'b1);
  if (mem_compare(mem)) return;
  env.write_signature(mem, setting, env.predict_signature(mem, setting, 1));
endtask

// ABORT during a failing RUN of every group, with job results and DIAG
// entries on the ring: the old-epoch frames are dropped silently, no fault
task automatic test_abort_results();
  cmd_rec cmd;
  int unsigned victims[$] = '{3, 5, 9, 14};
  env.collector_on = 1;
  env.link_view = 1;
  traffic(0);
  fork
    slot_tap(0);
    slot_tap(1);
    slot_tap(RING_IN_HOP);
  join_none

  // Only four small memories fit the budget, and each fails
  tb_note("abort_results: budget 2, memories 3, 5, 9 and 14 of weight 1 fail, every other over budget");
  for (int unsigned m = 0; m < NUM_MEMS; m++) env.set_weight(m, 3);
  foreach (victims[i]) begin
    env.set_weight(victims[i], 1);
    inject(victims[i], stuck_at(linear_addr(victims[i], 1, 0), 0, 1'b1));
    inject(victims[i], stuck_at(linear_addr(victims[i], 5, 0), mem_width(victims[i]) - 1, 1'b0));
    sign_fault_free(victims[i]);
  end
  env.set_budget(2);

  for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
    int unsigned dropped = 0;
    for (int delay = 0; delay <= 15; delay += 3) begin
      longint unsigned seen;
      longint unsigned pushed;
      string why = $sformatf("abort_results: ABORT %0d cycles after a result of group %0d left its node",
                             delay, g);
      tb_note(why);
      env.issue_run(run_groups(8'h03, 0, 0, 'b1), cmd);
      env.apb.write_ok(REG_CMD_LO, 32'd0);
      env.collector_on = 0;
      seen = tap_res_out[g];
      while (tap_res_out[g] == seen) @(posedge clk);
      abort_at_edge(tap_res_out[g] + APB_LEAD + delay, pushed);
      expect_stop(pushed + 1, why);
      env.collector_on = 1;
      wait_all_idle(STOP_BOUND, why);
      env.drain(50_000, why);
      env.check_results();
      if (result_dropped(g, cmd.push_cycle, pushed + 1)) dropped++;

      // Nothing of the old epoch runs, and the next RUN's results are exact
      env.run_and_check(run_groups(8'h03, 0, 0, 'b1));
      env.diag_and_check(victims[2 * g]);
    end
    tb_note($sformatf("abort_results: %0d of 6 results of group %0d were still on the ring at the abort cycle",
                      dropped, g));
    if (dropped == 0) tb_error($sformatf("abort_results: no result of group %0d was on the ring at ABORT", g));
  end

  // ABORT while DIAG entries are on the ring
  for (int delay = 0; delay <= 12; delay += 4) begin
    longint unsigned seen = tap_res_out[0];
    longint unsigned pushed;
    string why = $sformatf("abort_results: ABORT %0d cycles after a DIAG fragment left its node", delay);
    tb_note(why);
    env.collector_on = 0;
    env.issue(diag_word(3), cmd);
    env.apb.write_ok(REG_CMD_LO, 32'd0);
    while (tap_res_out[0] == seen) @(posedge clk);
    abort_at_edge(tap_res_out[0] + APB_LEAD + delay, pushed);
    expect_stop(pushed + 1, why);
    env.collector_on = 1;
    env.drain(50_000, why);
    env.run_and_check(run_groups(8'h03, 0, 0, 'b1));
    env.diag_and_check(3);
  end

  clear_faults();
  env.forget_all();
  env.link_view = 0;
  report_stops("abort_results");
  finish("abort_results");
endtask

// ABORT pushed from three cycles before to three after the cycle in which the
// scheduler takes a failing job's result, and in the cycles around the offer
// of the RUN's completion record to the host. The push is aimed from the cycle
// in which the result frame left its node, because the ring's slots move the
// take against the RUN's push. A result taken before the abort cycle, in the
// push cycle too, counts as tested.
task automatic result_border_sweep(run_args_t run, int unsigned g, int unsigned mem, string label,
                                   ref int hits[int]);
  cmd_rec cmd;
  longint unsigned delay = 0;
  longint unsigned record_delay = 0;
  int offsets[$];

  // Measure the cycles from the result frame leaving the node to the take,
  // and from the take to the offer of the completion record
  for (int i = 0; i < 2; i++) begin
    longint unsigned seen = tap_res_out[g];
    env.issue_run(run, cmd);
    while (tap_res_out[g] == seen) @(posedge clk);
    env.drain(50_000, "result_border calibration");
    if (env.results[mem].size() == 0 || env.results[mem][$] <= tap_res_out[g]) begin
      tb_error($sformatf("result_border: no take of mem %0d after its frame left the node", mem));
      continue;
    end
    delay = env.results[mem][$] - tap_res_out[g];
    foreach (env.offer_edges[j])
      if (env.offer_edges[j] > env.results[mem][$] && rec_opcode(env.offer_words[j]) == OP_RUN)
        record_delay = env.offer_edges[j] - env.results[mem][$];
  end
  env.check_results();
  tb_note($sformatf("result_border: %s, group %0d takes the result of mem %0d %0d cycles after the frame left its node, and offers the completion %0d cycles after the take",
                    label, g, mem, delay, record_delay));

  // Abort cycle from 2 before the take to 4 after it, then one before, in and
  // after the cycle of the record's offer
  for (int k = -3; k <= 3; k++) offsets.push_back(k);
  for (int k = int'(record_delay) - 2; k <= int'(record_delay); k++) if (k > 3) offsets.push_back(k);

  foreach (offsets[i]) begin
    int k = offsets[i];
    longint unsigned seen = tap_res_out[g];
    longint unsigned predicted;
    longint unsigned pushed;
    longint unsigned taken = 0;
    string why = $sformatf("result_border: %s, group %0d, ABORT pushed %0d cycles from the take", label, g, k);
    env.issue_run(run, cmd);
    env.apb.write_ok(REG_CMD_LO, 32'd0);
    env.collector_on = 0;
    while (tap_res_out[g] == seen) @(posedge clk);
    predicted = tap_res_out[g] + delay;
    abort_at_edge(longint'(predicted) + k, pushed);
    expect_stop(pushed + 1, why);
    foreach (env.results[mem][i]) if (env.results[mem][i] > tap_res_out[g]) taken = env.results[mem][i];
    if (taken != 0 && taken != predicted)
      tb_error($sformatf("%s: result taken at cycle %0d, predicted %0d", why, taken, predicted));
    hits[int'(longint'(pushed) - longint'(predicted))]++;
    tb_note($sformatf("%s: push cycle %0d, abort cycle %0d, result %s", why, pushed, pushed + 1,
                      taken != 0 ? $sformatf("taken at %0d", taken) : "not taken"));
    env.collector_on = 1;
    wait_all_idle(STOP_BOUND, why);
    env.drain(50_000, why);
    env.check_results();
    env.run_and_check(run);
  end
endtask

// Each group's RUN has memories over budget besides the one job, and a RUN of
// that memory alone has nothing left once its result is taken, so ABORT meets
// its completion record there.
task automatic test_result_border();
  int unsigned victims[NUM_GROUPS];
  int hits_group[int];
  int hits_mem[int];
  env.collector_on = 1;
  env.link_view = 1;
  traffic(0);
  for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
    automatic int unsigned hop = g + 1;
    fork
      slot_tap(hop);
    join_none
  end

  // Make every other memory over budget
  tb_note("result_border: budget 2, one failing memory of weight 1 per group, every other over budget");
  for (int unsigned m = 0; m < NUM_MEMS; m++) env.set_weight(m, 3);
  env.set_budget(2);
  for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
    env.set_weight(g * COLLARS_PER_GROUP + 5, 1);
    victims[g] = g * COLLARS_PER_GROUP + 5;
    inject(victims[g], stuck_at(linear_addr(victims[g], 1, 0), 0, 1'b1));
    inject(victims[g], stuck_at(linear_addr(victims[g], 5, 0), mem_width(victims[g]) - 1, 1'b0));
    sign_fault_free(victims[g]);
  end

  // Sweep a group RUN, then a RUN of the failing memory alone
  for (int unsigned g = 0; g < NUM_GROUPS; g++)
    result_border_sweep(run_groups(8'(1 << g), 0, 0, 'b1), g, victims[g], "RUN of the group", hits_group);
  for (int unsigned g = 0; g < NUM_GROUPS; g++)
    result_border_sweep(run_mem(victims[g], 0, 0, 'b1), g, victims[g], "RUN of one memory", hits_mem);
  for (int k = -3; k <= 3; k++) begin
    if (!hits_group.exists(k))
      tb_error($sformatf("result_border: ABORT never pushed %0d cycles from a take of a group RUN", k));
    if (!hits_mem.exists(k))
      tb_error($sformatf("result_border: ABORT never pushed %0d cycles from a take of a one-memory RUN", k));
  end

  clear_faults();
  env.forget_all();
  env.link_view = 0;
  report_stops("result_border");
  finish("result_border");
endtask
