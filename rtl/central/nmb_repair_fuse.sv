// eFuse port sequencer

module nmb_repair_fuse
  import nmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Timing, held for the whole operation
    input logic [15:0] prog_time,
    input logic [15:0] sense_time,
    input logic [ 3:0] pulse_limit,

    // Word read and bit program requests
    input  logic               read_req,
    input  logic               prog_req,
    input  logic [FUSE_AW-1:0] req_addr,
    input  logic [        3:0] req_bit,
    input  logic               abort,
    output logic               done,
    output logic               failed,
    output logic [FUSE_DW-1:0] rdata,

    // Fuse array
    output logic [FUSE_AW-1:0] fuse_addr,
    output logic [        3:0] fuse_bit,
    output logic               fuse_prog,
    output logic               fuse_sense,
    input  logic [FUSE_DW-1:0] fuse_rdata
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_PULSE,
    ST_SENSE,
    ST_CHECK,
    ST_GAP
  } state_e;

  localparam int unsigned TRIES_W = $clog2(FUSE_READ_TRIES + 1);

  state_e state_q;
  logic programming_q;
  logic second_read_q;
  logic [15:0] count_q;
  logic [3:0] pulses_q;
  logic [TRIES_W-1:0] pairs_q;
  logic [FUSE_DW-1:0] first_q;
  logic [FUSE_DW-1:0] sensed_q;
  logic [15:0] prog_cycles;
  logic [15:0] sense_cycles;
  logic [3:0] pulse_cap;
  logic finish;
  logic finish_failed;

  // Treat zero timing and limits as one
  assign prog_cycles  = (prog_time == '0) ? 16'd1 : prog_time;
  assign sense_cycles = (sense_time == '0) ? 16'd1 : sense_time;
  assign pulse_cap    = (pulse_limit == '0) ? 4'd1 : pulse_limit;

  // Decide the outcome of a finished sense
  always_comb begin
    finish = 1'b0;
    finish_failed = 1'b0;
    if (state_q == ST_CHECK) begin
      if (programming_q) begin
        if (sensed_q[fuse_bit]) begin
          finish = 1'b1;
        end else if (pulses_q >= pulse_cap || abort) begin
          finish = 1'b1;
          finish_failed = 1'b1;
        end
      end else if (second_read_q) begin
        if (sensed_q == first_q) begin
          finish = 1'b1;
        end else if (pairs_q == TRIES_W'(FUSE_READ_TRIES - 1)) begin
          finish = 1'b1;
          finish_failed = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      programming_q <= 1'b0;
      second_read_q <= 1'b0;
      count_q       <= '0;
      pulses_q      <= '0;
      pairs_q       <= '0;
      fuse_addr     <= '0;
      fuse_bit      <= '0;
      fuse_prog     <= 1'b0;
      fuse_sense    <= 1'b0;
      done          <= 1'b0;
      failed        <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (read_req || prog_req) begin
            programming_q <= prog_req;
            second_read_q <= 1'b0;
            pulses_q      <= '0;
            pairs_q       <= '0;
            fuse_addr     <= req_addr;
            fuse_bit      <= prog_req ? req_bit : 4'd0;
            state_q       <= ST_SETUP;
          end
        end

        // Address settles one cycle ahead of either pulse
        ST_SETUP: begin
          if (programming_q && !second_read_q) begin
            fuse_prog <= 1'b1;
            count_q   <= prog_cycles;
            pulses_q  <= pulses_q + 4'd1;
            state_q   <= ST_PULSE;
          end else begin
            fuse_sense <= 1'b1;
            count_q    <= sense_cycles;
            state_q    <= ST_SENSE;
          end
        end

        ST_PULSE: begin
          count_q <= count_q - 16'd1;
          if (count_q == 16'd1) begin
            fuse_prog     <= 1'b0;
            second_read_q <= 1'b1;
            state_q       <= ST_SETUP;
          end
        end

        ST_SENSE: begin
          count_q <= count_q - 16'd1;
          if (count_q == 16'd1) begin
            fuse_sense <= 1'b0;
            state_q    <= ST_CHECK;
          end
        end

        ST_CHECK: begin
          if (finish) begin
            done    <= 1'b1;
            failed  <= finish_failed;
            state_q <= ST_GAP;
          end else if (programming_q) begin
            second_read_q <= 1'b0;
            state_q       <= ST_SETUP;
          end else begin
            second_read_q <= !second_read_q;
            if (second_read_q) begin
              pairs_q <= pairs_q + TRIES_W'(1);
            end
            state_q <= ST_SETUP;
          end
        end

        ST_GAP: begin
          state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Capture the sensed word in the last cycle of the sense pulse
  always_ff @(posedge clk) begin
    if (state_q == ST_SENSE && count_q == 16'd1) begin
      sensed_q <= fuse_rdata;
    end
    if (state_q == ST_CHECK && !programming_q && !second_read_q) begin
      first_q <= sensed_q;
    end
  end

  assign rdata = sensed_q;

endmodule
