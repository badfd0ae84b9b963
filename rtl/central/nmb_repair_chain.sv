// Repair chain controller

module nmb_repair_chain
  import nmb_pkg::*;
  import nmb_cfg::*;
#(
    // Register stages between these command outputs and the collars
    parameter int unsigned CTRL_STAGES = 1
) (
    input logic clk,
    input logic rst_n,

    // Sequence control
    input  logic [         1:0] mode,
    input  logic [NUM_MEMS-1:0] hold,
    input  logic                start,
    input  logic                abort,
    output logic                done,
    output logic                chain_error,
    output logic                aborted,

    // Image RAM, read data one cycle after the read
    output logic               rd_en,
    output logic   [MEM_W-1:0] rd_mem,
    input  image_t             rd_data,
    output logic               wr_en,
    output logic   [MEM_W-1:0] wr_mem,
    output image_t             wr_data,

    // Chain
    output logic chain_capture,
    output logic chain_shift,
    output logic chain_update,
    output logic chain_out,
    input  logic chain_in
);

  // Modes: own repair back except where taken, every collar takes its
  // allocation, or a read-only round that rebuilds the image
  localparam logic [1:0] MODE_SELECTED = 2'd0;
  localparam logic [1:0] MODE_ALL = 2'd1;
  localparam logic [1:0] MODE_REBUILD = 2'd2;

  // One data flop per group stage lengthens the chain
  localparam int unsigned CHAIN_LENGTH = NUM_MEMS * REPAIR_W + NUM_GROUPS;
  localparam int unsigned ITEMS = NUM_GROUPS * (COLLARS_PER_GROUP + 1);
  localparam int unsigned COUNT_W = $clog2(CHAIN_LENGTH + 2);
  localparam int unsigned ITEM_W = $clog2(ITEMS + 1);
  localparam int unsigned SEG_BIT_W = $clog2(REPAIR_W);
  localparam int unsigned DRAIN = CTRL_STAGES + 3;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_CAPTURE,
    ST_PREFETCH,
    ST_SHIFT,
    ST_DRAIN,
    ST_UPDATE,
    ST_FLAGS,
    ST_DONE
  } state_e;

  // Helpers take whole entries and read some of their fields
  // verilator lint_off UNUSEDSIGNAL

  // Expected segment: the collar's register as the image's chain flags give it
  function automatic repair_t chain_seg(image_t entry);
    repair_t seg;
    for (int s = 0; s < SPARE_ROWS; s++) begin
      seg.rows[s].used = entry.rows[s].state.chain_used;
      seg.rows[s].defective = entry.rows[s].state.chain_defective;
      seg.rows[s].row = (seg.rows[s].used || seg.rows[s].defective) ? entry.rows[s].row : '0;
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      seg.cols[s].used = entry.cols[s].state.chain_used;
      seg.cols[s].defective = entry.cols[s].state.chain_defective;
      seg.cols[s].bit_index =
          (seg.cols[s].used || seg.cols[s].defective) ? entry.cols[s].bit_index : '0;
    end
    return seg;
  endfunction

  // Allocated segment: the image's allocation
  function automatic repair_t alloc_seg(image_t entry);
    repair_t seg;
    for (int s = 0; s < SPARE_ROWS; s++) begin
      seg.rows[s].used = entry.rows[s].state.used;
      seg.rows[s].defective = entry.rows[s].state.defective;
      seg.rows[s].row = (seg.rows[s].used || seg.rows[s].defective) ? entry.rows[s].row : '0;
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      seg.cols[s].used = entry.cols[s].state.used;
      seg.cols[s].defective = entry.cols[s].state.defective;
      seg.cols[s].bit_index =
          (seg.cols[s].used || seg.cols[s].defective) ? entry.cols[s].bit_index : '0;
    end
    return seg;
  endfunction

  // A held memory keeps its own repair in a shift of selected memories
  function automatic logic takes(image_t entry, logic [1:0] how, logic held);
    return (how == MODE_ALL) || (entry.analysed && entry.verdict == VD_REPAIRABLE && !held);
  endfunction

  // Entry with its chain flags set from the allocation
  function automatic image_t applied(image_t entry);
    image_t result;
    result = entry;
    for (int s = 0; s < SPARE_ROWS; s++) begin
      result.rows[s].state.chain_used = entry.rows[s].state.used;
      result.rows[s].state.chain_defective = entry.rows[s].state.defective;
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      result.cols[s].state.chain_used = entry.cols[s].state.used;
      result.cols[s].state.chain_defective = entry.cols[s].state.defective;
    end
    return result;
  endfunction

  // Entry rebuilt from a returned segment, burned flags kept
  function automatic image_t rebuilt(image_t entry, repair_t seg);
    image_t result;
    result = '0;
    for (int s = 0; s < SPARE_ROWS; s++) begin
      result.rows[s].state.used = seg.rows[s].used;
      result.rows[s].state.defective = seg.rows[s].defective;
      result.rows[s].state.chain_used = seg.rows[s].used;
      result.rows[s].state.chain_defective = seg.rows[s].defective;
      result.rows[s].state.repair_burned = entry.rows[s].state.repair_burned;
      result.rows[s].state.retire_burned = entry.rows[s].state.retire_burned;
      result.rows[s].row = seg.rows[s].row;
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      result.cols[s].state.used = seg.cols[s].used;
      result.cols[s].state.defective = seg.cols[s].defective;
      result.cols[s].state.chain_used = seg.cols[s].used;
      result.cols[s].state.chain_defective = seg.cols[s].defective;
      result.cols[s].state.repair_burned = entry.cols[s].state.repair_burned;
      result.cols[s].state.retire_burned = entry.cols[s].state.retire_burned;
      result.cols[s].bit_index = seg.cols[s].bit_index;
    end
    return result;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  state_e state_q;
  logic [1:0] mode_q;
  logic [COUNT_W-1:0] shifts_q;
  logic [2:0] drain_q;
  logic abort_q;
  logic mismatch_q;

  // Prefetch buffer
  logic [MEM_W:0] fetch_left_q;
  logic [MEM_W-1:0] fetch_mem_q;
  logic fetch_pending_q;
  logic buffer_valid_q;
  image_t buffer_q;
  logic [MEM_W-1:0] buffer_mem_q;
  logic fetch_hold_q;
  logic buffer_hold_q;

  // Stream, on the collars' shift timing
  logic [CTRL_STAGES-1:0] shift_delay_q;
  logic shift_now;
  repair_t segment_q;
  repair_t returned_q;
  image_t current_q;
  logic [MEM_W-1:0] current_mem_q;
  logic current_pad_q;
  logic [SEG_BIT_W-1:0] bit_q;
  logic [ITEM_W-1:0] items_left_q;
  logic load_first;
  logic item_end;
  logic next_is_pad;

  // Handed-over segment, checked or rebuilt in the next cycle
  logic hand_valid_q;
  image_t hand_q;
  logic [MEM_W-1:0] hand_mem_q;

  // Flag pass
  logic [MEM_W:0] flag_left_q;
  logic [MEM_W-1:0] flag_mem_q;
  logic flag_pending_q;
  logic [MEM_W-1:0] flag_wr_mem_q;
  logic flag_hold_q;

  logic fetch_issue;
  logic flag_issue;

  // Command side
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      mode_q        <= MODE_SELECTED;
      shifts_q      <= '0;
      drain_q       <= '0;
      abort_q       <= 1'b0;
      chain_capture <= 1'b0;
      chain_shift   <= 1'b0;
      chain_update  <= 1'b0;
      done          <= 1'b0;
      chain_error   <= 1'b0;
      aborted       <= 1'b0;
    end else begin
      chain_capture <= 1'b0;
      chain_update  <= 1'b0;
      done          <= 1'b0;
      if (abort && state_q != ST_IDLE && mode_q == MODE_SELECTED) begin
        abort_q <= 1'b1;
      end
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            mode_q        <= mode;
            abort_q       <= 1'b0;
            chain_capture <= 1'b1;
            state_q       <= ST_CAPTURE;
          end
        end

        ST_CAPTURE: begin
          shifts_q <= COUNT_W'(CHAIN_LENGTH) + ((mode_q == MODE_REBUILD) ? COUNT_W'(1) : '0);
          state_q  <= ST_PREFETCH;
        end

        ST_PREFETCH: begin
          if (abort_q) begin
            drain_q <= 3'(DRAIN);
            state_q <= ST_DRAIN;
          end else if (buffer_valid_q) begin
            chain_shift <= 1'b1;
            state_q     <= ST_SHIFT;
          end
        end

        // Stop shifting at once on abort, as the registers are not updated
        ST_SHIFT: begin
          shifts_q <= shifts_q - COUNT_W'(1);
          if (shifts_q == COUNT_W'(1) || abort_q || (abort && mode_q == MODE_SELECTED)) begin
            chain_shift <= 1'b0;
            drain_q     <= 3'(DRAIN);
            state_q     <= ST_DRAIN;
          end
        end

        ST_DRAIN: begin
          drain_q <= drain_q - 3'd1;
          if (drain_q == 3'd1) begin
            if (mode_q == MODE_REBUILD || abort_q || mismatch_q) begin
              chain_error <= mismatch_q && !abort_q;
              aborted     <= abort_q;
              state_q     <= ST_DONE;
            end else begin
              chain_error  <= 1'b0;
              aborted      <= 1'b0;
              chain_update <= 1'b1;
              state_q      <= ST_UPDATE;
            end
          end
        end

        ST_UPDATE: begin
          state_q <= ST_FLAGS;
        end

        ST_FLAGS: begin
          if (flag_left_q == '0 && !flag_pending_q) begin
            state_q <= ST_DONE;
          end
        end

        ST_DONE: begin
          done    <= 1'b1;
          state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Delay the shift command to the cycle in which the collars shift
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift_delay_q <= '0;
    end else begin
      shift_delay_q <= CTRL_STAGES'({shift_delay_q, chain_shift});
    end
  end

  assign shift_now = shift_delay_q[CTRL_STAGES-1];

  // Prefetch entries from the far end of the chain
  assign fetch_issue = (state_q == ST_PREFETCH || state_q == ST_SHIFT) && fetch_left_q != '0
      && !buffer_valid_q && !fetch_pending_q;

  assign load_first = state_q == ST_PREFETCH && buffer_valid_q && !abort_q;
  assign item_end = shift_now && items_left_q != '0 && bit_q == '0;
  assign next_is_pad = !current_pad_q && (current_mem_q % MEM_W'(COLLARS_PER_GROUP)) == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_left_q    <= '0;
      fetch_mem_q     <= '0;
      fetch_pending_q <= 1'b0;
      buffer_valid_q  <= 1'b0;
    end else if (state_q == ST_CAPTURE) begin
      fetch_left_q    <= (MEM_W + 1)'(NUM_MEMS);
      fetch_mem_q     <= MEM_W'(NUM_MEMS - 1);
      fetch_pending_q <= 1'b0;
      buffer_valid_q  <= 1'b0;
    end else begin
      if (fetch_issue) begin
        fetch_left_q    <= fetch_left_q - (MEM_W + 1)'(1);
        fetch_mem_q     <= fetch_mem_q - MEM_W'(1);
        fetch_pending_q <= 1'b1;
      end else if (fetch_pending_q) begin
        fetch_pending_q <= 1'b0;
      end
      if (fetch_pending_q) begin
        buffer_valid_q <= 1'b1;
      end else if (load_first || (item_end && !next_is_pad && items_left_q != ITEM_W'(1))) begin
        buffer_valid_q <= 1'b0;
      end
    end
  end

  // Look up each fetched memory's hold bit with its read, so that it arrives with the entry
  always_ff @(posedge clk) begin
    if (fetch_issue) fetch_hold_q <= hold[fetch_mem_q];
    if (fetch_pending_q) begin
      buffer_q      <= rd_data;
      buffer_mem_q  <= fetch_mem_q + MEM_W'(1);
      buffer_hold_q <= fetch_hold_q;
    end
  end

  // Walk the chain items: every memory's segment, then its group's stage flop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      items_left_q  <= '0;
      current_pad_q <= 1'b0;
      bit_q         <= '0;
      hand_valid_q  <= 1'b0;
    end else begin
      hand_valid_q <= 1'b0;
      if (state_q == ST_CAPTURE) begin
        items_left_q <= '0;
      end else if (load_first) begin
        items_left_q  <= ITEM_W'(ITEMS);
        current_pad_q <= 1'b0;
        bit_q         <= SEG_BIT_W'(REPAIR_W - 1);
      end else if (shift_now && items_left_q != '0) begin
        if (bit_q != '0) begin
          bit_q <= bit_q - SEG_BIT_W'(1);
        end else begin
          items_left_q  <= items_left_q - ITEM_W'(1);
          hand_valid_q  <= !current_pad_q && !abort_q;
          current_pad_q <= next_is_pad;
          bit_q         <= next_is_pad ? '0 : SEG_BIT_W'(REPAIR_W - 1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_first) begin
      current_q     <= buffer_q;
      current_mem_q <= buffer_mem_q;
    end else if (item_end && !next_is_pad) begin
      current_q     <= buffer_q;
      current_mem_q <= buffer_mem_q;
    end
    if (item_end && !current_pad_q) begin
      hand_q     <= current_q;
      hand_mem_q <= current_mem_q;
    end
  end

  // Serial data out and back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      segment_q <= '0;
    end else if (mode_q == MODE_REBUILD) begin
      if (shift_now) begin
        segment_q <= repair_t'({(REPAIR_W - 1)'(0), chain_in});
      end
    end else if (load_first || (item_end && !next_is_pad)) begin
      segment_q <= takes(buffer_q, mode_q, buffer_hold_q) ? alloc_seg(buffer_q) :
          chain_seg(buffer_q);
    end else if (item_end) begin
      segment_q <= '0;
    end else if (shift_now) begin
      segment_q <= segment_q >> 1;
    end
  end

  always_ff @(posedge clk) begin
    if (shift_now) begin
      returned_q <= {chain_in, returned_q[REPAIR_W-1:1]};
    end
  end

  assign chain_out = segment_q[0];

  // Compare the returned segment with the image's chain flags
  always_ff @(posedge clk) begin
    if (!rst_n || state_q == ST_CAPTURE) begin
      mismatch_q <= 1'b0;
    end else if (hand_valid_q && mode_q == MODE_SELECTED && returned_q != chain_seg(hand_q)) begin
      mismatch_q <= 1'b1;
    end
  end

  // Set the chain flags of every taking memory after the update
  assign flag_issue = state_q == ST_FLAGS && flag_left_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_left_q    <= '0;
      flag_mem_q     <= '0;
      flag_pending_q <= 1'b0;
      flag_wr_mem_q  <= '0;
      flag_hold_q    <= 1'b0;
    end else if (state_q == ST_UPDATE) begin
      flag_left_q    <= (MEM_W + 1)'(NUM_MEMS);
      flag_mem_q     <= '0;
      flag_pending_q <= 1'b0;
    end else begin
      flag_pending_q <= flag_issue;
      flag_wr_mem_q  <= flag_mem_q;
      flag_hold_q    <= hold[flag_mem_q];
      if (flag_issue) begin
        flag_left_q <= flag_left_q - (MEM_W + 1)'(1);
        flag_mem_q  <= flag_mem_q + MEM_W'(1);
      end
    end
  end

  // Image port
  always_comb begin
    rd_en   = fetch_issue || flag_issue;
    rd_mem  = fetch_issue ? fetch_mem_q : flag_mem_q;
    wr_en   = 1'b0;
    wr_mem  = hand_mem_q;
    wr_data = rebuilt(hand_q, returned_q);
    if (hand_valid_q && mode_q == MODE_REBUILD) begin
      wr_en = 1'b1;
    end else if (flag_pending_q && takes(rd_data, mode_q, flag_hold_q)) begin
      wr_en   = 1'b1;
      wr_mem  = flag_wr_mem_q;
      wr_data = applied(rd_data);
    end
  end

endmodule
