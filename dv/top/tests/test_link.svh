// Link errors injected on the ring

typedef enum int {
  LINK_CLEAN,
  LINK_BIT_ERRORS,
  LINK_BEAT_DROPS,
  LINK_ACK_DROPS,
  LINK_INFIELD_DROPS
} link_fault_e;

// Hops 0 to 2 exist in both builds: ring_hop[g+1] leaves the node of group g
localparam int unsigned LINK_HOPS = 3;

nmb_link_pkg::lane_t link_forced [LINK_HOPS];
link_fault_e link_fault = LINK_CLEAN;
int unsigned link_rate = 8;
int unsigned link_target = 1;
int unsigned link_injected [LINK_HOPS];

// In-field frames still to lose per group, and the first one that got through
int unsigned link_infield_drops [NUM_GROUPS];
longint unsigned link_infield_clean [NUM_GROUPS];

// Groups whose microcode copies are each lost RETRY_LIMIT times, the most
// that the link still delivers
bit link_ucode_slow [NUM_GROUPS];
int unsigned link_ucode_losses [NUM_GROUPS];

// Lose the first send of every event frame where it enters the centre, and
// the first acknowledgement of each where it enters its node, so that every
// event is sent three times and the centre sees a duplicate
bit link_event_halve = 0;
bit link_event_seen [NUM_GROUPS];
bit link_event_seq [NUM_GROUPS];
bit link_ack_seen [NUM_GROUPS];
bit link_ack_seq [NUM_GROUPS];
int unsigned link_event_losses = 0;
int unsigned link_ack_losses = 0;

// Read a hop at its driver, which a force on the hop leaves alone
function automatic nmb_link_pkg::lane_t link_driver(int unsigned hop);
  case (hop)
    0: return dut.u_link.ring_out;
    1: return dut.g_group[0].u_node.ring_out;
    default: return dut.g_group[1].u_node.ring_out;
  endcase
endfunction

task automatic link_force(int unsigned hop);
  case (hop)
    0: force dut.ring_hop[0] = link_forced[0];
    1: force dut.ring_hop[1] = link_forced[1];
    default: force dut.ring_hop[2] = link_forced[2];
  endcase
endtask

task automatic link_release(int unsigned hop);
  case (hop)
    0: release dut.ring_hop[0];
    1: release dut.ring_hop[1];
    default: release dut.ring_hop[2];
  endcase
endtask

