// Repair unit

module nmb_repair
  import nmb_pkg::*;
  import nmb_cfg::*;
#(
    // Register stages between the chain commands and the collars
    parameter int unsigned CTRL_STAGES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic por_n,

    nmb_repair_if.repair repair,

    // Repair chain
    output logic chain_capture,
    output logic chain_shift,
    output logic chain_update,
    output logic chain_out,
    input  logic chain_in,

    // eFuse array
    output logic [FUSE_AW-1:0] fuse_addr,
    output logic [        3:0] fuse_bit,
    output logic               fuse_prog,
    output logic               fuse_sense,
    input  logic [FUSE_DW-1:0] fuse_rdata,

    // Timing registers and status
    input logic [15:0] fuse_prog_time,
    input logic [15:0] fuse_sense_time,
    input logic [7:0] fuse_retry,
    output reg_fuse_status_t fuse_status,

    output logic repair_ready,
    output logic repair_error
);

  localparam logic [1:0] MODE_SELECTED = 2'd0;
  localparam logic [1:0] MODE_ALL = 2'd1;
  localparam logic [1:0] MODE_REBUILD = 2'd2;

  typedef enum logic [2:0] {
    ST_START,
    ST_IDLE,
    ST_SHIFT,
    ST_PROGRAM,
    ST_LOAD,
    ST_LOAD_SHIFT,
    ST_REBUILD
  } state_e;

  state_e state_q;
  logic started_q;
  logic commanded_q;
  logic open_q;
  logic abort_q;
  logic image_valid_q;
  logic [15:0] prog_time_q;
  logic [15:0] sense_time_q;
  logic [3:0] pulse_limit_q;
  logic op_fire;
  logic abort_now;

  // Sequence handshakes
  logic chain_start;
  logic [1:0] chain_mode;
  logic chain_done;
  logic chain_error;
  logic chain_aborted;
  logic program_start;
  logic program_done;
  rcode_e program_code;
  logic [7:0] program_records;
  logic [FUSE_AW:0] program_free;
  logic load_start;
  logic load_done;
  logic load_failed;
  logic [7:0] load_applied;
  logic [7:0] load_skipped;
  logic [1:0] load_loads;
  logic [FUSE_AW:0] load_free;
  logic load_failed_q;
  logic [7:0] load_applied_q;
  logic [7:0] load_skipped_q;
  logic [1:0] load_loads_q;
  logic [FUSE_AW:0] load_free_q;

  // Report of the fuse commands, in the completion payload
  fuse_program_info_t program_info;
  fuse_load_info_t load_info;

  always_comb begin
    program_info = '0;
    program_info.records = program_records;
    program_info.free_word = program_free;
    load_info = '0;
    load_info.applied = load_applied_q;
    load_info.skipped = load_skipped_q;
    load_info.loads = load_loads_q;
    load_info.free_word = load_free_q;
  end

  // Image ports of the sequences
  logic seq_rd_en;
  logic [MEM_W-1:0] seq_rd_mem;
  image_t seq_rd_data;
  logic seq_wr_en;
  logic [MEM_W-1:0] seq_wr_mem;
  image_t seq_wr_data;
  logic chain_rd_en;
  logic [MEM_W-1:0] chain_rd_mem;
  logic chain_wr_en;
  logic [MEM_W-1:0] chain_wr_mem;
  image_t chain_wr_data;
  logic program_rd_en;
  logic [MEM_W-1:0] program_rd_mem;
  logic program_wr_en;
  logic [MEM_W-1:0] program_wr_mem;
  image_t program_wr_data;
  logic load_rd_en;
  logic [MEM_W-1:0] load_rd_mem;
  logic load_wr_en;
  logic [MEM_W-1:0] load_wr_mem;
  image_t load_wr_data;

  // Fuse port requests of the sequences
  logic fuse_read_req;
  logic fuse_prog_req;
  logic [FUSE_AW-1:0] fuse_req_addr;
  logic [3:0] fuse_req_bit;
  logic fuse_req_abort;
  logic fuse_done;
  logic fuse_failed;
  logic [FUSE_DW-1:0] fuse_word;
  logic program_read;
  logic program_prog;
  logic [FUSE_AW-1:0] program_addr;
  logic [3:0] program_bit;
  logic program_abort;
  logic load_read;
  logic [FUSE_AW-1:0] load_addr;

  assign op_fire   = repair.op_valid && open_q;
  assign abort_now = repair.abort && (op_fire || commanded_q);

  // Start-up, operations and completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q          <= ST_START;
      started_q        <= 1'b0;
      commanded_q      <= 1'b0;
      open_q           <= 1'b0;
      abort_q          <= 1'b0;
      prog_time_q      <= '0;
      sense_time_q     <= '0;
      pulse_limit_q    <= '0;
      repair_ready     <= 1'b0;
      repair_error     <= 1'b0;
      load_failed_q    <= 1'b0;
      load_applied_q   <= '0;
      load_skipped_q   <= '0;
      load_loads_q     <= '0;
      load_free_q      <= '0;
      fuse_status      <= '0;
      repair.done      <= 1'b0;
      repair.done_code <= RC_OK;
      repair.done_info <= '0;
    end else begin
      repair.done <= 1'b0;
      if (abort_now) begin
        abort_q <= 1'b1;
      end

      // Sample the timing registers at every start
      if (state_q == ST_START || op_fire) begin
        prog_time_q   <= fuse_prog_time;
        sense_time_q  <= fuse_sense_time;
        pulse_limit_q <= fuse_retry[3:0];
      end

      case (state_q)
        ST_START: begin
          commanded_q <= 1'b0;
          state_q     <= image_valid_q ? ST_REBUILD : ST_LOAD;
        end

        ST_IDLE: begin
          if (op_fire) begin
            open_q      <= 1'b0;
            commanded_q <= 1'b1;
            case (repair.op)
              RO_SHIFT:        state_q <= ST_SHIFT;
              RO_FUSE_PROGRAM: state_q <= ST_PROGRAM;
              default: begin
                repair_ready <= 1'b0;
                state_q      <= ST_LOAD;
              end
            endcase
          end
        end

        ST_SHIFT: begin
          if (chain_done) begin
            repair.done <= 1'b1;
            repair.done_code <= chain_aborted ? RC_ABORTED : (chain_error ? RC_CHAIN_ERROR : RC_OK);
            repair.done_info <= '0;
            commanded_q <= 1'b0;
            open_q <= 1'b1;
            abort_q <= 1'b0;
            state_q <= ST_IDLE;
          end
        end

        ST_PROGRAM: begin
          if (program_done) begin
            repair.done                <= 1'b1;
            repair.done_code           <= program_code;
            repair.done_info           <= program_info;
            fuse_status.free_word      <= program_free;
            fuse_status.program_failed <= program_code == RC_FUSE_ERROR;
            commanded_q                <= 1'b0;
            open_q                     <= 1'b1;
            abort_q                    <= 1'b0;
            state_q                    <= ST_IDLE;
          end
        end

        // Load the fuses, then shift the result into the chain
        ST_LOAD: begin
          if (load_done) begin
            load_failed_q  <= load_failed;
            load_applied_q <= load_applied;
            load_skipped_q <= load_skipped;
            load_loads_q   <= load_loads;
            load_free_q    <= load_free;
            state_q        <= ST_LOAD_SHIFT;
          end
        end

        ST_LOAD_SHIFT: begin
          if (chain_done) begin
            repair_ready            <= 1'b1;
            repair_error            <= load_failed_q;
            fuse_status.free_word   <= load_free_q;
            fuse_status.load_failed <= load_failed_q;
            fuse_status.loads       <= load_loads_q;
            fuse_status.skipped     <= load_skipped_q;
            fuse_status.applied     <= load_applied_q;
            repair.done             <= commanded_q;
            repair.done_code        <= load_failed_q ? RC_FUSE_ERROR : RC_OK;
            repair.done_info        <= load_info;
            started_q               <= 1'b1;
            commanded_q             <= 1'b0;
            open_q                  <= 1'b1;
            abort_q                 <= 1'b0;
            state_q                 <= ST_IDLE;
          end
        end

        ST_REBUILD: begin
          if (chain_done) begin
            repair_ready <= 1'b1;
            started_q    <= 1'b1;
            open_q       <= 1'b1;
            state_q      <= ST_IDLE;
          end
        end

        default: state_q <= ST_START;
      endcase
    end
  end

  // Only a completed load makes the RAM's image worth rebuilding after rst_n
  always_ff @(posedge clk) begin
    if (!por_n) begin
      image_valid_q <= 1'b0;
    end else if (rst_n) begin
      if (state_q == ST_LOAD) begin
        image_valid_q <= 1'b0;
      end else if (state_q == ST_LOAD_SHIFT && chain_done) begin
        image_valid_q <= 1'b1;
      end
    end
  end

  assign repair.ready = started_q;
  assign repair.error = repair_error;
  assign repair.rd_ready = open_q;
  assign repair.wr_ready = open_q;
  assign repair.op_ready = open_q;

  // Sequence starts
  assign chain_start   = (state_q == ST_START && image_valid_q)
      || (state_q == ST_IDLE && op_fire && repair.op == RO_SHIFT)
      || (state_q == ST_LOAD && load_done);
  assign chain_mode    = (state_q == ST_START) ? MODE_REBUILD
                       : (state_q == ST_LOAD) ? MODE_ALL : MODE_SELECTED;
  assign program_start = state_q == ST_IDLE && op_fire && repair.op == RO_FUSE_PROGRAM;
  assign load_start    = (state_q == ST_START && !image_valid_q)
      || (state_q == ST_IDLE && op_fire && repair.op == RO_FUSE_LOAD);

  // Image RAM
  nmb_repair_image u_image (
      .clk               (clk),
      .rst_n             (rst_n),
      .open              (open_q),
      .host_rd_valid     (repair.rd_valid),
      .host_rd_mem       (repair.rd_mem),
      .host_rd_data_valid(repair.rd_data_valid),
      .host_rd_data      (repair.rd_data),
      .host_wr_valid     (repair.wr_valid),
      .host_wr_mem       (repair.wr_mem),
      .host_wr_data      (repair.wr_data),
      .seq_rd_en         (seq_rd_en),
      .seq_rd_mem        (seq_rd_mem),
      .seq_rd_data       (seq_rd_data),
      .seq_wr_en         (seq_wr_en),
      .seq_wr_mem        (seq_wr_mem),
      .seq_wr_data       (seq_wr_data)
  );

  // Give the image and the fuse port to the running sequence
  always_comb begin
    case (state_q)
      ST_PROGRAM: begin
        seq_rd_en   = program_rd_en;
        seq_rd_mem  = program_rd_mem;
        seq_wr_en   = program_wr_en;
        seq_wr_mem  = program_wr_mem;
        seq_wr_data = program_wr_data;
      end
      ST_LOAD: begin
        seq_rd_en   = load_rd_en;
        seq_rd_mem  = load_rd_mem;
        seq_wr_en   = load_wr_en;
        seq_wr_mem  = load_wr_mem;
        seq_wr_data = load_wr_data;
      end
      default: begin
        seq_rd_en   = chain_rd_en;
        seq_rd_mem  = chain_rd_mem;
        seq_wr_en   = chain_wr_en;
        seq_wr_mem  = chain_wr_mem;
        seq_wr_data = chain_wr_data;
      end
    endcase
  end

  always_comb begin
    if (state_q == ST_PROGRAM) begin
      fuse_read_req  = program_read;
      fuse_prog_req  = program_prog;
      fuse_req_addr  = program_addr;
      fuse_req_bit   = program_bit;
      fuse_req_abort = program_abort;
    end else begin
      fuse_read_req  = load_read;
      fuse_prog_req  = 1'b0;
      fuse_req_addr  = load_addr;
      fuse_req_bit   = '0;
      fuse_req_abort = 1'b0;
    end
  end

  nmb_repair_chain #(
      .CTRL_STAGES(CTRL_STAGES)
  ) u_chain (
      .clk          (clk),
      .rst_n        (rst_n),
      .mode         (chain_mode),
      .hold         (repair.hold),
      .start        (chain_start),
      .abort        (abort_q || abort_now),
      .done         (chain_done),
      .chain_error  (chain_error),
      .aborted      (chain_aborted),
      .rd_en        (chain_rd_en),
      .rd_mem       (chain_rd_mem),
      .rd_data      (seq_rd_data),
      .wr_en        (chain_wr_en),
      .wr_mem       (chain_wr_mem),
      .wr_data      (chain_wr_data),
      .chain_capture(chain_capture),
      .chain_shift  (chain_shift),
      .chain_update (chain_update),
      .chain_out    (chain_out),
      .chain_in     (chain_in)
  );

  nmb_repair_program u_program (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (program_start),
      .abort      (abort_q || abort_now),
      .done       (program_done),
      .code       (program_code),
      .records    (program_records),
      .first_free (program_free),
      .rd_en      (program_rd_en),
      .rd_mem     (program_rd_mem),
      .rd_data    (seq_rd_data),
      .wr_en      (program_wr_en),
      .wr_mem     (program_wr_mem),
      .wr_data    (program_wr_data),
      .fuse_read  (program_read),
      .fuse_prog  (program_prog),
      .fuse_addr  (program_addr),
      .fuse_bit   (program_bit),
      .fuse_abort (program_abort),
      .fuse_done  (fuse_done),
      .fuse_failed(fuse_failed),
      .fuse_rdata (fuse_word)
  );

  nmb_repair_load u_load (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (load_start),
      .load_limit (fuse_retry[7:4]),
      .done       (load_done),
      .failed     (load_failed),
      .applied    (load_applied),
      .skipped    (load_skipped),
      .loads      (load_loads),
      .first_free (load_free),
      .rd_en      (load_rd_en),
      .rd_mem     (load_rd_mem),
      .rd_data    (seq_rd_data),
      .wr_en      (load_wr_en),
      .wr_mem     (load_wr_mem),
      .wr_data    (load_wr_data),
      .fuse_read  (load_read),
      .fuse_addr  (load_addr),
      .fuse_done  (fuse_done),
      .fuse_failed(fuse_failed),
      .fuse_rdata (fuse_word)
  );

  nmb_repair_fuse u_fuse (
      .clk        (clk),
      .rst_n      (rst_n),
      .prog_time  (prog_time_q),
      .sense_time (sense_time_q),
      .pulse_limit(pulse_limit_q),
      .read_req   (fuse_read_req),
      .prog_req   (fuse_prog_req),
      .req_addr   (fuse_req_addr),
      .req_bit    (fuse_req_bit),
      .abort      (fuse_req_abort),
      .done       (fuse_done),
      .failed     (fuse_failed),
      .rdata      (fuse_word),
      .fuse_addr  (fuse_addr),
      .fuse_bit   (fuse_bit),
      .fuse_prog  (fuse_prog),
      .fuse_sense (fuse_sense),
      .fuse_rdata (fuse_rdata)
  );

endmodule
