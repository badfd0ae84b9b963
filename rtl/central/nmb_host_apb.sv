// Host APB slave

module nmb_host_apb
  import nmb_pkg::*;
  import nmb_cfg::*;
#(
    parameter int unsigned IRQ_W = 5
) (
    input logic clk,
    input logic rst_n,

    input  logic               psel,
    // The setup cycle is registered, so the access phase is known without
    // penable. The protocol checker asserts penable whenever a transfer is active.
    // verilator lint_off UNUSEDSIGNAL
    input  logic               penable,
    // verilator lint_on UNUSEDSIGNAL
    input  logic               pwrite,
    input  logic [PADDR_W-1:0] paddr,
    input  logic [       31:0] pwdata,
    input  logic [        3:0] pstrb,
    output logic [       31:0] prdata,
    output logic               pready,
    output logic               pslverr,

    input  status_word_t             status,
    input  logic         [IRQ_W-1:0] irq_status,
    output logic         [IRQ_W-1:0] irq_enable,
    output logic         [IRQ_W-1:0] irq_clear,
    output logic                     cmd_write,
    output logic         [     63:0] cmd_word,
    input  logic                     cmd_refused,
    input  logic                     res_available,
    input  logic         [     63:0] res_front,
    output logic                     res_pop,
    output logic                     res_hold,

    nmb_reg_if.host regs
);

  typedef enum logic [3:0] {
    ACC_ID,
    ACC_BUILD,
    ACC_CMD_LO,
    ACC_CMD_HI,
    ACC_RES_LO,
    ACC_RES_HI,
    ACC_STATUS,
    ACC_IRQ_STATUS,
    ACC_IRQ_ENABLE,
    ACC_CONFIG,
    ACC_UNMAPPED
  } access_e;

  localparam logic [31:0] BUILD_VALUE = {
    4'(SPARE_COLS), 4'(SPARE_ROWS), 8'(MAX_WIDTH), 8'(COLLARS_PER_GROUP), 8'(NUM_GROUPS)
  };

  function automatic access_e decode(logic [PADDR_W-1:0] addr);
    if (addr[1:0] != 2'b00) begin
      return ACC_UNMAPPED;
    end
    case (addr)
      REG_ID:         return ACC_ID;
      REG_BUILD:      return ACC_BUILD;
      REG_CMD_LO:     return ACC_CMD_LO;
      REG_CMD_HI:     return ACC_CMD_HI;
      REG_RES_LO:     return ACC_RES_LO;
      REG_RES_HI:     return ACC_RES_HI;
      REG_STATUS:     return ACC_STATUS;
      REG_IRQ_STATUS: return ACC_IRQ_STATUS;
      REG_IRQ_ENABLE: return ACC_IRQ_ENABLE;
      default:        return ACC_CONFIG;
    endcase
  endfunction

  // Transfer registered in its setup cycle
  logic           active;
  logic           live;
  access_e        access;
  logic           write;
  logic           strobe_ok;
  logic    [31:0] wdata;
  logic           config_wait;
  logic           res_lock;

  logic    [31:0] read_word;

  logic    [31:0] cmd_lo;
  logic    [31:0] cmd_hi;
  logic           cmd_lo_write;
  logic           enable_write;
  logic           res_lo_read;

  // Take the transfer at its setup cycle. An access phase already under way
  // when rst_n rises is taken the same way and gets one wait state.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (active) begin
      if (pready || !psel) begin
        active <= 1'b0;
      end
    end else if (psel) begin
      active <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (psel && !active) begin
      access    <= decode(paddr);
      write     <= pwrite;
      strobe_ok <= pstrb == 4'b1111;
      wdata     <= pwdata;
    end
  end

  // Wait one cycle for configuration read data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      config_wait <= 1'b0;
    end else begin
      config_wait <= regs.rd_valid;
    end
  end

  // Complete the access phase. rst_n gates it because active only clears at
  // the end of the first reset cycle, and no transfer may complete in it.
  assign live = active && rst_n;

  always_comb begin
    pready        = live;
    pslverr       = 1'b0;
    cmd_write     = 1'b0;
    cmd_lo_write  = 1'b0;
    enable_write  = 1'b0;
    irq_clear     = '0;
    res_pop       = 1'b0;
    res_lo_read   = 1'b0;
    regs.wr_valid = 1'b0;
    regs.rd_valid = 1'b0;

    if (live && write) begin
      if (!strobe_ok) begin
        pslverr = 1'b1;
      end else begin
        case (access)
          ACC_CMD_LO:     cmd_lo_write = 1'b1;
          ACC_CMD_HI: begin
            cmd_write = 1'b1;
            pslverr   = cmd_refused;
          end
          ACC_IRQ_STATUS: irq_clear = wdata[IRQ_W-1:0];
          ACC_IRQ_ENABLE: enable_write = 1'b1;
          ACC_CONFIG: begin
            regs.wr_valid = 1'b1;
            pslverr       = regs.wr_error;
          end
          default:        pslverr = 1'b1;
        endcase
      end
    end else if (live) begin
      case (access)
        ACC_RES_LO, ACC_RES_HI: begin
          if (!res_available) begin
            pslverr = 1'b1;
          end else if (access == ACC_RES_LO) begin
            res_lo_read = 1'b1;
          end else begin
            res_pop = 1'b1;
          end
        end
        ACC_CONFIG: begin
          if (!config_wait) begin
            pready        = 1'b0;
            regs.rd_valid = 1'b1;
          end else if (regs.rd_error) begin
            pslverr = 1'b1;
          end
        end
        ACC_UNMAPPED: pslverr = 1'b1;
        default: ;
      endcase
    end
  end

  // Select the read data without the reset
  always_comb begin
    read_word = '0;
    if (active && !write) begin
      case (access)
        ACC_ID:         read_word = ID_VALUE;
        ACC_BUILD:      read_word = BUILD_VALUE;
        ACC_CMD_LO:     read_word = cmd_lo;
        ACC_CMD_HI:     read_word = cmd_hi;
        ACC_STATUS:     read_word = status;
        ACC_IRQ_STATUS: read_word = 32'(irq_status);
        ACC_IRQ_ENABLE: read_word = 32'(irq_enable);
        ACC_RES_LO:     read_word = res_available ? res_front[31:0] : '0;
        ACC_RES_HI:     read_word = res_available ? res_front[63:32] : '0;
        ACC_CONFIG:     read_word = (config_wait && !regs.rd_error) ? regs.rd_data : '0;
        default:        read_word = '0;
      endcase
    end
  end

  // Gate the read data with the reset at the last level. prdata must be zero
  // from the first cycle of a reset, and the reset leaf would otherwise lead
  // every term of the read mux.
  assign prdata          = rst_n ? read_word : '0;

  // Hand every setup cycle to the configuration registers, which decode and check it there
  assign regs.setup      = psel && !active;
  assign regs.setup_addr = paddr;
  assign regs.setup_data = pwdata;

  assign cmd_word        = {wdata, cmd_lo};

  // Write the host registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_lo     <= '0;
      cmd_hi     <= '0;
      irq_enable <= '0;
    end else begin
      if (cmd_lo_write) begin
        cmd_lo <= wdata;
      end
      if (cmd_write && !cmd_refused) begin
        cmd_hi <= wdata;
      end
      if (enable_write) begin
        irq_enable <= wdata[IRQ_W-1:0];
      end
    end
  end

  // Keep the head for APB from a RES_LO read to the next transfer, so that
  // RES_LO and RES_HI read back to back always return one record even while
  // JTAG takes records.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_lock <= 1'b0;
    end else if (pready) begin
      res_lock <= res_lo_read;
    end
  end

  assign res_hold = res_lock || (live && (access == ACC_RES_LO || access == ACC_RES_HI));

endmodule
