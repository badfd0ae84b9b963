// Link errors injected on the ring

typedef enum int {
  LINK_CLEAN,
  LINK_BIT_ERRORS,
  LINK_BEAT_DROPS,
  LINK_ACK_DROPS
} link_fault_e;

// Hops 0 to 2 exist in both builds: ring_hop[g+1] leaves the node of group g
localparam int unsigned LINK_HOPS = 3;

nmb_link_pkg::lane_t link_forced [LINK_HOPS];
link_fault_e link_fault = LINK_CLEAN;
int unsigned link_rate = 8;
int unsigned link_target = 1;
int unsigned link_injected [LINK_HOPS];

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

// Drop every acknowledgement of one group in mid-RUN. The RUN completes with
// that group's open and waiting memories not tested.
task automatic link_lose_group(int unsigned group, int unsigned budget);
  cmd_rec cmd;
  word64_t rec;
  status_word_t status;
  int unsigned tested;
  int unsigned failed;
  int unsigned not_tested;
  int unsigned outcome_not_tested = 0;
  longint unsigned start;
  int unsigned peak_before = env.drawn_peak;

  env.issue_run(run_groups(8'hFF, 0, 0, 'b1, budget), cmd);
  env.collector_on = 0;
  while (func_busy[group*COLLARS_PER_GROUP+:COLLARS_PER_GROUP] == '0) @(posedge clk);
  wait_cycles(200);
  tb_note($sformatf("link_errors: dropping every acknowledgement of group %0d from cycle %0d",
                    group, cycle));
  cmd.run.aborted = 1;
  env.abort_cycle = cycle;
  env.abort_grace = 2_000_000;
  env.allow_unreachable = 1;
  link_target = group;
  env.drawn_peak = 0;
  link_fault = LINK_ACK_DROPS;

  // Read records by hand, because the model does not predict a lost group
  start = cycle;
  rec = '0;
  while (rec_kind(rec) != REC_COMPLETION) begin
    wait_cycles(50);
    env.fetch(rec);
    if (rec_kind(rec) != REC_EMPTY && rec_kind(rec) != REC_COMPLETION)
      tb_error($sformatf("link_errors: unexpected record %s", rec_text(rec)));
    if (cycle - start > 2_000_000) begin
      tb_error("link_errors: the RUN with a lost group never completed");
      break;
    end
  end
  link_fault = LINK_CLEAN;
  wait_cycles(4);

  tested = int'(rec[51:44]);
  failed = int'(rec[43:36]);
  not_tested = int'(rec[35:28]);
  tb_note($sformatf("link_errors: RUN with group %0d lost completed as %s", group, rec_text(rec)));
  if (rec_opcode(rec) != OP_RUN || rec_code(rec) != RC_NOT_TESTED)
    tb_error($sformatf("link_errors: RUN with a lost group completed as %s, expected NOT_TESTED",
                       rec_text(rec)));
  if (failed != 0 || not_tested == 0 || tested + not_tested != NUM_MEMS)
    tb_error($sformatf("link_errors: %0d tested, %0d failed, %0d not tested of %0d memories",
                       tested, failed, not_tested, NUM_MEMS));
  if (env.cmd_q.size() > 0 && env.cmd_q[0] == cmd) void'(env.cmd_q.pop_front());
  env.finish_run(cmd.run, 1);

  // Memories of the other groups all pass, and the RESULT table counts the rest
  for (int unsigned m = 0; m < NUM_MEMS; m++) begin
    logic [31:0] data;
    bit lost = m / COLLARS_PER_GROUP == group;
    env.apb.read_ok(REG_RESULT_BASE + 12'(4 * m), data);
    if (lost && data[3:0] == 4'(MO_NOT_TESTED)) outcome_not_tested++;
    else if (data[3:0] != 4'(MO_PASS))
      tb_error($sformatf("link_errors: mem %0d outcome %0d after group %0d was lost", m, data[3:0],
                         group));
  end
  if (outcome_not_tested != not_tested)
    tb_error($sformatf("link_errors: %0d RESULT entries not tested, the completion says %0d",
                       outcome_not_tested, not_tested));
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
