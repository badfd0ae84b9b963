// March element sequencer

module nmb_march_elem
  import nmb_cfg::*;
  import nmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job
    input  logic                init,
    input  alg_e                alg,
    input  logic [UCODE_AW-1:0] start,
    input  logic [  NUM_BG-1:0] bg_mask,
    input  logic [ PAUSE_W-1:0] pause,
    input  logic                fetch_en,
    input  logic                run,
    output logic                alg_ok,

    // Transparent mode
    input  logic transparent,
    input  logic saved,
    input  logic word_stop,
    input  logic word_stop_next,
    output logic word_end,

    // Microcode load
    input logic      ucode_valid,
    input ucode_wr_t ucode,

    // Address generator
    output logic next_load,
    output logic next_down,
    output logic next_col_fast,
    output logic next_complement,
    output logic agen_start,
    output logic agen_advance,
    input  logic agen_last,
    input  logic agen_last_next,

    // Operation of this cycle
    output logic                   op_valid,
    output logic                   op_save,
    output logic                   op_write,
    output logic                   op_polarity,
    output pattern_e               op_pattern,
    output logic     [   BG_W-1:0] op_bg,
    output logic     [ ELEM_W-1:0] op_element,
    output logic     [OPIDX_W-1:0] op_index,
    output logic                   pausing,
    output logic                   done
);

  localparam logic [UCODE_AW-1:0] LAST_ENTRY = UCODE_AW'(UCODE_DEPTH - 1);

  // Instruction fields that stay after the address generator has taken the rest
  typedef struct packed {
    logic       last;
    logic       pause;
    pattern_e   pattern;
    logic [1:0] op_count;
    mop_t [3:0] ops;
  } work_t;

  // Decisions of a cycle, short of the run gate
  typedef struct packed {
    logic issue;
    logic write;
    logic take;
    logic start;
    logic advance;
  } plan_t;

  // Lowest selected background above a given one, or none
  function automatic logic [BG_W:0] bg_after(logic [NUM_BG-1:0] mask, logic [BG_W-1:0] bg,
                                             logic from_start);
    logic [BG_W:0] found;
    found = '0;
    for (int i = NUM_BG - 1; i >= 0; i--) begin
      if (mask[i] && (from_start || i > int'(bg))) found = {1'b1, BG_W'(i)};
    end
    return found;
  endfunction

  // Instruction sources
  instr_t                   rom_instr;
  instr_t                   user_instr;
  instr_t                   fetch_instr;
  logic   [UCODE_DEPTH-1:0] user_last;
  logic   [   UCODE_AW-1:0] fetch_pc;

  nmb_march_rom u_rom (
      .alg  (alg),
      .index(fetch_pc),
      .instr(rom_instr)
  );

  nmb_march_ucode u_ucode (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (ucode_valid),
      .wr        (ucode),
      .rd_entry  (fetch_pc),
      .rd_instr  (user_instr),
      .last_flags(user_last)
  );

  assign fetch_instr = (alg == ALG_USER) ? user_instr : rom_instr;

  // A user algorithm needs a last flag at or after its start entry
  assign alg_ok = (alg != ALG_USER) || |(user_last & ({UCODE_DEPTH{1'b1}} << start));

  // Fetch pointer and prefetch stages
  logic   [ ELEM_W-1:0] fetch_elem;
  logic   [   BG_W-1:0] fetch_bg;
  logic                 fetch_end;
  logic                 fetched;
  instr_t               fetched_instr;
  logic   [ ELEM_W-1:0] fetched_elem;
  logic   [   BG_W-1:0] fetched_bg;
  logic                 fetched_top;

  // Next element slot
  logic                 slot_valid;
  logic                 slot_end;
  work_t                slot_work;
  logic   [ ELEM_W-1:0] slot_elem;
  logic   [   BG_W-1:0] slot_bg;

  // Current element
  logic                 active;
  work_t                current;
  logic   [ ELEM_W-1:0] current_elem;
  logic   [   BG_W-1:0] current_bg;
  logic   [OPIDX_W-1:0] op_step;
  logic   [PAUSE_W-1:0] pause_left;
  logic                 finished;

  logic                 current_end;
  logic                 pass_end;
  logic                 save_pending;
  logic                 pass_started;
  logic                 held;
  logic                 go;
  logic                 take;
  logic                 fetch_go;
  logic                 end_go;
  logic                 wrap;
  logic   [     BG_W:0] bg_next;
  logic   [     BG_W:0] bg_first;

  // Next state of the slot and the current element
  logic                 slot_valid_next;
  logic                 slot_end_next;
  work_t                slot_work_next;
  logic   [ ELEM_W-1:0] slot_elem_next;
  logic   [   BG_W-1:0] slot_bg_next;
  logic                 active_next;
  work_t                current_next;
  logic   [ ELEM_W-1:0] current_elem_next;
  logic   [   BG_W-1:0] current_bg_next;
  logic   [OPIDX_W-1:0] op_step_next;
  logic   [PAUSE_W-1:0] pause_left_next;
  logic                 pause_done_next;
  logic                 finished_next;
  logic                 pass_started_next;
  logic                 step_last_next;
  logic                 current_end_next;
  logic                 pass_end_next;
  plan_t                plan;
  plan_t                plan_next;

  // A transparent element covers one word. The pass ends after the last word,
  // or after any word when no further word may start.
  assign current_end = !active || (current.pause ? (pause_left[PAUSE_W-1:1] == '0) :
                                   (op_step == current.op_count && (transparent || agen_last)));
  assign pass_end = transparent && active && current.last && !current.pause &&
      op_step == current.op_count && (agen_last || word_stop);

  // Hold a transparent write until the collar has saved the word
  assign held = save_pending && plan.write;
  assign go = run && !held;

  assign take = go && plan.take;
  assign fetch_go = fetch_en && !fetched && !fetch_end && (!slot_valid || take);
  assign end_go = fetch_en && !fetched && fetch_end && !finished && (!slot_valid || take);
  assign wrap = fetched_instr.last || fetched_top;
  assign bg_next = bg_after(bg_mask, fetched_bg, 1'b0);
  assign bg_first = bg_after(bg_mask, '0, 1'b1);

  // Read the instruction at the fetch pointer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetched       <= 1'b0;
      fetched_instr <= '0;
      fetched_elem  <= '0;
      fetched_bg    <= '0;
      fetched_top   <= 1'b0;
    end else if (init) begin
      fetched <= 1'b0;
    end else if (fetch_go) begin
      fetched       <= 1'b1;
      fetched_instr <= fetch_instr;
      fetched_elem  <= fetch_elem;
      fetched_bg    <= fetch_bg;
      fetched_top   <= (alg == ALG_USER) && (fetch_pc == LAST_ENTRY);
    end else begin
      fetched <= 1'b0;
    end
  end

  // Move the pointer on: next entry, or the first entry with the next background
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_pc   <= '0;
      fetch_elem <= '0;
      fetch_bg   <= '0;
      fetch_end  <= 1'b1;
    end else if (init) begin
      fetch_pc   <= (alg == ALG_USER) ? start : '0;
      fetch_elem <= '0;
      fetch_bg   <= transparent ? '0 : bg_first[BG_W-1:0];
      fetch_end  <= !transparent && !bg_first[BG_W];
    end else if (fetched) begin
      if (!wrap) begin
        fetch_pc   <= fetch_pc + 1'b1;
        fetch_elem <= fetch_elem + 1'b1;
      end else if (transparent) begin
        fetch_pc   <= (alg == ALG_USER) ? start : '0;
        fetch_elem <= '0;
      end else if (bg_next[BG_W]) begin
        fetch_pc   <= (alg == ALG_USER) ? start : '0;
        fetch_elem <= '0;
        fetch_bg   <= bg_next[BG_W-1:0];
      end else begin
        fetch_end <= 1'b1;
      end
    end
  end

  // Fill the slot from the fetched instruction, or mark the end
  always_comb begin
    slot_valid_next = slot_valid;
    slot_end_next   = slot_end;
    slot_work_next  = slot_work;
    slot_elem_next  = slot_elem;
    slot_bg_next    = slot_bg;
    if (init) begin
      slot_valid_next = 1'b0;
      slot_end_next   = 1'b0;
    end else if (fetched) begin
      slot_valid_next         = 1'b1;
      slot_end_next           = 1'b0;
      slot_work_next.last     = wrap;
      slot_work_next.pause    = fetched_instr.pause;
      slot_work_next.pattern  = fetched_instr.pattern;
      slot_work_next.op_count = fetched_instr.op_count;
      slot_work_next.ops      = fetched_instr.ops;
      slot_elem_next          = fetched_elem;
      slot_bg_next            = fetched_bg;
    end else if (end_go) begin
      slot_valid_next = 1'b1;
      slot_end_next   = 1'b1;
    end else if (take) begin
      slot_valid_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
      slot_end   <= 1'b0;
      slot_work  <= '0;
      slot_elem  <= '0;
      slot_bg    <= '0;
    end else begin
      slot_valid <= slot_valid_next;
      slot_end   <= slot_end_next;
      slot_work  <= slot_work_next;
      slot_elem  <= slot_elem_next;
      slot_bg    <= slot_bg_next;
    end
  end

  assign next_load       = fetched;
  // Transparent words go up in row-fast order, whatever the element says
  assign next_down       = !transparent && (fetched_instr.order == ORD_DOWN);
  assign next_col_fast   = !transparent && fetched_instr.col_fast;
  assign next_complement = !transparent && fetched_instr.complement;

  // Run the current element
  always_comb begin
    active_next       = active;
    finished_next     = finished;
    current_next      = current;
    current_elem_next = current_elem;
    current_bg_next   = current_bg;
    op_step_next      = op_step;
    pause_left_next   = pause_left;
    // Test the next count on the current one, beside the decrement
    pause_done_next   = (pause_left[PAUSE_W-1:1] == '0);
    if (init) begin
      active_next   = 1'b0;
      finished_next = 1'b0;
    end else if (go && !finished) begin
      if (pass_end) begin
        active_next   = 1'b0;
        finished_next = 1'b1;
        op_step_next  = '0;
      end else if (current_end) begin
        active_next   = take && !slot_end;
        finished_next = take && slot_end;
        op_step_next  = '0;
        if (take) begin
          current_next      = slot_work;
          current_elem_next = slot_elem;
          current_bg_next   = slot_bg;
          // Load at least two, because a closing pause has the end marker
          // in its slot already and would otherwise stop after one cycle
          pause_left_next   = (pause[PAUSE_W-1:1] == '0) ? PAUSE_W'(2) : pause;
          pause_done_next   = 1'b0;
        end
      end else if (current.pause) begin
        pause_left_next = pause_left - 1'b1;
        pause_done_next = (pause_left[PAUSE_W-1:2] == '0) && (pause_left[1] != pause_left[0]);
      end else if (op_step == current.op_count) begin
        op_step_next = '0;
      end else begin
        op_step_next = op_step + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active       <= 1'b0;
      finished     <= 1'b0;
      current      <= '0;
      current_elem <= '0;
      current_bg   <= '0;
      op_step      <= '0;
      pause_left   <= '0;
    end else begin
      active       <= active_next;
      finished     <= finished_next;
      current      <= current_next;
      current_elem <= current_elem_next;
      current_bg   <= current_bg_next;
      op_step      <= op_step_next;
      pause_left   <= pause_left_next;
    end
  end

  // Take the decisions of the next cycle from the next state, so that the
  // address generator's enables are flops behind the run gate alone. Its last
  // flag returns through these decisions, and that loop missed the clock when
  // they came from the current state. The transparent and window flags are
  // used as they stand, because they hold from setup to the end of the job.
  assign step_last_next = op_step_next == current_next.op_count;
  assign current_end_next = !active_next ||
      (current_next.pause ? pause_done_next :
                            (step_last_next && (transparent || agen_last_next)));
  assign pass_end_next = transparent && active_next && current_next.last && !current_next.pause &&
      step_last_next && (agen_last_next || word_stop_next);

  always_comb begin
    plan_next.issue = active_next && !current_next.pause && !finished_next;
    plan_next.write = active_next && !current_next.pause && current_next.ops[op_step_next].write;
    plan_next.take = !finished_next && current_end_next && slot_valid_next && !pass_end_next;
    plan_next.start = plan_next.take && !slot_end_next && !slot_work_next.pause &&
        !(pass_started_next && transparent);
    plan_next.advance = plan_next.issue && step_last_next && !agen_last_next &&
        (!transparent || current_next.last);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan <= '0;
    end else begin
      plan <= plan_next;
    end
  end

  // Start the address generator once per transparent pass, and step it after each word
  assign agen_start = go && plan.start;
  assign agen_advance = go && plan.advance;

  // Operation of this cycle
  assign op_valid = go && plan.issue;
  assign op_write = current.ops[op_step].write;
  assign op_polarity = current.ops[op_step].polarity;
  assign op_pattern = transparent ? PAT_SOLID : current.pattern;
  assign op_bg = current_bg;
  assign op_element = current_elem;
  assign op_index = op_step;
  assign pausing = go && active && current.pause && !finished;
  assign done = finished;

  // The first operation of a transparent word is its save read
  assign op_save = transparent && (current_elem == '0) && (op_step == '0);
  assign word_end = op_valid && transparent && current.last && (op_step == current.op_count);

  // Track the pass and the save read of the word in progress
  assign pass_started_next = !init && (pass_started || agen_start);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_started <= 1'b0;
      save_pending <= 1'b0;
    end else if (init) begin
      pass_started <= 1'b0;
      save_pending <= 1'b0;
    end else begin
      pass_started <= pass_started_next;

      if (op_valid && op_save) save_pending <= 1'b1;
      else if (saved) save_pending <= 1'b0;
    end
  end

endmodule
