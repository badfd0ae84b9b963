// Link central endpoint checks

module nmb_link_chk
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_link_pkg::*;
#(
    parameter int unsigned QUIET_CYCLES = QUIET
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 up_valid,
    input logic                                                 up_ready,
    input logic    [   GROUP_W-1:0]                             up_group,
    input logic    [    KIND_W-1:0]                             up_kind,
    input logic    [      UP_W-1:0]                             up_payload,
    input logic                                                 out_side,
    input logic                                                 kind_side,
    input logic    [NUM_GROUPS-1:0]                             rx_hold,
    input logic    [NUM_GROUPS-1:0]                             stop,
    input logic    [NUM_GROUPS-1:0]                             dn_ready,
    input logic    [NUM_GROUPS-1:0]                             dn_ready_next,
    input logic    [NUM_GROUPS-1:0]                             idle,
    input logic    [NUM_GROUPS-1:0]                             line,
    input logic    [NUM_GROUPS-1:0]                             unreachable,
    input logic    [NUM_GROUPS-1:0]                             evt_full,
    input logic    [NUM_GROUPS-1:0]                             rx_full,
    input logic    [NUM_GROUPS-1:0]                             dn_busy,
    input logic    [NUM_GROUPS-1:0]                             rack_due,
    input logic    [NUM_GROUPS-1:0][$clog2(QUIET_CYCLES+1)-1:0] quiet,
    input logic    [NUM_GROUPS-1:0]                             epoch,
    input logic    [NUM_GROUPS-1:0][ $clog2(RETRY_LIMIT+1)-1:0] dn_retries,
    input logic                                                 tx_send,
    input logic    [   GROUP_W-1:0]                             tx_group,
    input logic    [   GROUP_W-1:0]                             tx_pointer,
    input logic    [   GROUP_W-1:0]                             out_pointer,
    input logic    [   GROUP_W-1:0]                             out_next,
    input logic                                                 out_load,
    input logic                                                 rx_ok,
    input header_t                                              rx_header,
    input logic                                                 protocol_error
);

  // Up port holds a message until it is taken, unless its group is stopped
  property up_hold;
    @(posedge clk) disable iff (!rst_n)
      up_valid && !up_ready && !stop[up_group]
      |=> up_valid && $stable(
        up_group
    ) && $stable(
        up_kind
    ) && $stable(
        up_payload
    );
  endproperty
  a_up_hold :
  assert property (up_hold)
  else $error("up port dropped or changed a message");

  // No frame for a group on a raised stop line
  a_quiet_send :
  assert property (@(posedge clk) disable iff (!rst_n) tx_send |-> !line[tx_group])
  else $error("frame sent during a quiet period");

  // A protocol error follows only a frame that passed its check in its group's current epoch
  logic rx_current;

  assign rx_current = !line[rx_header.group] && (rx_header.epoch == epoch[rx_header.group]);

  a_protocol :
  assert property (@(posedge clk) disable iff (!rst_n) protocol_error |-> $past(
      rx_ok, 2
  ) && $past(
      rx_current
  ))
  else $error("protocol error without a good frame of the current epoch");

  // A testbench that writes frames of an old epoch onto the ring turns the old-epoch check off
  bit forged_frames;

  initial forged_frames = $test$plusargs("link_forged_frames");

  // Check that each ready line comes true as offered a cycle ahead
  logic [NUM_GROUPS-1:0] ready_offered;
  logic offered;

  always_ff @(posedge clk) begin
    ready_offered <= dn_ready_next;
    offered <= rst_n;
  end

  a_ready_next :
  assert property (@(posedge clk) disable iff (!rst_n) offered |-> dn_ready == ready_offered)
  else $error("ready lines %b, offered as %b a cycle before", dn_ready, ready_offered);

  // Check the copy of the side select
  a_kind_side :
  assert property (@(posedge clk) disable iff (!rst_n) kind_side == out_side)
  else $error("kind select parted from the offered side");

  // Check the copy of the buffer flags
  a_rx_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rx_hold == rx_full)
  else $error("buffer hold flags %b parted from the full flags %b", rx_hold, rx_full);

  // Group indexes that select per-group state stay inside the arrays
  a_group_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(tx_group) < NUM_GROUPS && int'(tx_pointer) < NUM_GROUPS
      && int'(out_pointer) < NUM_GROUPS && (!out_load || int'(out_next) < NUM_GROUPS)
      && (!up_valid || int'(up_group) < NUM_GROUPS))
  else $error("group index past the last group");

  // A frame outside a quiet period is never from an old epoch
  a_old_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || forged_frames)
    rx_ok && (int'(rx_header.group) < NUM_GROUPS) && !line[rx_header.group]
    |-> rx_header.epoch == epoch[rx_header.group])
  else $error("frame of an old epoch outlived the quiet period");

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    a_ready :
    assert property (@(posedge clk) disable iff (!rst_n) line[g] |-> !dn_ready[g])
    else $error("group %0d ready while stopped", g);

    a_quiet_length :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        line[g]
    ) |-> line[g] [* QUIET_CYCLES])
    else $error("group %0d quiet period cut short", g);

    // A stop merged into an earlier one finds nothing to drop, because a group on its stop line
    // takes no command and stores no frame
    a_nothing_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      line[g] |-> !dn_busy[g] && !rack_due[g] && !rx_full[g])
    else $error("group %0d holds a command or message while stopped", g);

    a_unreachable_line :
    assert property (@(posedge clk) disable iff (!rst_n) unreachable[g] |-> line[g])
    else $error("group %0d unreachable without its stop line", g);

    a_idle_masked :
    assert property (@(posedge clk) disable iff (!rst_n) quiet[g] != '0 |-> !idle[g])
    else $error("group %0d idle shown during its quiet period", g);

    a_retries :
    assert property (@(posedge clk) disable iff (!rst_n) int'(dn_retries[g]) <= RETRY_LIMIT)
    else $error("group %0d retried too often", g);

    // A stored event reaches the up port within one free cycle per group
    int unsigned event_wait;

    always_ff @(posedge clk) begin
      if (!rst_n || !evt_full[g]) event_wait <= 0;
      else if (!up_valid || up_ready) event_wait <= event_wait + 1;
    end

    a_event_wait :
    assert property (@(posedge clk) disable iff (!rst_n) event_wait <= NUM_GROUPS)
    else $error("group %0d event held back from a free up port", g);

    c_event_held :
    cover property (@(posedge clk) disable iff (!rst_n) evt_full[g] && up_valid && !up_ready);

    c_event_beside_message :
    cover property (@(posedge clk) disable iff (!rst_n) evt_full[g] && rx_full[g]);

    c_merge :
    cover property (@(posedge clk) disable iff (!rst_n) line[g] && stop[g] && !unreachable[g]);
  end

endmodule

bind nmb_link_central nmb_link_chk #(
    .QUIET_CYCLES(QUIET_CYCLES)
) u_link_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .up_valid      (ring.up_valid),
    .up_ready      (ring.up_ready),
    .up_group      (ring.up_group),
    .up_kind       (ring.up_kind),
    .up_payload    (ring.up_payload),
    .out_side      (out_side),
    .kind_side     (kind_side),
    .rx_hold       (rx_hold),
    .stop          (ring.stop),
    .dn_ready      (ring.dn_ready),
    .dn_ready_next (ring.dn_ready_next),
    .idle          (ring.idle),
    .line          (line),
    .unreachable   (unreachable),
    .evt_full      (evt_full),
    .rx_full       (rx_full),
    .dn_busy       (dn_busy),
    .rack_due      (rack_due),
    .quiet         (quiet),
    .epoch         (epoch),
    .dn_retries    (dn_retries),
    .tx_send       (tx_send),
    .tx_group      (tx_group),
    .tx_pointer    (tx_pointer),
    .out_pointer   (out_pointer),
    .out_next      (out_next),
    .out_load      (out_load),
    .rx_ok         (rx_ok),
    .rx_header     (rx_header),
    .protocol_error(protocol_error)
);
