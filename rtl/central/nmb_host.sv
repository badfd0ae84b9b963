// Host interface

module nmb_host
  import nmb_pkg::*;
  import nmb_cfg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic               psel,
    input  logic               penable,
    input  logic               pwrite,
    input  logic [PADDR_W-1:0] paddr,
    input  logic [       31:0] pwdata,
    input  logic [        3:0] pstrb,
    output logic [       31:0] prdata,
    output logic               pready,
    output logic               pslverr,

    // JTAG
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    // SoC signals
    output logic       irq,
    input  logic       fault,
    input  logic [3:0] fault_code,
    input  logic       repair_ready,
    input  logic       repair_error,

    nmb_cmd_if.host sched,
    nmb_reg_if.host regs
);

  // IRQ_STATUS bits
  localparam int unsigned IRQ_AVAILABLE = 0;
  localparam int unsigned IRQ_COMPLETION = 1;
  localparam int unsigned IRQ_FAULT = 2;
  localparam int unsigned IRQ_OVERFLOW = 3;
  localparam int unsigned IRQ_FULL = 4;
  localparam int unsigned IRQ_W = 5;

  localparam int unsigned CMD_COUNT_W = $clog2(CMD_DEPTH + 1);
  localparam int unsigned RES_COUNT_W = $clog2(RES_DEPTH + 1);
  localparam logic [CMD_COUNT_W-1:0] CMD_FULL = CMD_COUNT_W'(CMD_DEPTH);
  localparam logic [RES_COUNT_W-1:0] RES_FULL = RES_COUNT_W'(RES_DEPTH);

  // ABORT and STATUS with every other bit clear bypass the queue. With any
  // other bit set they are queued like any command, and the scheduler
  // completes them as INVALID.
  function automatic logic is_bypass(logic [63:0] word);
    opcode_e opcode;
    opcode = opcode_e'(cmd_opcode(word));
    return (opcode == OP_ABORT || opcode == OP_STATUS) && cmd_fields(word) == '0;
  endfunction

  // APB side
  logic         [      IRQ_W-1:0] irq_status;
  logic         [      IRQ_W-1:0] irq_enable;
  logic         [      IRQ_W-1:0] irq_clear;
  logic                           apb_cmd_write;
  logic         [           63:0] apb_cmd_word;
  logic                           apb_cmd_refused;
  logic                           res_available;
  logic         [           63:0] res_front;
  logic                           res_pop;
  logic                           res_hold;
  status_word_t                   status;

  // TAP side
  logic                           tap_reset;
  logic                           cmd_update;
  logic         [           63:0] cmd_shifted;
  logic         [            2:0] cmd_flags;
  logic                           res_capture;
  logic         [           63:0] res_record;
  status_word_t                   status_tck;

  // Crossing, clk side
  logic                           jtag_cmd_valid;
  logic         [           63:0] jtag_cmd;
  logic                           jtag_cmd_take;
  logic                           jtag_cmd_accepted;
  logic                           jtag_res_want;
  logic                           jtag_res_give;
  logic                           tap_reset_clk;

  // Command queue
  logic                           cmd_full;
  logic                           cmd_filled;
  logic                           apb_bypass;
  logic                           jtag_bypass;
  logic                           queue_push;
  logic         [           63:0] queue_word;
  logic                           queue_pop;
  logic         [           63:0] queue_head;
  logic         [CMD_COUNT_W-1:0] cmd_count;
  logic         [CMD_COUNT_W-1:0] kill_count;
  logic                           abort_now;
  logic                           status_now;
  logic                           jtag_refused;
  logic                           jtag_overflow;
  logic                           jtag_overflow_next;

  // Result FIFO and the slot that passes a record to JTAG
  logic                           res_push;
  logic                           fifo_pop;
  logic         [           63:0] fifo_head;
  logic         [RES_COUNT_W-1:0] fifo_count;
  logic                           fifo_filled;
  logic         [           63:0] slot_data;
  logic                           completion_seen;

  nmb_host_apb #(
      .IRQ_W(IRQ_W)
  ) u_apb (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .status       (status),
      .irq_status   (irq_status),
      .irq_enable   (irq_enable),
      .irq_clear    (irq_clear),
      .cmd_write    (apb_cmd_write),
      .cmd_word     (apb_cmd_word),
      .cmd_refused  (apb_cmd_refused),
      .res_available(res_available),
      .res_front    (res_front),
      .res_pop      (res_pop),
      .res_hold     (res_hold),
      .regs         (regs)
  );

  nmb_host_tap u_tap (
      .tck        (tck),
      .trst_n     (trst_n),
      .tms        (tms),
      .tdi        (tdi),
      .tdo        (tdo),
      .tdo_en     (tdo_en),
      .tap_reset  (tap_reset),
      .cmd_update (cmd_update),
      .cmd_shifted(cmd_shifted),
      .cmd_flags  (cmd_flags),
      .res_capture(res_capture),
      .res_record (res_record),
      .status_word(status_tck)
  );

  nmb_host_cdc u_cdc (
      .tck              (tck),
      .trst_n           (trst_n),
      .tap_reset        (tap_reset),
      .cmd_update       (cmd_update),
      .cmd_shifted      (cmd_shifted),
      .cmd_flags        (cmd_flags),
      .res_capture      (res_capture),
      .res_record       (res_record),
      .status_tck       (status_tck),
      .clk              (clk),
      .rst_n            (rst_n),
      .jtag_cmd_valid   (jtag_cmd_valid),
      .jtag_cmd         (jtag_cmd),
      .jtag_cmd_take    (jtag_cmd_take),
      .jtag_cmd_accepted(jtag_cmd_accepted),
      .jtag_cmd_overflow(jtag_overflow_next),
      .jtag_res_want    (jtag_res_want),
      .jtag_res_give    (jtag_res_give),
      .jtag_res_slot    (slot_data),
      .status_clk       (status),
      .tap_reset_clk    (tap_reset_clk)
  );

  // ---------------------------------------------------------------------------
  // Command queue
  // ---------------------------------------------------------------------------

  assign cmd_full = cmd_count == CMD_FULL;
  assign apb_bypass = is_bypass(apb_cmd_word);
  assign apb_cmd_refused = cmd_full && !apb_bypass;

  // Take a JTAG push in a cycle without an APB push
  assign jtag_cmd_take = jtag_cmd_valid && !apb_cmd_write;
  assign jtag_bypass = is_bypass(jtag_cmd);
  assign jtag_cmd_accepted = jtag_bypass || !cmd_full;
  assign jtag_refused = jtag_cmd_take && !jtag_cmd_accepted;
  assign jtag_overflow_next = jtag_overflow || jtag_refused;

  assign queue_push = (apb_cmd_write && !apb_bypass && !cmd_full)
                    || (jtag_cmd_take && !jtag_bypass && !cmd_full);
  assign queue_word = apb_cmd_write ? apb_cmd_word : jtag_cmd;
  assign queue_pop = sched.cmd_valid && sched.cmd_ready;

  logic [CF_OP_W-1:0] apb_opcode;
  logic [CF_OP_W-1:0] jtag_opcode;

  assign apb_opcode = cmd_opcode(apb_cmd_word);
  assign jtag_opcode = cmd_opcode(jtag_cmd);
  assign abort_now = (apb_cmd_write && apb_bypass && apb_opcode == OP_ABORT)
                   || (jtag_cmd_take && jtag_bypass && jtag_opcode == OP_ABORT);
  assign status_now = (apb_cmd_write && apb_bypass && apb_opcode == OP_STATUS)
                    || (jtag_cmd_take && jtag_bypass && jtag_opcode == OP_STATUS);

  nmb_host_fifo #(
      .WIDTH(64),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data(queue_word),
      .pop      (queue_pop),
      .head     (queue_head),
      .count    (cmd_count),
      .filled   (cmd_filled)
  );

  // Killed words are always the oldest ones, so a count marks them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_count <= '0;
    end else if (abort_now) begin
      kill_count <= cmd_count - CMD_COUNT_W'(queue_pop);
    end else if (queue_pop && kill_count != '0) begin
      kill_count <= kill_count - 1'b1;
    end
  end

  // Pulse STATUS. ABORT leaves in its push cycle, because the scheduler copies take it through
  // registers of their own, so that they act on it in the same cycle as the kill count here.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched.status_req <= 1'b0;
    end else begin
      sched.status_req <= status_now;
    end
  end

  assign sched.abort      = abort_now;
  assign sched.cmd_valid  = cmd_filled;
  assign sched.cmd        = queue_head;
  assign sched.cmd_killed = kill_count != '0;
  assign sched.cmd_level  = cmd_count;

  // Set the sticky overflow on a refused JTAG push
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jtag_overflow <= 1'b0;
    end else if (jtag_refused) begin
      jtag_overflow <= 1'b1;
    end else if (tap_reset_clk || irq_clear[IRQ_OVERFLOW]) begin
      jtag_overflow <= 1'b0;
    end
  end

  assign sched.jtag_overflow = jtag_overflow;

  // ---------------------------------------------------------------------------
  // Result FIFO
  // ---------------------------------------------------------------------------

  assign sched.res_ready     = fifo_count != RES_FULL;
  assign sched.res_level     = fifo_count;
  assign res_push            = sched.res_valid && sched.res_ready;
  assign res_available       = fifo_filled;
  assign res_front           = fifo_head;

  // Hand the head to a JTAG fetch unless APB holds it between RES_LO and
  // RES_HI. An empty FIFO answers the fetch with EMPTY.
  assign jtag_res_give       = jtag_res_want && !res_hold;
  assign fifo_pop            = res_pop || (jtag_res_give && fifo_filled);

  nmb_host_fifo #(
      .WIDTH(64),
      .DEPTH(RES_DEPTH)
  ) u_res_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (res_push),
      .push_data(sched.res),
      .pop      (fifo_pop),
      .head     (fifo_head),
      .count    (fifo_count),
      .filled   (fifo_filled)
  );

  always_ff @(posedge clk) begin
    if (jtag_res_give) begin
      slot_data <= fifo_filled ? fifo_head : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Status and interrupts
  // ---------------------------------------------------------------------------

  always_comb begin
    status               = '0;
    status.cmd_level     = cmd_count;
    status.res_level     = fifo_count;
    status.busy          = sched.status.busy;
    status.infield       = sched.status.infield;
    status.repair_ready  = repair_ready;
    status.repair_error  = repair_error;
    status.fault         = fault;
    status.fault_code    = fault_code;
    status.jtag_overflow = jtag_overflow;
    status.opcode        = sched.status.opcode;
    status.unreachable   = 8'(sched.status.unreachable);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      completion_seen <= 1'b0;
    end else if (res_push && record_kind(sched.res) == REC_COMPLETION) begin
      completion_seen <= 1'b1;
    end else if (irq_clear[IRQ_COMPLETION]) begin
      completion_seen <= 1'b0;
    end
  end

  always_comb begin
    irq_status                 = '0;
    irq_status[IRQ_AVAILABLE]  = res_available;
    irq_status[IRQ_COMPLETION] = completion_seen;
    irq_status[IRQ_FAULT]      = fault;
    irq_status[IRQ_OVERFLOW]   = jtag_overflow;
    irq_status[IRQ_FULL]       = fifo_count == RES_FULL;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status & irq_enable);
    end
  end

endmodule
