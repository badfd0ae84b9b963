// Two-port RAM wrapper

module nmb_ram_1r1w #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // Largest array that synthesis builds from flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Platform register files
  localparam int unsigned RF_64X64 = 0;
  localparam int unsigned RF_128X64 = 1;
  localparam int unsigned RF_32X46 = 2;
  localparam int unsigned MACRO_KINDS = RF_32X46 + 1;

  // Placement halo on both sides of a macro together, in nm
  localparam longint unsigned HALOS_NM = 4000;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      RF_64X64:  return 64;
      RF_128X64: return 128;
      default:   return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      RF_64X64:  return 64;
      RF_128X64: return 64;
      default:   return 46;
    endcase
  endfunction

  // Placed area in nm2, the LEF outline grown by the halos
  function automatic longint unsigned macro_area(int unsigned kind);
    case (kind)
      RF_64X64:  return (64'd8360 + HALOS_NM) * (64'd28000 + HALOS_NM);
      RF_128X64: return (64'd8360 + HALOS_NM) * (64'd33600 + HALOS_NM);
      default:   return (64'd6080 + HALOS_NM) * (64'd16800 + HALOS_NM);
    endcase
  endfunction

  // Pick the macro whose tiling takes the least area with its halos
  function automatic int unsigned best_macro();
    longint unsigned best_area = 0;
    int unsigned best = 0;
    for (int unsigned kind = 0; kind < MACRO_KINDS; kind++) begin
      int unsigned rows = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
      int unsigned cols = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
      longint unsigned area = 64'(rows) * 64'(cols) * macro_area(kind);
      if (kind == 0 || area < best_area) begin
        best_area = area;
        best = kind;
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO = best_macro();
  localparam int unsigned MACRO_DEPTH = macro_depth(MACRO);
  localparam int unsigned MACRO_WIDTH = macro_width(MACRO);
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

  // Select the macro body for synthesis and macro simulation
`ifdef NMB_RAM_MACROS
  localparam bit MACROS_ALLOWED = 1'b1;
`else
  localparam bit MACROS_ALLOWED = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_ALLOWED && (DEPTH * WIDTH > FLOP_MAX_BITS);

  if (USE_MACROS) begin : g_macro
    localparam int unsigned TILED_W = COLS * MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned ROW_SLOTS = 1 << ROW_W;
    localparam int unsigned UPPER_W = (ADDR_W > MACRO_AW) ? ADDR_W - MACRO_AW : 1;

    logic [UPPER_W-1:0] wr_upper;
    logic [UPPER_W-1:0] rd_upper;
    logic [MACRO_AW-1:0] wr_lower;
    logic [MACRO_AW-1:0] rd_lower;
    logic [TILED_W-1:0] wr_word;
    logic [ROWS-1:0] wr_row_en;
    logic [ROWS-1:0] rd_row_en;
    logic [ROW_SLOTS-1:0][TILED_W-1:0] row_word;
    logic rd_taken;
    logic [ROW_W-1:0] rd_row;
    logic [WIDTH-1:0] rd_held;

    // Split the addresses into macro row and word
    if (ADDR_W > MACRO_AW) begin : g_rows
      assign wr_upper = wr_addr[ADDR_W-1:MACRO_AW];
      assign rd_upper = rd_addr[ADDR_W-1:MACRO_AW];
    end else begin : g_one_row
      assign wr_upper = '0;
      assign rd_upper = '0;
    end

    assign wr_lower = MACRO_AW'(wr_addr);
    assign rd_lower = MACRO_AW'(rd_addr);
    assign wr_word  = TILED_W'(wr_data);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign wr_row_en[row] = wr_en && (wr_upper == UPPER_W'(row));
      assign rd_row_en[row] = rd_en && (rd_upper == UPPER_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (MACRO)
          RF_64X64: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (wr_row_en[row]),
                .waddr_in (wr_lower),
                .wdata_in (wr_word[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (rd_row_en[row]),
                .raddr_in (rd_lower),
                .rdata_out(row_word[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          RF_128X64: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (wr_row_en[row]),
                .waddr_in (wr_lower),
                .wdata_in (wr_word[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (rd_row_en[row]),
                .raddr_in (rd_lower),
                .rdata_out(row_word[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          RF_32X46: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (wr_row_en[row]),
                .waddr_in (wr_lower),
                .wdata_in (wr_word[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (rd_row_en[row]),
                .raddr_in (rd_lower),
                .rdata_out(row_word[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        endcase
      end
    end

    // Tie off the row slots past the last macro row, so that a read of an
    // unused address gives zero and not an undefined value in the netlist
    for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_unused_row
      assign row_word[row] = '0;
    end

    // Note whether a read took place, and in which row
    always_ff @(posedge clk) begin
      rd_taken <= rd_en;
      rd_row   <= ROW_W'(rd_upper);
    end

    // Hold the last word read. The macro output is undefined after an edge
    // without a read, so the wrapper keeps its own copy to give rd_data the
    // behavioral body's hold.
    assign rd_data = rd_taken ? WIDTH'(row_word[rd_row]) : rd_held;

    always_ff @(posedge clk) begin
      rd_held <= rd_data;
    end
  end else begin : g_flop
    logic [WIDTH-1:0] array[DEPTH];

    // Write port
    always_ff @(posedge clk) begin
      if (wr_en) begin
        array[wr_addr] <= wr_data;
      end
    end

    // Read port, one cycle. A read and a write of one address at the same edge
    // return the old word, so a caller that needs the new one must forward it.
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= array[rd_addr];
      end
    end
  end

endmodule