// Rewrite one hop beat by beat while link_fault is set. A beat is forced just
// after the edge that drives it and kept until after the edge that samples it.
task automatic link_injector(int unsigned hop);
  int unsigned beat = nmb_link_pkg::SLOT_BEATS;
  int unsigned victim = nmb_link_pkg::SLOT_BEATS;
  bit drop_slot = 0;
  bit forcing = 0;
  forever begin
    nmb_link_pkg::lane_t lane;
    nmb_link_pkg::header_t header;
    logic [nmb_link_pkg::HEADER_BEATS*nmb_link_pkg::LANE_W-1:0] head_bits;
    @(posedge clk);
    #0.1;
    if (link_fault == LINK_CLEAN) begin
      if (forcing) link_release(hop);
      forcing = 0;
      continue;
    end
    lane = link_driver(hop);

    // Pick the beat to hit when a slot with a frame starts
    if (lane.start) begin
      beat = 0;
      head_bits = '0;
      head_bits[$bits(head_bits)-1-:nmb_link_pkg::LANE_W] = lane.data;
      header = head_bits[$bits(head_bits)-1-:nmb_link_pkg::HEADER_W];
      victim = nmb_link_pkg::SLOT_BEATS;
      drop_slot = 0;
      if (header.occupied) begin
        if (link_fault == LINK_ACK_DROPS) begin
          drop_slot = int'(header.group) == link_target
              && (header.frame == nmb_link_pkg::FT_CACK || header.frame == nmb_link_pkg::FT_RACK);
        end else if (link_fault == LINK_INFIELD_DROPS) begin
          // Empty the slot where it enters its own group's node
          if (header.frame == nmb_link_pkg::FT_CMD && header.kind == DN_INFIELD &&
              int'(header.group) == int'(hop) && hop < NUM_GROUPS) begin
            if (link_infield_drops[hop] > 0) begin
              link_infield_drops[hop]--;
              drop_slot = 1;
            end else if (link_infield_clean[hop] == 0) begin
              link_infield_clean[hop] = cycle;
            end
          end
          if (header.frame == nmb_link_pkg::FT_CMD && header.kind == DN_UCODE &&
              int'(header.group) == int'(hop) && hop < NUM_GROUPS && link_ucode_slow[hop]) begin
            if (link_ucode_losses[hop] < nmb_link_pkg::RETRY_LIMIT) begin
              link_ucode_losses[hop]++;
              drop_slot = 1;
            end else begin
              link_ucode_losses[hop] = 0;
            end
          end
        end else if (link_event_halve && hop == LINK_HOPS - 1 &&
                     header.frame == nmb_link_pkg::FT_RES && header.kind == UP_EVENT &&
                     !(link_event_seen[header.group] && header.seq == link_event_seq[header.group])) begin
          link_event_seen[header.group] = 1;
          link_event_seq[header.group] = header.seq;
          drop_slot = 1;
          link_event_losses++;
        end else if (link_event_halve && int'(header.group) == int'(hop) && hop < NUM_GROUPS &&
                     header.frame == nmb_link_pkg::FT_RACK &&
                     !(link_ack_seen[header.group] && header.seq == link_ack_seq[header.group])) begin
          link_ack_seen[header.group] = 1;
          link_ack_seq[header.group] = header.seq;
          drop_slot = 1;
          link_ack_losses++;
        end else if ($urandom_range(link_rate - 1) == 0) begin
          victim = $urandom_range(nmb_link_pkg::SLOT_BEATS - 1);
        end
      end
    end else if (beat < nmb_link_pkg::SLOT_BEATS) begin
      beat++;
    end

    // Flip one bit, lose one beat, or empty the whole slot
    if (beat == victim && link_fault == LINK_BIT_ERRORS) begin
      int unsigned bit_index = $urandom_range(nmb_link_pkg::LANE_W - 1);
      lane.data[bit_index] = !lane.data[bit_index];
      link_injected[hop]++;
    end else if (beat == victim && link_fault == LINK_BEAT_DROPS) begin
      lane = '0;
      link_injected[hop]++;
    end else if (drop_slot && beat < nmb_link_pkg::SLOT_BEATS) begin
      lane.data = '0;
      if (beat == 0) link_injected[hop]++;
    end
    link_forced[hop] = lane;
    link_force(hop);
    forcing = 1;
  end
endtask

// Drop every acknowledgement of one group in mid-RUN. A job result is one
// frame, so the centre takes it at its first send, and by the retry rule the
// group gives up eight retries later. The RUN then completes with NOT_TESTED:
// the jobs of the group whose results arrived before it became unreachable are
// tested, its open job and its waiting memories are not, and every other group
// runs to the end.
localparam int unsigned LINK_RESULT_WINDOW = 2 * nmb_link_pkg::TIMEOUT;

