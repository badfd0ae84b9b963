// JTAG TAP and data registers

module nmb_host_tap
  import nmb_pkg::*;
(
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    output logic                tap_reset,
    output logic                cmd_update,
    output logic         [63:0] cmd_shifted,
    input  logic         [ 2:0] cmd_flags,
    output logic                res_capture,
    input  logic         [63:0] res_record,
    input  status_word_t        status_word
);

  typedef enum logic [3:0] {
    TEST_LOGIC_RESET,
    RUN_TEST_IDLE,
    SELECT_DR,
    CAPTURE_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPDATE_DR,
    SELECT_IR,
    CAPTURE_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPDATE_IR
  } tap_state_e;

  localparam logic [IR_W-1:0] IR_CAPTURE = 4'b0101;

  tap_state_e            state;
  tap_state_e            state_next;
  logic       [IR_W-1:0] ir;
  logic       [IR_W-1:0] ir_shift;
  logic       [    63:0] dr_shift;
  logic       [    63:0] dr_next;

  // Step the controller
  always_comb begin
    case (state)
      TEST_LOGIC_RESET: state_next = tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    state_next = tms ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_DR:        state_next = tms ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR:       state_next = tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         state_next = tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         state_next = tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         state_next = tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         state_next = tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        state_next = tms ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_IR:        state_next = tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       state_next = tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         state_next = tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         state_next = tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         state_next = tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         state_next = tms ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR:        state_next = tms ? SELECT_DR : RUN_TEST_IDLE;
      default:          state_next = TEST_LOGIC_RESET;
    endcase
  end

  // tap_reset is a flop of its own because it crosses into clk
  always_ff @(posedge tck) begin
    if (!trst_n) begin
      state     <= TEST_LOGIC_RESET;
      tap_reset <= 1'b1;
    end else begin
      state     <= state_next;
      tap_reset <= state_next == TEST_LOGIC_RESET;
    end
  end

  // Capture, shift and update the instruction
  always_ff @(posedge tck) begin
    if (!trst_n) begin
      ir <= IR_IDCODE;
    end else if (state == TEST_LOGIC_RESET) begin
      ir <= IR_IDCODE;
    end else if (state == UPDATE_IR) begin
      ir <= ir_shift;
    end
  end

  always_ff @(posedge tck) begin
    if (state == CAPTURE_IR) begin
      ir_shift <= IR_CAPTURE;
    end else if (state == SHIFT_IR) begin
      ir_shift <= {tdi, ir_shift[IR_W-1:1]};
    end
  end

  // Shift in at the top of the selected register
  always_comb begin
    dr_next = {tdi, dr_shift[63:1]};
    case (ir)
      IR_IDCODE: dr_next[31] = tdi;
      IR_CMD, IR_RESULT, IR_STATUS: ;
      default: dr_next[0] = tdi;
    endcase
  end

  // Capture and shift the data registers
  always_ff @(posedge tck) begin
    if (state == CAPTURE_DR) begin
      case (ir)
        IR_IDCODE: dr_shift <= {32'd0, IDCODE_VALUE};
        IR_CMD:    dr_shift <= {61'd0, cmd_flags};
        IR_RESULT: dr_shift <= res_record;
        IR_STATUS: dr_shift <= {32'd0, status_word};
        default:   dr_shift <= '0;
      endcase
    end else if (state == SHIFT_DR) begin
      dr_shift <= dr_next;
    end
  end

  assign cmd_update  = state == UPDATE_DR && ir == IR_CMD;
  assign cmd_shifted = dr_shift;
  assign res_capture = state == CAPTURE_DR && ir == IR_RESULT;

  // Drive tdo on the falling edge
  always_ff @(negedge tck) begin
    if (!trst_n) begin
      tdo_en <= 1'b0;
    end else begin
      tdo_en <= state == SHIFT_IR || state == SHIFT_DR;
    end
  end

  always_ff @(negedge tck) begin
    tdo <= (state == SHIFT_IR) ? ir_shift[0] : dr_shift[0];
  end

endmodule
