// In-field frames retried by the link

// Start INFIELD with the first in-field frames of each group lost on the ring,
// and tell the model when each group took its frame
task automatic infield_start_lossy(int unsigned drops[NUM_GROUPS], int unsigned window,
                                   int unsigned period, logic [7:0] lost);
  cmd_rec cmd;
  foreach (drops[g]) begin
    link_infield_drops[g] = drops[g];
    link_infield_clean[g] = 0;
  end
  link_fault = LINK_INFIELD_DROPS;
  env.issue(infield_word(8'hFF, window, period), cmd);
  env.infield.lost_groups = lost;
  if (lost != 0) cmd.code = RC_NOT_TESTED;
  env.drain(40_000, "INFIELD with lost frames");
  link_fault = LINK_CLEAN;
  foreach (drops[g]) begin
    if (lost[g]) begin
      if (link_infield_clean[g] != 0)
        tb_error($sformatf("infield_late_frame: an in-field frame reached group %0d after nine losses", g));
      continue;
    end
    if (link_infield_drops[g] != 0 || link_infield_clean[g] == 0) begin
      tb_error($sformatf("infield_late_frame: group %0d: %0d losses left, frame seen at %0d", g,
                         link_infield_drops[g], link_infield_clean[g]));
      continue;
    end

    // The node holds the frame until its check beat, then the group takes it
    env.infield.frame_taken(g, longint'(link_infield_clean[g]),
                            longint'(link_infield_clean[g]) + 2 * nmb_link_pkg::SLOT_BEATS + 8);
    tb_note($sformatf("infield_late_frame: group %0d took its frame after %0d losses, near cycle %0d",
                      g, drops[g], link_infield_clean[g]));
  end
endtask

task automatic test_infield_late_frame();
  int unsigned  drops[NUM_GROUPS];
  int unsigned  counts[$] = '{1, 3, 8};
  status_word_t status;
  infield_setup();
  traffic_mix();
  foreach (link_injected[hop]) begin
    link_injected[hop] = 0;
    fork
      automatic int unsigned h = hop;
      link_injector(h);
    join_none
  end

  // Lose up to eight sends of each group's frame, the last that the retry
  // limit allows
  foreach (counts[i]) begin
    foreach (drops[g]) drops[g] = (g % 2 == 0) ? counts[i] : counts[counts.size() - 1 - i];
    tb_note($sformatf("infield_late_frame: in-field frames lost %0d times (even groups) and %0d times (odd groups)",
                      drops[0], drops[NUM_GROUPS-1]));
    infield_start_lossy(drops, 64, 1000, '0);
    infield_wait_periods(16);
    read_status(status);
    if (status.infield !== 1'b1 || status.unreachable != 0)
      tb_error($sformatf("infield_late_frame: status 0x%08h during the mode", status));
    infield_stop($sformatf("after frames lost %0d times", counts[i]));
  end

  // The longest hold the link allows: a microcode copy to the last group lost
  // eight times holds its in-field frame back, which is then lost eight times
  // too. The frame still arrives before the group's first window time.
  tb_note($sformatf("infield_late_frame: microcode copies and the in-field frame of group %0d each lost eight times",
                    NUM_GROUPS - 1));
  begin
    program_t prog;
    prog.push_back(element(ORD_UP, '{R0, W1}));
    prog.push_back(element(ORD_UP, '{R1, W0}));
    prog.push_back(element(ORD_UP, '{R0}));
    foreach (drops[g]) begin
      drops[g] = (g == NUM_GROUPS - 1) ? nmb_link_pkg::RETRY_LIMIT : 0;
      link_ucode_slow[g] = (g == NUM_GROUPS - 1);
      link_ucode_losses[g] = 0;
    end
    link_fault = LINK_INFIELD_DROPS;
    env.load_program(24, prog);
    infield_start_lossy(drops, 64, 1000, '0);
    foreach (drops[g]) link_ucode_slow[g] = 0;
    infield_wait_periods(16);
    infield_stop("after a frame held behind microcode copies");
  end

  // Event frames retried as well: a stuck bit in the first word of four
  // windows of one memory of each group, the first send and the first
  // acknowledgement of every event frame lost, and bit errors on every hop
  // while the mode runs
  tb_note("infield_late_frame: in-field fails reported over a link with bit errors");
  fault_allowed = 1;
  for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
    int unsigned mem = g * COLLARS_PER_GROUP + 1;
    for (int unsigned w = 0; w < 4; w++) begin
      int unsigned addr = linear_addr(mem, 7 * w, 0);
      word_t stored = sram_registry[mem].peek(addr);
      inject(mem, stuck_at(addr, 0, !stored[0]));
      env.infield.exempt_word(mem, addr);
    end
  end
  foreach (drops[g]) drops[g] = 1;
  infield_start_lossy(drops, 64, 1000, '0);
  foreach (link_injected[hop]) link_injected[hop] = 0;
  link_rate = 8;
  link_event_halve = 1;
  foreach (link_event_seen[g]) begin
    link_event_seen[g] = 0;
    link_ack_seen[g]   = 0;
  end
  link_event_losses = 0;
  link_ack_losses = 0;
  link_fault = LINK_BIT_ERRORS;
  infield_wait_periods(40);
  link_fault = LINK_CLEAN;
  link_event_halve = 0;
  tb_note($sformatf("infield_late_frame: %0d bit errors, %0d lost event frames and %0d lost acknowledgements during the mode",
                    link_injected[0] + link_injected[1] + link_injected[2], link_event_losses,
                    link_ack_losses));
  if (link_event_losses == 0 || link_ack_losses == 0)
    tb_error("infield_late_frame: no event frame or acknowledgement was lost");
  read_status(status);
  if (status.unreachable != 0)
    tb_error($sformatf("infield_late_frame: groups 0x%02h unreachable after single bit errors",
                       status.unreachable));
  infield_stop("after fails over a link with bit errors");
  infield_events_settle();
  for (int unsigned g = 0; g < NUM_GROUPS; g++)
    if (env.infield.fails[g*COLLARS_PER_GROUP+1].size() == 0)
      tb_error($sformatf("infield_late_frame: mem %0d never failed", g * COLLARS_PER_GROUP + 1));
  clear_faults();
  env.forget_all();
  env.apb.write_ok(REG_FAULT, 32'h1);
  wait_cycles(2);
  env.infield.fault_cleared();

  // Every send to the last group lost: INFIELD completes with NOT_TESTED, the
  // other groups run their windows, and the bit stays until ABORT
  tb_note($sformatf("infield_late_frame: every in-field frame of group %0d lost", NUM_GROUPS - 1));
  env.allow_unreachable = 1;
  foreach (drops[g]) drops[g] = 0;
  drops[NUM_GROUPS-1] = nmb_link_pkg::RETRY_LIMIT + 1;
  infield_start_lossy(drops, 64, 1000, 8'(1 << (NUM_GROUPS - 1)));
  infield_wait_periods(16);
  read_status(status);
  if (status.infield !== 1'b1 || status.unreachable != 8'(1 << (NUM_GROUPS - 1)))
    tb_error($sformatf("infield_late_frame: status 0x%08h with group %0d lost, expected infield and that group unreachable",
                       status, NUM_GROUPS - 1));
  infield_stop("after a lost group");

  // The next INFIELD tries the group again
  tb_note("infield_late_frame: the next INFIELD reaches every group");
  foreach (drops[g]) drops[g] = 2;
  infield_start_lossy(drops, 64, 1000, '0);
  infield_wait_periods(16);
  read_status(status);
  if (status.unreachable != 0)
    tb_error($sformatf("infield_late_frame: unreachable 0x%02h after the group was tried again",
                       status.unreachable));
  env.allow_unreachable = 0;
  infield_end("infield_late_frame");
endtask
