// Result record writer

module nmb_sched_records
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // STATUS requests and the word they report
    input logic         status_req,
    input status_word_t status_word,

    // Records of the running command
    input  logic        rec_valid,
    input  logic [63:0] rec,
    output logic        rec_ready,

    // EVENT records, written only when nothing else is
    input  logic        evt_rec_valid,
    input  logic [63:0] evt_rec,
    output logic        evt_rec_ready,

    // Result FIFO
    output logic        res_valid,
    output logic [63:0] res,
    input  logic        res_ready
);

  logic [PENDING_W-1:0] status_pending;
  logic [PENDING_W-1:0] status_waiting;
  logic status_seen;
  logic status_full;
  logic status_held;
  logic status_due;
  logic out_free;
  logic status_load;
  rec_completion_t status_record;
  pay_status_t status_payload;

  // Register the request where it enters, and count the registered request as pending in the
  // same cycle, so that a STATUS record is written as early as it would be with no register
  always_ff @(posedge clk) begin
    if (!rst_n) status_seen <= 1'b0;
    else status_seen <= status_req;
  end

  assign status_held = status_seen && !status_full;
  assign status_pending = status_waiting + PENDING_W'(status_held);
  assign status_due = (status_waiting != '0) || status_held;

  assign out_free = !res_valid || res_ready;
  assign status_load = out_free && status_due;
  assign rec_ready = out_free && !status_due;
  // Take an event only while the FIFO has room, so that it keeps merging repeats while full
  assign evt_rec_ready = res_ready && !status_due && !rec_valid;

  always_comb begin
    status_payload = '0;
    status_payload.status = status_word;
    status_record = '0;
    status_record.kind = REC_COMPLETION;
    status_record.opcode = OP_STATUS;
    status_record.code = RC_OK;
    status_record.payload = status_payload;
  end

  // Count STATUS requests not yet written, dropping a request that finds a full count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_waiting <= '0;
      status_full <= 1'b0;
    end else begin
      status_waiting <= status_pending - PENDING_W'(status_load);
      status_full <= (status_pending == '1);
    end
  end

  // Hold one record until the FIFO takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
      res <= '0;
    end else if (status_load) begin
      res_valid <= 1'b1;
      res <= status_record;
    end else if (rec_valid && rec_ready) begin
      res_valid <= 1'b1;
      res <= rec;
    end else if (evt_rec_valid && evt_rec_ready) begin
      res_valid <= 1'b1;
      res <= evt_rec;
    end else if (res_ready) begin
      res_valid <= 1'b0;
    end
  end

endmodule