task automatic link_lose_group(int unsigned group, int unsigned budget);
  cmd_rec cmd;
  run_rec run;
  word64_t rec;
  status_word_t status;
  int unsigned tested;
  int unsigned failed;
  int unsigned not_tested;
  int unsigned tested_lo = 0;
  int unsigned tested_hi = 0;
  int unsigned lost_lo = 0;
  int unsigned lost_hi = 0;
  longint unsigned start;
  longint unsigned drop_cycle;
  longint unsigned last_poll;
  longint unsigned last_fetch;
  longint unsigned unreachable_lo = 0;
  longint unsigned unreachable_hi = 0;
  longint unsigned open_end = 0;
  int unsigned peak_before = env.drawn_peak;

  env.sign_run(run_groups(8'hFF, 0, 0, 'b1, budget));
  env.issue_run(run_groups(8'hFF, 0, 0, 'b1, budget), cmd);
  run = cmd.run;
  env.collector_on = 0;
  while (func_busy[group*COLLARS_PER_GROUP+:COLLARS_PER_GROUP] == '0) @(posedge clk);
  wait_cycles(600);
  tb_note($sformatf("link_errors: dropping every acknowledgement of group %0d from cycle %0d",
                    group, cycle));
  run.aborted = 1;
  env.abort_cycle = cycle;
  env.abort_grace = 2_000_000;
  env.allow_unreachable = 1;
  link_target = group;
  env.drawn_peak = 0;
  drop_cycle = cycle;
  link_fault = LINK_ACK_DROPS;

  // Poll the status word for the group turning unreachable while the
  // completion is awaited
  start = cycle;
  last_poll = cycle;
  last_fetch = cycle;
  rec = '0;
  while (rec_kind(rec) != REC_COMPLETION) begin
    read_status(status);
    if (unreachable_hi == 0 && status.unreachable[group]) begin
      unreachable_lo = last_poll;
      unreachable_hi = cycle;
    end
    last_poll = cycle;
    if (cycle - last_fetch >= 50) begin
      env.fetch(rec);
      last_fetch = cycle;
      if (rec_kind(rec) != REC_EMPTY && rec_kind(rec) != REC_COMPLETION)
        tb_error($sformatf("link_errors: unexpected record %s", rec_text(rec)));
    end
    if (cycle - start > 2_000_000) begin
      tb_error("link_errors: the RUN with a lost group never completed");
      break;
    end
  end
  link_fault = LINK_CLEAN;
  wait_cycles(4);
  if (env.cmd_q.size() > 0 && env.cmd_q[0] == cmd) void'(env.cmd_q.pop_front());
  env.finish_run(run, 1);

  // The job open at the drops ends first, and its result frame is given up
  // after nine sends
  for (int unsigned m = group * COLLARS_PER_GROUP; m < (group + 1) * COLLARS_PER_GROUP; m++)
    if (run.started[m] && run.start_cycle[m] <= drop_cycle &&
        (!run.finished[m] || run.end_cycle[m] > drop_cycle))
      open_end = run.finished[m] ? run.end_cycle[m] : cycle;
  if (unreachable_hi == 0) tb_error($sformatf("link_errors: group %0d never became unreachable", group));
  else if (open_end == 0) tb_error("link_errors: no job of the group was open at the drops");
  else begin
    longint earliest = longint'(open_end) + 8 * nmb_link_pkg::TIMEOUT;
    longint latest = longint'(open_end) + 9 * nmb_link_pkg::TIMEOUT + 2 * nmb_link_pkg::LAP + 64;
    tb_note($sformatf("link_errors: group %0d unreachable between cycles %0d and %0d, %0d cycles after its open job ended",
                      group, unreachable_lo, unreachable_hi, unreachable_hi - open_end));
    if (longint'(unreachable_hi) < earliest || longint'(unreachable_lo) > latest)
      tb_error($sformatf("link_errors: group %0d unreachable at %0d to %0d, the retry rule gives %0d to %0d",
                         group, unreachable_lo, unreachable_hi, earliest, latest));
  end

  // Predict every memory: the lost group keeps only the jobs that ended
  // before it became unreachable
  for (int unsigned m = 0; m < NUM_MEMS; m++) begin
    bit lost = group_of(m) == group;
    env.result_full[m]  = 0;
    env.result_known[m] = 1;
    if (!lost) begin
      tested_lo++;
      tested_hi++;
      env.result_outcome[m] = MO_PASS;
      if (!run.started[m] || !run.complete[m])
        tb_error($sformatf("link_errors: mem %0d of a reachable group was not tested in full", m));
    end else if (run.complete[m] && run.end_cycle[m] + LINK_RESULT_WINDOW < unreachable_lo) begin
      tested_lo++;
      tested_hi++;
      env.result_outcome[m] = MO_PASS;
    end else if (run.complete[m] && run.end_cycle[m] < unreachable_hi) begin
      tested_hi++;
      lost_hi++;
      env.result_known[m] = 0;
    end else begin
      lost_lo++;
      lost_hi++;
      env.result_outcome[m] = MO_NOT_TESTED;
    end
  end
  tested = int'(rec[51:44]);
  failed = int'(rec[43:36]);
  not_tested = int'(rec[35:28]);
  tb_note($sformatf("link_errors: RUN with group %0d lost completed as %s, predicted %0d to %0d tested and %0d to %0d not tested",
                    group, rec_text(rec), tested_lo, tested_hi, lost_lo, lost_hi));
  if (rec_opcode(rec) != OP_RUN || rec_code(rec) != RC_NOT_TESTED)
    tb_error($sformatf("link_errors: RUN with a lost group completed as %s, expected NOT_TESTED",
                       rec_text(rec)));
  if (failed != 0 || tested < tested_lo || tested > tested_hi || not_tested < lost_lo ||
      not_tested > lost_hi || tested + not_tested != NUM_MEMS)
    tb_error($sformatf("link_errors: %0d tested, %0d failed, %0d not tested; the model predicts %0d to %0d tested, none failed, %0d to %0d not tested",
                       tested, failed, not_tested, tested_lo, tested_hi, lost_lo, lost_hi));
  env.check_results();

  read_status(status);
  if (status.unreachable != 8'(1 << group))
    tb_error($sformatf("link_errors: unreachable 0x%02h, expected group %0d", status.unreachable, group));
  wait_all_idle(2000, "the lost group");
  tb_note($sformatf("link_errors: %0d acknowledgement frames dropped, drawn power peak %0d of %0d",
                    link_injected[0] + link_injected[1] + link_injected[2], env.drawn_peak, budget));
  if (env.drawn_peak > budget) tb_error("link_errors: drawn power exceeded the budget");
  if (peak_before > env.drawn_peak) env.drawn_peak = peak_before;
  env.collector_on = 1;
endtask

task automatic test_link_errors();
  int unsigned total;
  env.collector_on = 1;
  traffic(10);
  for (int unsigned hop = 0; hop < LINK_HOPS; hop++) begin
    link_injected[hop] = 0;
    fork
      automatic int unsigned h = hop;
      link_injector(h);
    join_none
  end

  tb_note("link_errors: single bit errors on every hop, one slot in eight");
  link_rate = 8;
  link_fault = LINK_BIT_ERRORS;
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b1));
  env.diag_and_check(3);
  link_fault = LINK_CLEAN;
  total = link_injected[0] + link_injected[1] + link_injected[2];
  tb_note($sformatf("link_errors: %0d bit errors injected", total));
  if (total == 0) tb_error("link_errors: no bit error was injected");
  expect_idle_status("status after bit errors");

  tb_note("link_errors: lost beats on every hop, one slot in six");
  foreach (link_injected[hop]) link_injected[hop] = 0;
  link_rate = 6;
  link_fault = LINK_BEAT_DROPS;
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b100));
  link_fault = LINK_CLEAN;
  total = link_injected[0] + link_injected[1] + link_injected[2];
  tb_note($sformatf("link_errors: %0d beats lost", total));
  if (total == 0) tb_error("link_errors: no beat was lost");
  expect_idle_status("status after lost beats");

  tb_note("link_errors: group 1 made unreachable in mid-RUN under a tight budget");
  foreach (link_injected[hop]) link_injected[hop] = 0;
  link_lose_group(1, 3);

  tb_note("link_errors: the next RUN tries the lost group again");
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b1));
  env.allow_unreachable = 0;
  env.abort_grace = 64;
  expect_idle_status("status after the group came back");
  traffic(0);
  finish("link_errors");
endtask
