// FUSE PROGRAM sequence

module nmb_repair_program
  import nmb_pkg::*;
  import nmb_cfg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic               start,
    input  logic               abort,
    output logic               done,
    output rcode_e             code,
    output logic   [      7:0] records,
    output logic   [FUSE_AW:0] first_free,

    // Image RAM, read data one cycle after the read
    output logic               rd_en,
    output logic   [MEM_W-1:0] rd_mem,
    input  image_t             rd_data,
    output logic               wr_en,
    output logic   [MEM_W-1:0] wr_mem,
    output image_t             wr_data,

    // Fuse port sequencer
    output logic               fuse_read,
    output logic               fuse_prog,
    output logic [FUSE_AW-1:0] fuse_addr,
    output logic [        3:0] fuse_bit,
    output logic               fuse_abort,
    input  logic               fuse_done,
    input  logic               fuse_failed,
    input  logic [FUSE_DW-1:0] fuse_rdata
);

  localparam int unsigned SLOTS = SPARE_ROWS + SPARE_COLS;
  localparam int unsigned SLOT_W = $clog2(SLOTS + 1);
  localparam int unsigned POS_W = FUSE_AW + 2;
  localparam int unsigned MAX_RECORDS = (1 << FUSE_RECORDS_W) - 1;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_WALK,
    ST_WALK_WAIT,
    ST_COUNT,
    ST_CHECK,
    ST_HEADER,
    ST_WORD,
    ST_BIT_WAIT,
    ST_FETCH,
    ST_FETCH_WAIT,
    ST_SCAN,
    ST_RECORD_LOW,
    ST_NEXT,
    ST_CRC,
    ST_VERIFY,
    ST_VERIFY_WAIT,
    ST_COMMIT,
    ST_MARK,
    ST_FINISH
  } state_e;

  // Helpers take whole entries and read some of their fields
  // verilator lint_off UNUSEDSIGNAL

  // Record of one spare of an entry, with whether the image asks for it
  function automatic logic wants(image_t entry, logic [SLOT_W-1:0] slot, logic retire);
    spare_state_t state;
    state = '0;
    for (int s = 0; s < SPARE_ROWS; s++) begin
      if (slot == SLOT_W'(s)) state = entry.rows[s].state;
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      if (slot == SLOT_W'(SPARE_ROWS + s)) state = entry.cols[s].state;
    end
    return retire ? (state.defective && !state.retire_burned)
                  : (state.chain_used && !state.repair_burned);
  endfunction

  function automatic fuse_record_t record_of(image_t entry, logic [MEM_W-1:0] mem,
                                             logic [SLOT_W-1:0] slot, logic retire);
    fuse_record_t result;
    result = '0;
    result.kind = retire ? FR_RETIRE : FR_REPAIR;
    result.mem = 7'(mem);
    for (int s = 0; s < SPARE_ROWS; s++) begin
      if (slot == SLOT_W'(s)) begin
        result.column = 1'b0;
        result.spare  = 1'(s);
        result.line   = 14'(entry.rows[s].row);
      end
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      if (slot == SLOT_W'(SPARE_ROWS + s)) begin
        result.column = 1'b1;
        result.spare  = 1'(s);
        result.line   = 14'(entry.cols[s].bit_index);
      end
    end
    return result;
  endfunction

  function automatic logic [3:0] count_of(image_t entry);
    logic [3:0] total;
    total = '0;
    for (int s = 0; s < SLOTS; s++) begin
      total = total + 4'(wants(entry, SLOT_W'(s), 1'b0)) + 4'(wants(entry, SLOT_W'(s), 1'b1));
    end
    return total;
  endfunction

  function automatic image_t marked(image_t entry);
    image_t result;
    result = entry;
    for (int s = 0; s < SPARE_ROWS; s++) begin
      if (wants(entry, SLOT_W'(s), 1'b0)) result.rows[s].state.repair_burned = 1'b1;
      if (wants(entry, SLOT_W'(s), 1'b1)) result.rows[s].state.retire_burned = 1'b1;
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      if (wants(entry, SLOT_W'(SPARE_ROWS + s), 1'b0)) result.cols[s].state.repair_burned = 1'b1;
      if (wants(entry, SLOT_W'(SPARE_ROWS + s), 1'b1)) result.cols[s].state.retire_burned = 1'b1;
    end
    return result;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  state_e state_q;
  state_e return_q;
  logic abort_q;
  logic in_header_q;
  logic header_done_q;
  logic committing_q;
  logic [POS_W-1:0] position_q;
  logic [POS_W-1:0] base_q;
  logic [7:0] count_q;
  logic [POS_W-1:0] word_addr_q;
  logic [FUSE_DW-1:0] word_q;
  logic [3:0] bit_q;
  logic [MEM_W:0] left_q;
  logic [MEM_W-1:0] mem_q;
  logic pending_q;
  logic [MEM_W-1:0] pending_mem_q;
  image_t entry_q;
  logic [SLOT_W-1:0] slot_q;
  logic retire_q;
  logic [FUSE_DW-1:0] record_low_q;
  fuse_record_t next_record;
  logic crc_pending_q;
  logic crc_clear;
  logic crc_update;
  logic [FUSE_DW-1:0] crc_word;
  logic [15:0] crc;
  logic [POS_W-1:0] segment_end;
  // Address of the CRC word, held so that the read-back compare needs no adder
  logic [POS_W-1:0] crc_addr_q;
  logic [POS_W-1:0] walk_next;
  logic issue_read;

  assign segment_end = base_q + POS_W'({count_q, 1'b0}) + POS_W'(3);

  // Next header position after the word just read
  always_comb begin
    if (fuse_rdata[FUSE_DW-1]) begin
      walk_next = position_q + POS_W'({fuse_rdata[FUSE_RECORDS_W-1:0], 1'b0}) + POS_W'(3);
    end else begin
      walk_next = position_q + POS_W'(1);
    end
  end

  nmb_repair_crc u_crc (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (crc_clear),
      .update(crc_update),
      .word  (crc_word),
      .crc   (crc)
  );

  assign next_record = record_of(entry_q, mem_q, slot_q, retire_q);

  // Sum the words as they are programmed, then again as they read back
  always_comb begin
    crc_clear  = state_q == ST_CHECK || state_q == ST_CRC;
    crc_update = state_q == ST_WORD && crc_pending_q;
    crc_word   = word_q;
    if (state_q == ST_VERIFY_WAIT && fuse_done && !fuse_failed && word_addr_q != crc_addr_q) begin
      crc_update = 1'b1;
      crc_word   = fuse_rdata;
    end
  end

  assign issue_read = (state_q == ST_COUNT || state_q == ST_MARK) && left_q != '0;
  // Hold an abort off inside the header, so that the list stays walkable, and
  // inside the commit mark, which may already count as committed
  assign fuse_abort = abort_q && !in_header_q && !committing_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      return_q      <= ST_IDLE;
      abort_q       <= 1'b0;
      in_header_q   <= 1'b0;
      header_done_q <= 1'b0;
      committing_q  <= 1'b0;
      position_q    <= '0;
      base_q        <= '0;
      count_q       <= '0;
      word_addr_q   <= '0;
      crc_addr_q    <= '0;
      word_q        <= '0;
      bit_q         <= '0;
      left_q        <= '0;
      mem_q         <= '0;
      pending_q     <= 1'b0;
      pending_mem_q <= '0;
      crc_pending_q <= 1'b0;
      slot_q        <= '0;
      retire_q      <= 1'b0;
      fuse_read     <= 1'b0;
      fuse_prog     <= 1'b0;
      fuse_addr     <= '0;
      fuse_bit      <= '0;
      done          <= 1'b0;
      code          <= RC_OK;
      records       <= '0;
      first_free    <= '0;
    end else begin
      fuse_read     <= 1'b0;
      fuse_prog     <= 1'b0;
      done          <= 1'b0;
      pending_q     <= issue_read;
      pending_mem_q <= mem_q;
      if (abort && state_q != ST_IDLE) begin
        abort_q <= 1'b1;
      end
      if (state_q == ST_WORD) begin
        crc_pending_q <= 1'b0;
      end
      if (issue_read) begin
        left_q <= left_q - (MEM_W + 1)'(1);
        mem_q  <= mem_q + MEM_W'(1);
      end

      case (state_q)
        ST_IDLE: begin
          if (start) begin
            abort_q       <= 1'b0;
            in_header_q   <= 1'b0;
            header_done_q <= 1'b0;
            committing_q  <= 1'b0;
            position_q    <= '0;
            state_q       <= ST_WALK;
          end
        end

        // Find the end of the segment list
        ST_WALK: begin
          if (abort_q) begin
            code       <= RC_ABORTED;
            records    <= '0;
            first_free <= position_q[FUSE_AW:0];
            state_q    <= ST_FINISH;
          end else if (position_q >= POS_W'(FUSE_WORDS)) begin
            base_q  <= POS_W'(FUSE_WORDS);
            count_q <= '0;
            left_q  <= (MEM_W + 1)'(NUM_MEMS);
            mem_q   <= '0;
            state_q <= ST_COUNT;
          end else begin
            fuse_read <= 1'b1;
            fuse_addr <= position_q[FUSE_AW-1:0];
            state_q   <= ST_WALK_WAIT;
          end
        end

        ST_WALK_WAIT: begin
          if (fuse_done) begin
            if (fuse_failed) begin
              code       <= RC_FUSE_ERROR;
              records    <= '0;
              first_free <= position_q[FUSE_AW:0];
              state_q    <= ST_FINISH;
            end else if (fuse_rdata == '0) begin
              base_q  <= position_q;
              count_q <= '0;
              left_q  <= (MEM_W + 1)'(NUM_MEMS);
              mem_q   <= '0;
              state_q <= ST_COUNT;
            end else begin
              position_q <= (walk_next > POS_W'(FUSE_WORDS)) ? POS_W'(FUSE_WORDS) : walk_next;
              state_q    <= ST_WALK;
            end
          end
        end

        // Count the records to burn
        ST_COUNT: begin
          if (pending_q) begin
            count_q <= (count_q + 8'(count_of(rd_data)) > 8'(MAX_RECORDS)) ? 8'(MAX_RECORDS + 1) :
                count_q + 8'(count_of(rd_data));
          end
          if (left_q == '0 && !pending_q) begin
            state_q <= ST_CHECK;
          end
        end

        ST_CHECK: begin
          records    <= '0;
          first_free <= base_q[FUSE_AW:0];
          if (abort_q) begin
            code    <= RC_ABORTED;
            state_q <= ST_FINISH;
          end else if (count_q == '0) begin
            code    <= RC_OK;
            state_q <= ST_FINISH;
          end else if (segment_end > POS_W'(FUSE_WORDS)) begin
            code    <= RC_FUSE_ERROR;
            state_q <= ST_FINISH;
          end else begin
            in_header_q <= 1'b1;
            word_addr_q <= base_q;
            crc_addr_q <= segment_end - POS_W'(2);
            word_q <= {1'b1, (FUSE_DW - 1 - FUSE_RECORDS_W)'(0), count_q[FUSE_RECORDS_W-1:0]};
            crc_pending_q <= 1'b1;
            bit_q <= '0;
            return_q <= ST_HEADER;
            state_q <= ST_WORD;
          end
        end

        // Header written in full, records follow
        ST_HEADER: begin
          in_header_q   <= 1'b0;
          header_done_q <= 1'b1;
          word_addr_q   <= base_q;
          left_q        <= (MEM_W + 1)'(NUM_MEMS);
          mem_q         <= '0;
          state_q       <= ST_FETCH;
        end

        // Program the one bits of a word, lowest first
        ST_WORD: begin
          if (abort_q && !in_header_q && !committing_q) begin
            code    <= RC_ABORTED;
            state_q <= ST_FINISH;
          end else if (word_q[bit_q]) begin
            fuse_prog <= 1'b1;
            fuse_addr <= word_addr_q[FUSE_AW-1:0];
            fuse_bit  <= bit_q;
            state_q   <= ST_BIT_WAIT;
          end else if (bit_q == 4'(FUSE_DW - 1)) begin
            state_q <= return_q;
          end else begin
            bit_q <= bit_q + 4'd1;
          end
        end

        ST_BIT_WAIT: begin
          if (fuse_done) begin
            if (fuse_failed) begin
              code    <= (abort_q && !committing_q && !in_header_q) ? RC_ABORTED : RC_FUSE_ERROR;
              state_q <= ST_FINISH;
            end else if (bit_q == 4'(FUSE_DW - 1)) begin
              state_q <= return_q;
            end else begin
              bit_q   <= bit_q + 4'd1;
              state_q <= ST_WORD;
            end
          end
        end

        // Walk the image for records
        ST_FETCH: begin
          if (left_q == '0) begin
            word_addr_q <= crc_addr_q;
            word_q      <= crc;
            bit_q       <= '0;
            return_q    <= ST_CRC;
            state_q     <= ST_WORD;
          end else begin
            left_q  <= left_q - (MEM_W + 1)'(1);
            state_q <= ST_FETCH_WAIT;
          end
        end

        ST_FETCH_WAIT: begin
          state_q  <= ST_SCAN;
          slot_q   <= '0;
          retire_q <= 1'b0;
        end

        ST_SCAN: begin
          if (slot_q == SLOT_W'(SLOTS)) begin
            mem_q   <= mem_q + MEM_W'(1);
            state_q <= ST_FETCH;
          end else if (wants(entry_q, slot_q, retire_q)) begin
            record_low_q  <= next_record[FUSE_DW-1:0];
            word_addr_q   <= word_addr_q + POS_W'(1);
            word_q        <= next_record[2*FUSE_DW-1:FUSE_DW];
            crc_pending_q <= 1'b1;
            bit_q         <= '0;
            return_q      <= ST_RECORD_LOW;
            state_q       <= ST_WORD;
          end else begin
            state_q <= ST_NEXT;
          end
        end

        ST_RECORD_LOW: begin
          word_addr_q   <= word_addr_q + POS_W'(1);
          word_q        <= record_low_q;
          crc_pending_q <= 1'b1;
          bit_q         <= '0;
          return_q      <= ST_NEXT;
          state_q       <= ST_WORD;
        end

        ST_NEXT: begin
          retire_q <= !retire_q;
          if (retire_q) begin
            slot_q <= slot_q + SLOT_W'(1);
          end
          state_q <= ST_SCAN;
        end

        // Read the segment back and check its CRC
        ST_CRC: begin
          word_addr_q <= base_q;
          state_q     <= ST_VERIFY;
        end

        ST_VERIFY: begin
          if (abort_q) begin
            code    <= RC_ABORTED;
            state_q <= ST_FINISH;
          end else begin
            fuse_read <= 1'b1;
            fuse_addr <= word_addr_q[FUSE_AW-1:0];
            state_q   <= ST_VERIFY_WAIT;
          end
        end

        ST_VERIFY_WAIT: begin
          if (fuse_done) begin
            if (fuse_failed) begin
              code    <= RC_FUSE_ERROR;
              state_q <= ST_FINISH;
            end else if (word_addr_q == crc_addr_q) begin
              if (fuse_rdata != crc) begin
                code    <= RC_FUSE_ERROR;
                state_q <= ST_FINISH;
              end else begin
                committing_q <= 1'b1;
                word_addr_q  <= segment_end - POS_W'(1);
                word_q       <= FUSE_DW'(3'b111);
                bit_q        <= '0;
                return_q     <= ST_COMMIT;
                state_q      <= ST_WORD;
              end
            end else begin
              word_addr_q <= word_addr_q + POS_W'(1);
              state_q     <= ST_VERIFY;
            end
          end
        end

        // Committed: mark the burned spares
        ST_COMMIT: begin
          left_q  <= (MEM_W + 1)'(NUM_MEMS);
          mem_q   <= '0;
          state_q <= ST_MARK;
        end

        ST_MARK: begin
          if (left_q == '0 && !pending_q) begin
            code       <= RC_OK;
            records    <= count_q;
            first_free <= segment_end[FUSE_AW:0];
            state_q    <= ST_FINISH;
          end
        end

        ST_FINISH: begin
          if (code != RC_OK || !header_done_q) begin
            if (header_done_q) begin
              first_free <= segment_end[FUSE_AW:0];
            end else if (in_header_q) begin
              first_free <= base_q[FUSE_AW:0] + (FUSE_AW + 1)'(1);
            end
          end
          done        <= 1'b1;
          in_header_q <= 1'b0;
          state_q     <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_FETCH_WAIT) begin
      entry_q <= rd_data;
    end
  end

  // Image port
  assign rd_en   = issue_read || (state_q == ST_FETCH && left_q != '0);
  assign rd_mem  = mem_q;
  assign wr_en   = state_q == ST_MARK && pending_q;
  assign wr_mem  = pending_mem_q;
  assign wr_data = marked(rd_data);

endmodule
