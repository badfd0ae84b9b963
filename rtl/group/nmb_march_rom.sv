// March algorithm ROM

module nmb_march_rom
  import nmb_pkg::*;
(
    input  alg_e                  alg,
    input  logic   [UCODE_AW-1:0] index,
    output instr_t                instr
);

  localparam mop_t R0 = '{write: 1'b0, polarity: 1'b0};
  localparam mop_t R1 = '{write: 1'b0, polarity: 1'b1};
  localparam mop_t W0 = '{write: 1'b1, polarity: 1'b0};
  localparam mop_t W1 = '{write: 1'b1, polarity: 1'b1};

  // Build a solid, row-fast element without complement
  function automatic instr_t element(order_e order, int unsigned count, mop_t op0, mop_t op1,
                                     logic last);
    instr_t e;
    e          = '0;
    e.order    = order;
    e.pattern  = PAT_SOLID;
    e.op_count = 2'(count - 1);
    e.ops[0]   = op0;
    e.ops[1]   = op1;
    e.last     = last;
    return e;
  endfunction

  function automatic instr_t pause_element();
    instr_t e;
    e       = '0;
    e.pause = 1'b1;
    return e;
  endfunction

  always_comb begin
    instr = element(ORD_EITHER, 1, R0, R0, 1'b1);
    case (alg)

      // March C
      ALG_MARCH_C: begin
        case (index)
          5'd0: instr = element(ORD_EITHER, 1, W0, W0, 1'b0);
          5'd1: instr = element(ORD_UP, 2, R0, W1, 1'b0);
          5'd2: instr = element(ORD_UP, 2, R1, W0, 1'b0);
          5'd3: instr = element(ORD_DOWN, 2, R0, W1, 1'b0);
          5'd4: instr = element(ORD_DOWN, 2, R1, W0, 1'b0);
          default: instr = element(ORD_EITHER, 1, R0, R0, 1'b1);
        endcase
      end

      // 9N March with its retention part
      ALG_MARCH_9N: begin
        case (index)
          5'd0: instr = element(ORD_EITHER, 1, W0, W0, 1'b0);
          5'd1: instr = element(ORD_UP, 2, R0, W1, 1'b0);
          5'd2: instr = element(ORD_UP, 2, R1, W0, 1'b0);
          5'd3: instr = element(ORD_DOWN, 2, R0, W1, 1'b0);
          5'd4: instr = element(ORD_DOWN, 2, R1, W0, 1'b0);
          5'd5: instr = pause_element();
          5'd6: instr = element(ORD_UP, 2, R0, W1, 1'b0);
          5'd7: instr = pause_element();
          default: instr = element(ORD_UP, 1, R1, R1, 1'b1);
        endcase
      end

      // Transparent March C
      ALG_TRANSPARENT: begin
        case (index)
          5'd0: instr = element(ORD_UP, 2, R0, W1, 1'b0);
          5'd1: instr = element(ORD_UP, 2, R1, W0, 1'b0);
          5'd2: instr = element(ORD_DOWN, 2, R0, W1, 1'b0);
          5'd3: instr = element(ORD_DOWN, 2, R1, W0, 1'b0);
          default: instr = element(ORD_UP, 1, R0, R0, 1'b1);
        endcase
      end

      default: instr = element(ORD_EITHER, 1, R0, R0, 1'b1);
    endcase
  end

endmodule
