// SIGNATURE writes and signature fetches

module nmb_sched_sig
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Command: a chunk write, or the fetch of a DIAG
    input  logic                         start,
    input  logic                         fetch,
    input  logic   [        GROUP_W-1:0] group,
    input  logic   [       COLLAR_W-1:0] collar,
    input  logic   [SIG_CHUNK_IDX_W-1:0] chunk,
    input  logic   [    SIG_CHUNK_W-1:0] data,
    input  logic                         unreachable,
    input  logic                         lost,
    input  logic                         abort,
    output logic                         done,
    output rcode_e                       done_code,
    output logic                         streamed,
    output logic                         matched,

    // SIGNATURE records
    output logic        rec_valid,
    output logic [63:0] rec,
    input  logic        rec_ready,

    // Messages through the ring side
    output logic                      msg_valid,
    output logic     [   GROUP_W-1:0] msg_group,
    output dn_kind_e                  msg_kind,
    output logic     [      DN_W-1:0] msg_payload,
    input  logic                      msg_ready,
    input  logic                      msg_taken,
    input  logic     [NUM_GROUPS-1:0] link_ready,
    input  logic     [NUM_GROUPS-1:0] ucode_pending,
    input  logic     [NUM_GROUPS-1:0] dn_ready,

    // Answers to the fetches. Each answers the one fetch outstanding, so its chunk index is
    // not needed.
    input logic                   srsp_valid,
    input logic     [GROUP_W-1:0] srsp_group,
    // verilator lint_off UNUSEDSIGNAL
    input sig_rsp_t               srsp
    // verilator lint_on UNUSEDSIGNAL
);

  typedef enum logic [2:0] {
    S_IDLE,
    S_SEND,
    S_QUEUED,
    S_ACK,
    S_ANSWER,
    S_RECORD
  } state_e;

  localparam int unsigned CHUNK_SLOTS = 1 << SIG_CHUNK_IDX_W;

  state_e state;
  logic fetch_q;
  logic [SIG_CHUNK_IDX_W-1:0] chunk_q;
  logic [SIG_CHUNK_W-1:0] data_q;
  logic answer_matched;

  // Offer the frame only while the group's registered ready line is high and it has no
  // microcode copy left to send. A copy that waits for its group therefore always leaves
  // ahead of a chunk write to that group, so a key written after a microcode write is never
  // cleared by that write's copy.
  assign msg_valid = (state == S_SEND) && !abort && !lost && link_ready[group] &&
      !ucode_pending[group];
  assign msg_group = group;
  assign msg_kind = fetch_q ? DN_SIG_FETCH : DN_SIGNATURE;

  sig_wr_t  write_message;
  sig_req_t fetch_message;

  always_comb begin
    write_message = '0;
    write_message.collar = collar;
    write_message.chunk = chunk_q;
    write_message.data = data_q;
    fetch_message = '0;
    fetch_message.collar = collar;
    fetch_message.chunk = chunk_q;
  end

  assign msg_payload = fetch_q ? DN_W'(fetch_message) : DN_W'(write_message);

  // Build the record of one chunk, with the bits above the widest word cleared
  logic [CHUNK_SLOTS-1:0][SIG_CHUNK_W-1:0] chunk_keep;
  rec_map_t sig_rec;

  for (genvar c = 0; c < CHUNK_SLOTS; c++) begin : g_chunk_keep
    assign chunk_keep[c] = ~sig_chunk_over(c);
  end

  always_comb begin
    sig_rec = '0;
    sig_rec.kind = REC_SIGNATURE;
    sig_rec.mem = REC_MEM_W'({group, collar});
    sig_rec.chunk = 2'(chunk_q);
    sig_rec.map = data_q & chunk_keep[chunk_q];
  end

  assign rec_valid = (state == S_RECORD) && !abort;
  assign rec = sig_rec;

  // Sequence the write or the fetch. The link holds the group's ready line low from the
  // transfer of a frame until the group acknowledges it.
  logic answer;

  assign answer = srsp_valid && (srsp_group == group);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      fetch_q <= 1'b0;
      chunk_q <= '0;
      data_q <= '0;
      answer_matched <= 1'b0;
      done <= 1'b0;
      done_code <= RC_OK;
      streamed <= 1'b0;
      matched <= 1'b0;
    end else begin
      done <= 1'b0;
      if (abort) begin
        state <= S_IDLE;
      end else if (start) begin
        fetch_q  <= fetch;
        chunk_q  <= fetch ? '0 : chunk;
        data_q   <= data;
        streamed <= 1'b0;
        matched  <= 1'b0;
        if (lost || (!fetch && unreachable)) begin
          done <= 1'b1;
          done_code <= RC_NOT_TESTED;
        end else begin
          state <= S_SEND;
        end
      end else if (state != S_IDLE && lost) begin
        state <= S_IDLE;
        done <= 1'b1;
        done_code <= RC_NOT_TESTED;
      end else begin
        unique case (state)
          S_SEND: begin
            if (msg_valid && msg_ready) state <= fetch_q ? S_ANSWER : S_QUEUED;
          end

          S_QUEUED: begin
            if (msg_taken) state <= S_ACK;
          end

          S_ACK: begin
            if (dn_ready[group]) begin
              state <= S_IDLE;
              done <= 1'b1;
              done_code <= RC_OK;
            end
          end

          S_ANSWER: begin
            if (answer) begin
              data_q <= srsp.data;
              answer_matched <= srsp.matched;
              if (srsp.valid) begin
                state <= S_RECORD;
              end else begin
                state <= S_IDLE;
                done <= 1'b1;
                done_code <= RC_OK;
              end
            end
          end

          S_RECORD: begin
            if (rec_ready) begin
              streamed <= 1'b1;
              if (chunk_q == '0) matched <= answer_matched;
              chunk_q <= chunk_q + 1'b1;
              if (chunk_q == SIG_CHUNK_IDX_W'(SIG_CHUNKS - 1)) begin
                state <= S_IDLE;
                done <= 1'b1;
                done_code <= RC_OK;
              end else begin
                state <= S_SEND;
              end
            end
          end

          default: state <= S_IDLE;
        endcase
      end
    end
  end

endmodule
