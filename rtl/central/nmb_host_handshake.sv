// Crossing handshake, clk side

module nmb_host_handshake #(
    parameter int unsigned STAGES = 2
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       req_sync,
    input  logic       req_id,
    output logic [1:0] ack_ok,
    output logic [1:0] ack_no,
    output logic       request,
    input  logic       answer,
    output logic       closing,
    input  logic       close
);

  logic              armed;
  logic [STAGES-1:0] settled;
  logic              answered;
  logic              stale;

  // The synchronizer shows its reset value of 1 for STAGES cycles after
  // rst_n, and a request must not be answered as stale before it shows a
  // real sample, or the TAP would see an answer it never asked for.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else begin
      settled <= {settled[STAGES-2:0], 1'b1};
    end
  end

  assign answered = ack_ok != '0 || ack_no != '0;
  assign request  = req_sync && armed && !answered;
  assign closing  = !req_sync && ack_ok != '0;
  assign stale    = req_sync && settled[STAGES-1] && !armed && !answered;

  // Answer, refuse or release the request on the lines of its id. A request
  // that was already high when rst_n rose gets ack_no only, and it may be
  // one that was answered before the reset, so the TAP tells the two
  // answers apart by the id. req_id is stable whenever req_sync is high.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed  <= 1'b0;
      ack_ok <= '0;
      ack_no <= '0;
    end else begin
      if (!req_sync) begin
        armed <= 1'b1;
      end

      if (request && answer) begin
        ack_ok[req_id] <= 1'b1;
      end else if (closing && close) begin
        ack_ok <= '0;
      end

      if (stale) begin
        ack_no[req_id] <= 1'b1;
      end else if (!req_sync) begin
        ack_no <= '0;
      end
    end
  end

endmodule
