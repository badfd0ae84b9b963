// FUSE LOAD sequence

module nmb_repair_load
  import nmb_pkg::*;
  import nmb_cfg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic             start,
    input  logic [      3:0] load_limit,
    output logic             done,
    output logic             failed,
    output logic [      7:0] applied,
    output logic [      7:0] skipped,
    output logic [      1:0] loads,
    output logic [FUSE_AW:0] first_free,

    // Image RAM, read data one cycle after the read
    output logic               rd_en,
    output logic   [MEM_W-1:0] rd_mem,
    input  image_t             rd_data,
    output logic               wr_en,
    output logic   [MEM_W-1:0] wr_mem,
    output image_t             wr_data,

    // Fuse port sequencer
    output logic               fuse_read,
    output logic [FUSE_AW-1:0] fuse_addr,
    input  logic               fuse_done,
    input  logic               fuse_failed,
    input  logic [FUSE_DW-1:0] fuse_rdata
);

  localparam int unsigned POS_W = FUSE_AW + 2;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_CLEAR,
    ST_HEADER,
    ST_HEADER_WAIT,
    ST_COMMIT_WAIT,
    ST_RECORD,
    ST_RECORD_WAIT,
    ST_APPLY,
    ST_APPLY_WAIT,
    ST_CRC_WAIT,
    ST_BAD,
    ST_FINISH
  } state_e;

  // Helpers take whole records and read some of their fields
  // verilator lint_off UNUSEDSIGNAL

  // Records that name no spare of this build are ignored
  function automatic logic usable(fuse_record_t record);
    logic known;
    known = record.kind == FR_REPAIR || record.kind == FR_RETIRE;
    if (record.column) begin
      return known && 32'(record.mem) < NUM_MEMS && 32'(record.spare) < SPARE_COLS;
    end
    return known && 32'(record.mem) < NUM_MEMS && 32'(record.spare) < SPARE_ROWS;
  endfunction

  function automatic image_t applied_record(image_t entry, fuse_record_t record);
    image_t result;
    result = entry;
    for (int s = 0; s < SPARE_ROWS; s++) begin
      if (!record.column && 32'(record.spare) == s) begin
        if (record.kind == FR_REPAIR) begin
          result.rows[s].state.used = 1'b1;
          result.rows[s].state.repair_burned = 1'b1;
          result.rows[s].row = RADDR_W'(record.line);
        end else begin
          result.rows[s].state.defective = 1'b1;
          result.rows[s].state.retire_burned = 1'b1;
        end
      end
    end
    for (int s = 0; s < SPARE_COLS; s++) begin
      if (record.column && 32'(record.spare) == s) begin
        if (record.kind == FR_REPAIR) begin
          result.cols[s].state.used = 1'b1;
          result.cols[s].state.repair_burned = 1'b1;
          result.cols[s].bit_index = BIT_W'(record.line);
        end else begin
          result.cols[s].state.defective = 1'b1;
          result.cols[s].state.retire_burned = 1'b1;
        end
      end
    end
    return result;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  state_e state_q;
  logic [3:0] loads_q;
  logic [3:0] limit_q;
  logic last_failed_q;
  logic [POS_W-1:0] position_q;
  logic [POS_W-1:0] word_addr_q;
  logic [POS_W-1:0] segment_end_q;
  logic [FUSE_DW-1:0] header_q;
  logic [FUSE_DW-1:0] high_q;
  logic low_half_q;
  fuse_record_t record_q;
  logic [MEM_W:0] clear_left_q;
  logic [MEM_W-1:0] clear_mem_q;
  logic crc_clear;
  logic crc_update;
  logic [FUSE_DW-1:0] crc_word;
  logic [15:0] crc;
  logic [POS_W-1:0] header_end;

  assign header_end = position_q + POS_W'({fuse_rdata[FUSE_RECORDS_W-1:0], 1'b0}) + POS_W'(3);

  nmb_repair_crc u_crc (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (crc_clear),
      .update(crc_update),
      .word  (crc_word),
      .crc   (crc)
  );

  // Sum the header once the commit mark is known, then every record word
  always_comb begin
    crc_clear  = state_q == ST_HEADER;
    crc_update = 1'b0;
    crc_word   = fuse_rdata;
    if (state_q == ST_COMMIT_WAIT && fuse_done && !fuse_failed && fuse_rdata[2:0] != '0) begin
      crc_update = 1'b1;
      crc_word   = header_q;
    end else if (state_q == ST_RECORD_WAIT && fuse_done && !fuse_failed) begin
      crc_update = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      loads_q       <= '0;
      limit_q       <= '0;
      last_failed_q <= 1'b0;
      position_q    <= '0;
      word_addr_q   <= '0;
      segment_end_q <= '0;
      header_q      <= '0;
      high_q        <= '0;
      low_half_q    <= 1'b0;
      record_q      <= '0;
      clear_left_q  <= '0;
      clear_mem_q   <= '0;
      fuse_read     <= 1'b0;
      fuse_addr     <= '0;
      done          <= 1'b0;
      failed        <= 1'b0;
      applied       <= '0;
      skipped       <= '0;
      loads         <= '0;
      first_free    <= '0;
    end else begin
      fuse_read <= 1'b0;
      done      <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            loads_q       <= '0;
            limit_q       <= (load_limit == '0) ? 4'd1 : load_limit;
            last_failed_q <= 1'b0;
            clear_left_q  <= (MEM_W + 1)'(NUM_MEMS);
            clear_mem_q   <= '0;
            state_q       <= ST_CLEAR;
          end
        end

        // Clear the image, one entry per cycle
        ST_CLEAR: begin
          clear_left_q <= clear_left_q - (MEM_W + 1)'(1);
          clear_mem_q  <= clear_mem_q + MEM_W'(1);
          if (clear_left_q == (MEM_W + 1)'(1)) begin
            applied <= '0;
            if (last_failed_q) begin
              state_q <= ST_FINISH;
            end else begin
              position_q <= '0;
              skipped    <= '0;
              loads_q    <= loads_q + 4'd1;
              state_q    <= ST_HEADER;
            end
          end
        end

        ST_HEADER: begin
          if (position_q >= POS_W'(FUSE_WORDS)) begin
            state_q <= ST_FINISH;
          end else begin
            fuse_read <= 1'b1;
            fuse_addr <= position_q[FUSE_AW-1:0];
            state_q   <= ST_HEADER_WAIT;
          end
        end

        ST_HEADER_WAIT: begin
          if (fuse_done) begin
            if (fuse_failed) begin
              state_q <= ST_BAD;
            end else if (fuse_rdata == '0) begin
              state_q <= ST_FINISH;
            end else if (!fuse_rdata[FUSE_DW-1]) begin
              position_q <= position_q + POS_W'(1);
              state_q    <= ST_HEADER;
            end else if (header_end > POS_W'(FUSE_WORDS)) begin
              state_q <= ST_BAD;
            end else begin
              header_q      <= fuse_rdata;
              segment_end_q <= header_end;
              fuse_read     <= 1'b1;
              fuse_addr     <= FUSE_AW'(header_end - POS_W'(1));
              state_q       <= ST_COMMIT_WAIT;
            end
          end
        end

        // Skip an uncommitted segment by its length
        ST_COMMIT_WAIT: begin
          if (fuse_done) begin
            if (fuse_failed) begin
              state_q <= ST_BAD;
            end else if (fuse_rdata[2:0] == '0) begin
              skipped    <= skipped + 8'd1;
              position_q <= segment_end_q;
              state_q    <= ST_HEADER;
            end else begin
              word_addr_q <= position_q + POS_W'(1);
              low_half_q  <= 1'b0;
              state_q     <= ST_RECORD;
            end
          end
        end

        ST_RECORD: begin
          fuse_read <= 1'b1;
          fuse_addr <= word_addr_q[FUSE_AW-1:0];
          state_q   <= (word_addr_q == segment_end_q - POS_W'(2)) ? ST_CRC_WAIT : ST_RECORD_WAIT;
        end

        ST_RECORD_WAIT: begin
          if (fuse_done) begin
            word_addr_q <= word_addr_q + POS_W'(1);
            low_half_q  <= !low_half_q;
            high_q      <= fuse_rdata;
            record_q    <= {high_q, fuse_rdata};
            if (fuse_failed) begin
              state_q <= ST_BAD;
            end else if (low_half_q) begin
              state_q <= ST_APPLY;
            end else begin
              state_q <= ST_RECORD;
            end
          end
        end

        // Apply a record to its memory's entry
        ST_APPLY: begin
          state_q <= usable(record_q) ? ST_APPLY_WAIT : ST_RECORD;
        end

        ST_APPLY_WAIT: begin
          state_q <= ST_RECORD;
        end

        ST_CRC_WAIT: begin
          if (fuse_done) begin
            if (fuse_failed || fuse_rdata != crc) begin
              state_q <= ST_BAD;
            end else begin
              applied    <= applied + 8'd1;
              position_q <= segment_end_q;
              state_q    <= ST_HEADER;
            end
          end
        end

        // Start again from a cleared image, or give up with it cleared
        ST_BAD: begin
          last_failed_q <= loads_q >= limit_q;
          clear_left_q  <= (MEM_W + 1)'(NUM_MEMS);
          clear_mem_q   <= '0;
          state_q       <= ST_CLEAR;
        end

        ST_FINISH: begin
          done       <= 1'b1;
          failed     <= last_failed_q;
          loads      <= (loads_q > 4'd3) ? 2'd3 : loads_q[1:0];
          first_free <= position_q[FUSE_AW:0];
          state_q    <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Image port
  assign rd_en   = state_q == ST_APPLY && usable(record_q);
  assign rd_mem  = MEM_W'(record_q.mem);
  assign wr_en   = state_q == ST_CLEAR || state_q == ST_APPLY_WAIT;
  assign wr_mem  = (state_q == ST_CLEAR) ? clear_mem_q : MEM_W'(record_q.mem);
  assign wr_data = (state_q == ST_CLEAR) ? '0 : applied_record(rd_data, record_q);

endmodule
