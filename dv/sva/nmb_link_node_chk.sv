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
    input logic                   evt_valid,
    input logic                   evt_ready,
    input event_t                 evt,
    input logic                   rx_ok,
    input header_t                rx_header,
    input logic                   up_busy,
    input logic      [FRAG_W-1:0] up_frag,
    input logic      [FRAG_W-1:0] up_last,
    input logic                   protocol_error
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
    stopped |-> !job_valid && !dreq_valid && !ucode_valid && !infield_valid)
  else $error("group %0d given a command while stopped", GROUP);

  a_fault_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(stopped) |-> !fault)
  else $error("group %0d fault kept over a stop", GROUP);

  a_protocol :
  assert property (@(posedge clk) disable iff (!rst_n) !protocol_error)
  else $error("group %0d frame the protocol state does not expect", GROUP);

  // The fragment sent stays inside the message buffer
  a_fragment_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_busy |-> up_frag <= up_last && int'(up_last) < FRAGMENTS)
  else $error("group %0d fragment past the end of its message", GROUP);

  // A frame for this group outside a stop is never from an old epoch
  a_old_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_ok && !stopped && !stop_next |-> rx_header.epoch == epoch)
  else $error("group %0d frame of an old epoch outlived the quiet period", GROUP);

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
    .evt_valid     (job.evt_valid),
    .evt_ready     (job.evt_ready),
    .evt           (job.evt),
    .rx_ok         (rx_ok),
    .rx_header     (rx_header),
    .up_busy       (up_busy),
    .up_frag       (up_frag),
    .up_last       (up_last),
    .protocol_error(protocol_error)
);
