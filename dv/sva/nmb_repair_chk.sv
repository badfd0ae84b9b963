// Repair unit checker

module nmb_repair_chk
  import nmb_cfg::*;
  import nmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Scheduler port
    input logic rd_valid,
    input logic rd_ready,
    input logic rd_data_valid,
    input logic wr_ready,
    input logic op_valid,
    input logic op_ready,
    input logic done,
    input logic ready,

    // Chain
    input logic chain_capture,
    input logic chain_shift,
    input logic chain_update,

    // Fuse port
    input logic [FUSE_AW-1:0] fuse_addr,
    input logic [        3:0] fuse_bit,
    input logic               fuse_prog,
    input logic               fuse_sense,
    input logic [       15:0] prog_time_q,
    input logic [       15:0] sense_time_q,

    // Chain prefetch
    input logic item_end,
    input logic next_is_pad,
    input logic buffer_valid_q,
    input logic [$clog2(NUM_GROUPS * (COLLARS_PER_GROUP + 1) + 1)-1:0] items_left_q
);

  logic op_running_q;
  logic captured_q;
  int unsigned prog_length_q;
  int unsigned sense_length_q;

  // Track the operation and the capture that an update must follow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_running_q   <= 1'b0;
      captured_q     <= 1'b0;
      prog_length_q  <= 0;
      sense_length_q <= 0;
    end else begin
      if (op_valid && op_ready) op_running_q <= 1'b1;
      else if (done) op_running_q <= 1'b0;
      if (chain_capture) captured_q <= 1'b1;
      else if (chain_update) captured_q <= 1'b0;
      prog_length_q  <= fuse_prog ? prog_length_q + 1 : 0;
      sense_length_q <= fuse_sense ? sense_length_q + 1 : 0;
    end
  end

  // Image port handshakes
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_ready |-> ##2 rd_data_valid);
  a_read_data_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid |-> $past(
      rd_valid && rd_ready, 2
  ));
  a_port_closed_in_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_running_q && !done |-> !rd_ready && !wr_ready && !op_ready);
  a_done_in_op :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> op_running_q);
  a_done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  a_closed_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ready |-> !rd_ready && !wr_ready && !op_ready);

  // Chain sequencing
  a_one_chain_command :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {chain_capture, chain_shift, chain_update}
  ));
  a_update_after_capture :
  assert property (@(posedge clk) disable iff (!rst_n) chain_update |-> captured_q);
  a_segment_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_end && !next_is_pad && items_left_q != 1 |-> buffer_valid_q);

  // Fuse port
  a_prog_sense_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(fuse_prog && fuse_sense));
  a_prog_stable :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_prog && $past(
      fuse_prog
  ) |-> $stable(
      fuse_addr
  ) && $stable(
      fuse_bit
  ));
  a_sense_stable :
  assert property (@(posedge clk) disable iff (!rst_n) fuse_sense && $past(
      fuse_sense
  ) |-> $stable(
      fuse_addr
  ));
  a_prog_length :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      fuse_prog
  ) |-> prog_length_q == ((prog_time_q == 0) ? 1 : 32'(prog_time_q)));
  a_sense_length :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      fuse_sense
  ) |-> sense_length_q == ((sense_time_q == 0) ? 1 : 32'(sense_time_q)));
  a_gap_after_prog :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      fuse_prog
  ) |-> !fuse_prog && !fuse_sense);

endmodule

bind nmb_repair nmb_repair_chk u_repair_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .rd_valid      (repair.rd_valid),
    .rd_ready      (repair.rd_ready),
    .rd_data_valid (repair.rd_data_valid),
    .wr_ready      (repair.wr_ready),
    .op_valid      (repair.op_valid),
    .op_ready      (repair.op_ready),
    .done          (repair.done),
    .ready         (repair.ready),
    .chain_capture (chain_capture),
    .chain_shift   (chain_shift),
    .chain_update  (chain_update),
    .fuse_addr     (fuse_addr),
    .fuse_bit      (fuse_bit),
    .fuse_prog     (fuse_prog),
    .fuse_sense    (fuse_sense),
    .prog_time_q   (prog_time_q),
    .sense_time_q  (sense_time_q),
    .item_end      (u_chain.item_end),
    .next_is_pad   (u_chain.next_is_pad),
    .buffer_valid_q(u_chain.buffer_valid_q),
    .items_left_q  (u_chain.items_left_q)
);
