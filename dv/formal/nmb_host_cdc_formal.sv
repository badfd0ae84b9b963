// JTAG push crossing proof harness

// Read with the Yosys Verilog front end, because only it drives a (* gclk *)
// register from the proof's own step, which the two clocks are built from.
module nmb_host_cdc_formal (
    input wire        tck_step,
    input wire        trst_n_next,
    input wire        tap_reset_next,
    input wire        cmd_update_next,
    input wire [63:0] cmd_shifted_next,
    input wire        res_capture_next,
    input wire        rst_n_next,
    input wire        take_late,
    input wire        accepted_next,
    input wire        overflow_next,
    input wire        res_give_next,
    input wire [63:0] res_slot_next,
    input wire [31:0] status_next
);

  localparam TCK_HALF_MIN = 8;
  localparam RESET_CYCLES = 2;

  (* gclk *) reg global_clock;

  reg        clk = 1'b0;
  reg        tck = 1'b0;
  reg [ 3:0] tck_wait = 4'd0;
  reg [ 1:0] power_up = 2'd0;
  reg [ 1:0] reset_cycles = 2'd0;

  reg        trst_n;
  reg        tap_reset;
  reg        cmd_update;
  reg [63:0] cmd_shifted;
  reg        res_capture;
  reg        rst_n = 1'b0;
  reg        take_due;
  reg        accepted;
  reg        overflow;
  reg        res_give;
  reg [63:0] res_slot;
  reg [31:0] status_clk;

  wire        jtag_cmd_take;
  wire [ 2:0] cmd_flags;
  wire [63:0] res_record;
  wire [31:0] status_tck;
  wire        jtag_cmd_valid;
  wire [63:0] jtag_cmd;
  wire        jtag_res_want;
  wire        tap_reset_clk;

  reg         watch_done = 1'b0;
  reg  [63:0] watch_word;
  reg         watch_in_reset = 1'b0;
  reg         reset_after_update = 1'b0;
  reg         marker_taken = 1'b0;
  reg         watch_raised = 1'b0;
  reg         reset_after_raise = 1'b0;
  wire        marker_take;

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
      .jtag_cmd_accepted(accepted),
      .jtag_cmd_overflow(overflow),
      .jtag_res_want    (jtag_res_want),
      .jtag_res_give    (res_give),
      .jtag_res_slot    (res_slot),
      .status_clk       (status_clk),
      .tap_reset_clk    (tap_reset_clk)
  );

  // Toggle clk at every step, and tck at most every eighth clk cycle or not
  // at all, so that the crossing's clock ratio holds and tck may stop
  always @(posedge global_clock) begin
    clk <= !clk;
    if (tck_step && tck_wait >= TCK_HALF_MIN - 1) begin
      tck      <= !tck;
      tck_wait <= 4'd0;
    end else if (tck_wait < TCK_HALF_MIN - 1) begin
      tck_wait <= tck_wait + 4'd1;
    end
  end

  // Drive the TAP outputs from tck. The crossing's own tck flops keep their
  // power-up values until trst_n or the TAP resets them.
  always @(posedge tck) begin
    trst_n      <= trst_n_next;
    tap_reset   <= tap_reset_next || !trst_n_next;
    cmd_update  <= cmd_update_next && trst_n_next && !tap_reset_next;
    cmd_shifted <= cmd_shifted_next;
    res_capture <= res_capture_next && trst_n_next && !tap_reset_next;
  end

  // Drive the host side from clk, in reset for the first cycles, and hold
  // every later reset for at least two cycles
  always @(posedge clk) begin
    if (power_up < RESET_CYCLES) begin
      power_up <= power_up + 2'd1;
    end
    if (rst_n) begin
      reset_cycles <= 2'd0;
    end else if (reset_cycles < RESET_CYCLES) begin
      reset_cycles <= reset_cycles + 2'd1;
    end
    rst_n      <= power_up >= RESET_CYCLES && rst_n_next && (rst_n || reset_cycles >= RESET_CYCLES - 1);
    accepted   <= accepted_next;
    overflow   <= overflow_next;
    res_give   <= res_give_next;
    res_slot   <= res_slot_next;
    status_clk <= status_next;
    take_due   <= jtag_cmd_valid && !jtag_cmd_take;
  end

  // Take at once, or one cycle late as when APB pushes in the same cycle
  assign jtag_cmd_take = jtag_cmd_valid && (!take_late || take_due);

  // Watch one Update-DR of the solver's choice, the only word with bit 63 set
  always @(posedge tck) begin
    if (cmd_update && cmd_shifted[63]) begin
      watch_done <= 1'b1;
      watch_word <= cmd_shifted;
      watch_in_reset <= !rst_n;
    end
    if (watch_done) begin
      watch_raised <= 1'b1;
    end
  end

  always @(posedge global_clock) begin
    assume (!watch_done || !cmd_shifted_next[63]);
  end

  assign marker_take = rst_n && jtag_cmd_take && jtag_cmd[63];

  // Note its push, and any clk reset once its request is up, which is one
  // tck edge after Update-DR at the latest
  always @(posedge clk) begin
    if (marker_take) begin
      marker_taken <= 1'b1;
    end
    if (!rst_n && watch_raised) begin
      reset_after_raise <= 1'b1;
    end
    if (!rst_n && watch_done) begin
      reset_after_update <= 1'b1;
    end
  end

  // Push only the written word, at most once, never one written in reset
  // and never across a clk reset once its request is up
  always @(posedge clk) begin
    if (marker_take) begin
      assert (watch_done && jtag_cmd == watch_word);
      assert (!marker_taken);
      assert (!watch_in_reset);
      assert (!reset_after_raise);
    end
  end

  // Reach a push, a refusal after a reset, and a push over a reset that
  // started between Update-DR and the next tck edge
  always @(posedge clk) begin
    cover (marker_take && reset_after_update);
    cover (marker_take && power_up == RESET_CYCLES);
    cover (reset_after_raise && rst_n && tck_wait == 4'd0 && !jtag_cmd_valid && !marker_taken);
  end

endmodule
