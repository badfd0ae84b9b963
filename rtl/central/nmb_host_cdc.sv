// Host tck to clk crossing

module nmb_host_cdc
  import nmb_pkg::*;
(
    // TAP side
    input  logic                tck,
    input  logic                trst_n,
    input  logic                tap_reset,
    input  logic                cmd_update,
    input  logic         [63:0] cmd_shifted,
    output logic         [ 2:0] cmd_flags,
    input  logic                res_capture,
    output logic         [63:0] res_record,
    output status_word_t        status_tck,

    // Host side
    input  logic                clk,
    input  logic                rst_n,
    output logic                jtag_cmd_valid,
    output logic         [63:0] jtag_cmd,
    input  logic                jtag_cmd_take,
    input  logic                jtag_cmd_accepted,
    input  logic                jtag_cmd_overflow,
    output logic                jtag_res_want,
    input  logic                jtag_res_give,
    input  logic         [63:0] jtag_res_slot,
    input  status_word_t        status_clk,
    output logic                tap_reset_clk
);

  typedef struct packed {
    logic accepted;
    logic overflow;
  } cmd_answer_t;

  // Answers come on one line per request id
  typedef struct packed {
    logic [1:0] status_no;
    logic [1:0] status_ok;
    logic [1:0] res_no;
    logic [1:0] res_ok;
    logic [1:0] cmd_no;
    logic [1:0] cmd_ok;
  } answers_t;

  typedef struct packed {
    logic tap_reset;
    logic status_req;
    logic res_req;
    logic cmd_req;
  } requests_t;

  // Requests and answers read as high after a reset of the receiving side,
  // so that it acts only on a level it has really seen.
  localparam int unsigned SYNC_STAGES = 2;
  localparam answers_t ANSWERS_RESET = '1;
  localparam requests_t REQUESTS_RESET = '{
      tap_reset: 1'b0,
      status_req: 1'b1,
      res_req: 1'b1,
      cmd_req: 1'b1
  };

  // tck side state, each request with an id that toggles when it rises
  logic                cmd_req;
  logic                cmd_id;
  logic                res_id;
  logic                status_id;
  logic         [63:0] cmd_hold;
  logic                cmd_accepted;
  logic                cmd_pending;
  logic                cmd_superseded;
  logic                overflow_fresh;
  logic                overflow_value;
  logic                res_req;
  logic                res_wanted;
  logic                res_held;
  logic                status_req;
  logic                status_after;
  status_word_t        status_word;

  // clk side state
  cmd_answer_t         cmd_answer;
  status_word_t        status_snapshot;

  answers_t            answers;
  answers_t            answers_tck;
  requests_t           requests;
  requests_t           requests_clk;

  logic                cmd_idle;
  logic                cmd_answered;
  logic                cmd_answered_ok;
  logic                res_idle;
  logic                res_answered;
  logic                res_closing;
  logic                status_idle;
  logic                status_done;
  logic                overflow_shown;
  logic                status_request;
  logic                status_closing;
  logic                cmd_closing;

  // Synchronize both directions
  assign requests = '{
          tap_reset: tap_reset,
          status_req: status_req,
          res_req: res_req,
          cmd_req: cmd_req
      };

  nmb_sync #(
      .WIDTH      ($bits(requests_t)),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(REQUESTS_RESET)
  ) u_sync_clk (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (requests),
      .q    (requests_clk)
  );

  nmb_sync #(
      .WIDTH      ($bits(answers_t)),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(ANSWERS_RESET)
  ) u_sync_tck (
      .clk  (tck),
      .rst_n(trst_n),
      .d    (answers),
      .q    (answers_tck)
  );

  assign tap_reset_clk = requests_clk.tap_reset;

  // ---------------------------------------------------------------------------
  // Command push
  // ---------------------------------------------------------------------------

  assign cmd_idle = !cmd_req && answers_tck.cmd_ok == '0 && answers_tck.cmd_no == '0;
  assign cmd_answered = cmd_req && (answers_tck.cmd_ok[cmd_id] || answers_tck.cmd_no[cmd_id]);
  assign cmd_answered_ok = cmd_req && answers_tck.cmd_ok[cmd_id];

  // Hold the word while the request is open
  always_ff @(posedge tck) begin
    if (cmd_update && cmd_idle) begin
      cmd_hold <= cmd_shifted;
    end
  end

  // Track the latest push. A push made while the previous one is still
  // crossing is dropped and reads as not accepted, and the older outcome is
  // then no longer reported.
  always_ff @(posedge tck) begin
    if (!trst_n) begin
      cmd_req        <= 1'b0;
      cmd_id         <= 1'b0;
      cmd_accepted   <= 1'b0;
      cmd_pending    <= 1'b0;
      cmd_superseded <= 1'b0;
    end else begin
      if (cmd_answered) begin
        cmd_req        <= 1'b0;
        cmd_superseded <= 1'b0;
        if (!cmd_superseded) begin
          cmd_accepted <= cmd_answered_ok && cmd_answer.accepted;
          cmd_pending  <= 1'b0;
        end
      end

      if (cmd_update) begin
        cmd_accepted <= 1'b0;
        if (cmd_idle) begin
          cmd_req     <= 1'b1;
          cmd_id      <= !cmd_id;
          cmd_pending <= 1'b1;
        end else begin
          cmd_pending    <= 1'b0;
          cmd_superseded <= cmd_req && !cmd_answered;
        end
      end
    end
  end

  // Keep the overflow of the latest answer until a newer status arrives
  always_ff @(posedge tck) begin
    if (!trst_n) begin
      overflow_fresh <= 1'b0;
      overflow_value <= 1'b0;
    end else if (cmd_answered_ok) begin
      overflow_fresh <= 1'b1;
      overflow_value <= cmd_answer.overflow;
    end else if (tap_reset || (status_done && status_after)) begin
      overflow_fresh <= 1'b0;
    end
  end

  assign overflow_shown = overflow_fresh ? overflow_value : status_word.jtag_overflow;
  assign cmd_flags      = {cmd_pending, overflow_shown, cmd_accepted};

  // Answer a push
  nmb_host_handshake #(
      .STAGES(SYNC_STAGES)
  ) u_cmd (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_sync(requests_clk.cmd_req),
      .req_id  (cmd_id),
      .ack_ok  (answers.cmd_ok),
      .ack_no  (answers.cmd_no),
      .request (jtag_cmd_valid),
      .answer  (jtag_cmd_take),
      .closing (cmd_closing),
      .close   (cmd_closing)
  );

  assign jtag_cmd = cmd_hold;

  always_ff @(posedge clk) begin
    if (jtag_cmd_valid && jtag_cmd_take) begin
      cmd_answer.accepted <= jtag_cmd_accepted;
      cmd_answer.overflow <= jtag_cmd_overflow;
    end
  end

  // ---------------------------------------------------------------------------
  // Result fetch
  // ---------------------------------------------------------------------------

  assign res_idle = !res_req && answers_tck.res_ok == '0 && answers_tck.res_no == '0;
  assign res_answered = res_req && (answers_tck.res_ok[res_id] || answers_tck.res_no[res_id]);

  // The slot only changes while a fetch is open, and res_held is clear then,
  // so Capture-DR never samples it while it moves.
  assign res_record = res_held ? jtag_res_slot : '0;

  // Capture-DR shifts out the record taken by the previous capture and asks
  // for the next one. A capture while a fetch is still open returns EMPTY and
  // asks for nothing, because that fetch fills the slot for the next capture.
  always_ff @(posedge tck) begin
    if (!trst_n) begin
      res_req    <= 1'b0;
      res_id     <= 1'b0;
      res_wanted <= 1'b0;
      res_held   <= 1'b0;
    end else begin
      if (res_capture) begin
        res_held <= 1'b0;
        if (!res_req) begin
          res_wanted <= 1'b1;
        end
      end

      if (res_answered) begin
        res_req  <= 1'b0;
        res_held <= answers_tck.res_ok[res_id];
      end else if (res_idle && (res_wanted || res_capture)) begin
        res_req    <= 1'b1;
        res_id     <= !res_id;
        res_wanted <= 1'b0;
      end
    end
  end

  nmb_host_handshake #(
      .STAGES(SYNC_STAGES)
  ) u_res (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_sync(requests_clk.res_req),
      .req_id  (res_id),
      .ack_ok  (answers.res_ok),
      .ack_no  (answers.res_no),
      .request (jtag_res_want),
      .answer  (jtag_res_give),
      .closing (res_closing),
      .close   (res_closing)
  );

  // ---------------------------------------------------------------------------
  // Status snapshot
  // ---------------------------------------------------------------------------

  assign status_idle = !status_req && answers_tck.status_ok == '0 && answers_tck.status_no == '0;
  assign status_done = status_req && answers_tck.status_ok[status_id];

  // Refresh the snapshot continuously
  always_ff @(posedge tck) begin
    if (!trst_n) begin
      status_req   <= 1'b0;
      status_id    <= 1'b0;
      status_after <= 1'b0;
      status_word  <= '0;
    end else begin
      if (status_idle) begin
        status_req   <= 1'b1;
        status_id    <= !status_id;
        status_after <= overflow_fresh || cmd_answered_ok;
      end else if (cmd_answered_ok) begin
        status_after <= 1'b0;
      end

      if (status_req && (answers_tck.status_ok[status_id] || answers_tck.status_no[status_id])) begin
        status_req <= 1'b0;
      end
      if (status_done) begin
        status_word <= status_snapshot;
      end
    end
  end

  always_comb begin
    status_tck = status_word;
    status_tck.jtag_overflow = overflow_shown;
  end

  nmb_host_handshake #(
      .STAGES(SYNC_STAGES)
  ) u_status (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_sync(requests_clk.status_req),
      .req_id  (status_id),
      .ack_ok  (answers.status_ok),
      .ack_no  (answers.status_no),
      .request (status_request),
      .answer  (status_request),
      .closing (status_closing),
      .close   (status_closing)
  );

  always_ff @(posedge clk) begin
    if (status_request) begin
      status_snapshot <= status_clk;
    end
  end

endmodule
