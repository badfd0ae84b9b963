// Scheduler configuration registers

module nmb_sched_regs
  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB side
    input  logic               setup,
    input  logic [PADDR_W-1:0] setup_addr,
    input  logic [       31:0] setup_data,
    input  logic               wr_valid,
    output logic               wr_error,
    input  logic               rd_valid,
    output logic [       31:0] rd_data,
    output logic               rd_error,

    // CONFIG commands
    input logic               cfg_valid,
    input logic [PADDR_W-1:0] cfg_addr,
    input logic [       31:0] cfg_data,

    input logic busy,
    input logic infield,

    // Values
    output logic   [   BUDGET_W-1:0]                 budget,
    output logic   [    PAUSE_W-1:0]                 pause,
    output logic   [ WATCHDOG_W-1:0]                 watchdog,
    output logic   [           15:0]                 fuse_prog,
    output logic   [           15:0]                 fuse_sense,
    output logic   [            7:0]                 fuse_retry,
    input  logic   [           31:0]                 fuse_status,
    output logic   [   NUM_MEMS-1:0][  WEIGHT_W-1:0] weight,
    output logic                                     weight_written,
    output instr_t [UCODE_DEPTH-1:0]                 ucode,
    output logic   [UCODE_DEPTH-1:0]                 ucode_ok,
    output logic   [UCODE_DEPTH-1:0]                 ucode_transparent,
    output logic   [UCODE_DEPTH-1:0][WORD_OPS_W-1:0] ucode_word_ops,
    output logic                                     ucode_settled,
    output logic                                     ucode_write,
    output logic   [   UCODE_AW-1:0]                 ucode_entry,

    // Safety unit
    input  logic       fault,
    input  logic [3:0] fault_code,
    output logic       fault_clear,

    // RESULT and SIG read-back
    output logic       [MEM_W-1:0] result_mem,
    input  result_t                result,
    output logic       [MEM_W-1:0] sig_mem,
    input  sig_entry_t             sig_entry
);

  localparam logic [WATCHDOG_W-1:0] WATCHDOG_RESET = WATCHDOG_W'(65535);
  localparam logic [15:0] FUSE_PROG_RESET = 16'd2665;
  localparam logic [15:0] FUSE_SENSE_RESET = 16'd54;
  localparam logic [7:0] FUSE_RETRY_RESET = 8'h33;
  localparam int unsigned WEIGHT_INDEX_W = (WEIGHT_WORDS > 1) ? $clog2(WEIGHT_WORDS) : 1;

  // Decode and check the APB transfer in its setup cycle. Only the UCODE check waits for the
  // access cycle, because a command can start in between.
  cfg_reg_e apb_target;
  logic apb_refused;
  logic apb_to_ucode;
  logic [WEIGHT_INDEX_W-1:0] apb_weight_word;
  logic [UCODE_AW-1:0] apb_ucode_entry;
  logic [31:0] apb_data;
  cfg_reg_e setup_target;
  logic setup_weight_ok;
  logic setup_watchdog_ok;

  assign setup_target = cfg_reg(setup_addr);
  assign setup_weight_ok = weights_nonzero(setup_data);
  assign setup_watchdog_ok = watchdog_allowed(setup_data[WATCHDOG_W-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_target   <= CR_NONE;
      apb_refused  <= 1'b1;
      apb_to_ucode <= 1'b0;
    end else if (setup) begin
      apb_target <= setup_target;
      apb_refused <= (setup_target == CR_NONE) || (setup_target == CR_RESULT) ||
          (setup_target == CR_FUSE_STATUS) || (setup_target == CR_SIG) ||
          ((setup_target == CR_WEIGHT) && !setup_weight_ok) ||
          ((setup_target == CR_WATCHDOG) && !setup_watchdog_ok);
      apb_to_ucode <= (setup_target == CR_UCODE);
    end
  end

  // Keep one copy of the word index for each array, to split its load
  always_ff @(posedge clk) begin
    if (setup) begin
      apb_weight_word <= setup_addr[2+:WEIGHT_INDEX_W];
      apb_ucode_entry <= setup_addr[2+:UCODE_AW];
      result_mem      <= setup_addr[2+:MEM_W];
      sig_mem         <= setup_addr[2+:MEM_W];
      apb_data        <= setup_data;
    end
  end

  // Pick the write of this cycle, CONFIG over APB
  cfg_reg_e cfg_target;
  logic apb_write;

  assign cfg_target = cfg_reg(cfg_addr);
  assign wr_error   = apb_refused || (apb_to_ucode && (busy || infield));
  assign apb_write  = wr_valid && !wr_error;

  // Index the word arrays
  logic [WEIGHT_INDEX_W-1:0] cfg_weight_word;
  logic [UCODE_AW-1:0] cfg_ucode_entry;

  assign cfg_weight_word = cfg_addr[2+:$bits(cfg_weight_word)];
  assign cfg_ucode_entry = cfg_addr[2+:UCODE_AW];

  // Write the scalar registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      budget <= BUDGET_W'(DEFAULT_BUDGET);
      pause <= PAUSE_W'(DEFAULT_PAUSE);
      watchdog <= WATCHDOG_RESET;
      fuse_prog <= FUSE_PROG_RESET;
      fuse_sense <= FUSE_SENSE_RESET;
      fuse_retry <= FUSE_RETRY_RESET;
    end else begin
      if (apb_write) begin
        unique case (apb_target)
          CR_BUDGET: budget <= apb_data[BUDGET_W-1:0];
          CR_PAUSE: pause <= apb_data[PAUSE_W-1:0];
          CR_WATCHDOG: watchdog <= apb_data[$bits(watchdog)-1:0];
          CR_FUSE_PROG: fuse_prog <= apb_data[$bits(fuse_prog)-1:0];
          CR_FUSE_SENSE: fuse_sense <= apb_data[$bits(fuse_sense)-1:0];
          CR_FUSE_RETRY: fuse_retry <= apb_data[$bits(fuse_retry)-1:0];
          default: ;
        endcase
      end
      if (cfg_valid) begin
        unique case (cfg_target)
          CR_BUDGET: budget <= cfg_data[BUDGET_W-1:0];
          CR_PAUSE: pause <= cfg_data[PAUSE_W-1:0];
          CR_WATCHDOG: watchdog <= cfg_data[$bits(watchdog)-1:0];
          CR_FUSE_PROG: fuse_prog <= cfg_data[$bits(fuse_prog)-1:0];
          CR_FUSE_SENSE: fuse_sense <= cfg_data[$bits(fuse_sense)-1:0];
          CR_FUSE_RETRY: fuse_retry <= cfg_data[$bits(fuse_retry)-1:0];
          default: ;
        endcase
      end
    end
  end

  // Write the weights
  logic apb_weight;
  logic cfg_weight;

  assign apb_weight = apb_write && (apb_target == CR_WEIGHT);
  assign cfg_weight = cfg_valid && (cfg_target == CR_WEIGHT);

  for (genvar w = 0; w < WEIGHT_WORDS; w++) begin : g_weight
    logic [7:0][WEIGHT_W-1:0] reset_word;

    for (genvar j = 0; j < 8; j++) begin : g_field
      assign reset_word[j] = GEOM[8*w+j].weight;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) weight[8*w+:8] <= reset_word;
      else if (cfg_weight && (cfg_weight_word == WEIGHT_INDEX_W'(w))) weight[8*w+:8] <= cfg_data;
      else if (apb_weight && (apb_weight_word == WEIGHT_INDEX_W'(w))) weight[8*w+:8] <= apb_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) weight_written <= 1'b0;
    else weight_written <= apb_weight || cfg_weight;
  end

  // Write the microcode shadow
  logic [UCODE_DEPTH-1:0] written;
  logic apb_ucode;
  logic cfg_ucode;

  assign apb_ucode   = apb_write && (apb_target == CR_UCODE);
  assign cfg_ucode   = cfg_valid && (cfg_target == CR_UCODE);
  assign ucode_write = apb_ucode || cfg_ucode;
  assign ucode_entry = cfg_ucode ? cfg_ucode_entry : apb_ucode_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ucode   <= '0;
      written <= '0;
    end else if (ucode_write) begin
      ucode[ucode_entry]   <= cfg_ucode ? cfg_data[INSTR_W-1:0] : apb_data[INSTR_W-1:0];
      written[ucode_entry] <= 1'b1;
    end
  end

  // Find the entries that start a complete user algorithm
  logic [UCODE_DEPTH-1:0] reach[6];
  logic [UCODE_DEPTH-1:0] chain[6];

  always_comb begin
    for (int unsigned e = 0; e < UCODE_DEPTH; e++) begin
      reach[0][e] = written[e] && ucode[e].last;
    end
    chain[0] = written;
    for (int unsigned k = 0; k < 5; k++) begin
      for (int unsigned e = 0; e < UCODE_DEPTH; e++) begin
        if (e + (1 << k) < UCODE_DEPTH) begin
          reach[k+1][e] = reach[k][e] || (chain[k][e] && reach[k][e+(1<<k)]);
          chain[k+1][e] = chain[k][e] && chain[k][e+(1<<k)];
        end else begin
          reach[k+1][e] = reach[k][e];
          chain[k+1][e] = chain[k][e];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) ucode_ok <= '0;
    else ucode_ok <= reach[5];
  end

  // Summarize each entry for a transparent run: operations, pause, last write polarity
  typedef struct packed {
    logic       ended;
    logic       clean;
    logic       wrote;
    logic       polarity;
    logic [7:0] ops;
  } span_t;

  function automatic span_t join_spans(span_t head, span_t tail);
    span_t joined;
    if (head.ended) return head;
    joined.ended = tail.ended;
    joined.clean = head.clean && tail.clean;
    joined.wrote = head.wrote || tail.wrote;
    joined.polarity = tail.wrote ? tail.polarity : head.polarity;
    joined.ops = head.ops + tail.ops;
    return joined;
  endfunction

  span_t early[4][UCODE_DEPTH];
  span_t late[3][UCODE_DEPTH];
  span_t early_q[UCODE_DEPTH];

  // Join spans of doubling length, three levels before the register and two after it
  always_comb begin
    for (int unsigned e = 0; e < UCODE_DEPTH; e++) begin
      early[0][e].ended = ucode[e].last;
      early[0][e].clean = written[e] && !ucode[e].pause;
      early[0][e].wrote = 1'b0;
      early[0][e].polarity = 1'b0;
      for (int unsigned j = 0; j < 4; j++) begin
        if (j <= 32'(ucode[e].op_count) && ucode[e].ops[j].write) begin
          early[0][e].wrote = 1'b1;
          early[0][e].polarity = ucode[e].ops[j].polarity;
        end
      end
      early[0][e].ops = 8'(ucode[e].op_count) + 8'd1;
    end
    for (int unsigned k = 0; k < 3; k++) begin
      for (int unsigned e = 0; e < UCODE_DEPTH; e++) begin
        if (e + (1 << k) < UCODE_DEPTH) early[k+1][e] = join_spans(early[k][e], early[k][e+(1<<k)]);
        else early[k+1][e] = early[k][e];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < UCODE_DEPTH; e++) early_q[e] <= '0;
    end else begin
      for (int unsigned e = 0; e < UCODE_DEPTH; e++) early_q[e] <= early[3][e];
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < UCODE_DEPTH; e++) late[0][e] = early_q[e];
    for (int unsigned k = 0; k < 2; k++) begin
      for (int unsigned e = 0; e < UCODE_DEPTH; e++) begin
        if (e + (8 << k) < UCODE_DEPTH) late[k+1][e] = join_spans(late[k][e], late[k][e+(8<<k)]);
        else late[k+1][e] = late[k][e];
      end
    end
  end

  // An algorithm runs transparently when it starts with a read, has no pause and its last
  // write restores polarity 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ucode_transparent <= '0;
      ucode_word_ops <= '0;
    end else begin
      for (int unsigned e = 0; e < UCODE_DEPTH; e++) begin
        ucode_transparent[e] <= late[2][e].ended && late[2][e].clean &&
            !ucode[e].ops[0].write && !(late[2][e].wrote && late[2][e].polarity);
        ucode_word_ops[e] <= late[2][e].ops;
      end
    end
  end

  // Hold commands back until a microcode write has passed both stages
  logic ucode_write_q;

  always_ff @(posedge clk) begin
    if (!rst_n) ucode_write_q <= 1'b0;
    else ucode_write_q <= ucode_write;
  end

  assign ucode_settled = !ucode_write && !ucode_write_q;

  // Clear the fault on a write of 1 to bit 0
  assign fault_clear = (apb_write && (apb_target == CR_FAULT) && apb_data[0]) ||
      (cfg_valid && (cfg_target == CR_FAULT) && cfg_data[0]);

  // Assemble the read-back words
  reg_fault_t  fault_word;
  reg_result_t result_word;
  reg_ucode_t  ucode_word;
  reg_sig_t    sig_word;

  always_comb begin
    fault_word = '0;
    fault_word.code = fault_code;
    fault_word.latched = fault;

    result_word = '0;
    result_word.fails = result.fails;
    result_word.overflow = result.overflow;
    result_word.outcome = result.outcome;

    ucode_word = '0;
    ucode_word.written = written[apb_ucode_entry];
    ucode_word.entry = ucode[apb_ucode_entry];

    sig_word = '0;
    sig_word.fail = sig_entry.fail;
    sig_word.alg = sig_entry.key.alg;
    sig_word.start = sig_entry.key.start;
    sig_word.bg = 9'(sig_entry.key.bg_mask);
  end

  // Read back
  logic [31:0] rd_value;

  always_comb begin
    rd_value = '0;
    unique case (apb_target)
      CR_BUDGET: rd_value = 32'(budget);
      CR_PAUSE: rd_value = 32'(pause);
      CR_WATCHDOG: rd_value = 32'(watchdog);
      CR_FUSE_PROG: rd_value = 32'(fuse_prog);
      CR_FUSE_SENSE: rd_value = 32'(fuse_sense);
      CR_FUSE_RETRY: rd_value = 32'(fuse_retry);
      CR_FAULT: rd_value = fault_word;
      CR_FUSE_STATUS: rd_value = fuse_status;
      CR_WEIGHT: rd_value = weight[8*apb_weight_word+:8];
      CR_RESULT: rd_value = result_word;
      CR_UCODE: rd_value = ucode_word;
      CR_SIG: rd_value = sig_word;
      default: rd_value = '0;
    endcase
  end

  // Hold the read word inverted, so that the flop's inverting output drives the wire to the
  // host with no gate between. That path has only a few picoseconds to spare.
  logic [31:0] rd_data_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_data_n <= '1;
      rd_error  <= 1'b0;
    end else if (rd_valid) begin
      rd_data_n <= ~rd_value;
      rd_error  <= (apb_target == CR_NONE);
    end
  end

  assign rd_data = ~rd_data_n;

endmodule
