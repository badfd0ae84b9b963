// Single-port RAM wrapper

module nmb_ram_1rw #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

  // Largest array that synthesis builds from flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Platform single-port RAMs
  localparam int unsigned SP_512X8 = 0;
  localparam int unsigned SP_256X32 = 1;
  localparam int unsigned SP_128X64 = 2;
  localparam int unsigned SP_256X64 = 3;
  localparam int unsigned SP_256X128 = 4;
  localparam int unsigned SP_256X256 = 5;
  localparam int unsigned SP_64X256 = 6;
  localparam int unsigned SP_2048X39 = 7;
  localparam int unsigned MACRO_KINDS = SP_2048X39 + 1;

  // Placement halo on both sides of a macro together, in nm
  localparam longint unsigned HALOS_NM = 4000;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      SP_512X8: return 512;
      SP_256X32: return 256;
      SP_128X64: return 128;
      SP_256X64: return 256;
      SP_256X128: return 256;
      SP_256X256: return 256;
      SP_64X256: return 64;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      SP_512X8: return 8;
      SP_256X32: return 32;
      SP_128X64: return 64;
      SP_256X64: return 64;
      SP_256X128: return 128;
      SP_256X256: return 256;
      SP_64X256: return 256;
      default: return 39;
    endcase
  endfunction

  // Placed area in nm2, the LEF outline grown by the halos
  function automatic longint unsigned macro_area(int unsigned kind);
    case (kind)
      SP_512X8: return (64'd4180 + HALOS_NM) * (64'd42000 + HALOS_NM);
      SP_256X32: return (64'd8360 + HALOS_NM) * (64'd42000 + HALOS_NM);
      SP_128X64: return (64'd16720 + HALOS_NM) * (64'd21600 + HALOS_NM);
      SP_256X64: return (64'd16720 + HALOS_NM) * (64'd42000 + HALOS_NM);
      SP_256X128: return (64'd16720 + HALOS_NM) * (64'd84000 + HALOS_NM);
      SP_256X256: return (64'd33250 + HALOS_NM) * (64'd84000 + HALOS_NM);
      SP_64X256: return (64'd33250 + HALOS_NM) * (64'd46800 + HALOS_NM);
      default: return (64'd20330 + HALOS_NM) * (64'd166600 + HALOS_NM);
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

    logic [UPPER_W-1:0] upper;
    logic [MACRO_AW-1:0] lower;
    logic [TILED_W-1:0] wr_word;
    logic [ROWS-1:0] row_en;
    logic [ROW_SLOTS-1:0][TILED_W-1:0] row_word;
    logic rd_taken;
    logic [ROW_W-1:0] rd_row;
    logic [WIDTH-1:0] rd_held;

    // Split the address into macro row and word
    if (ADDR_W > MACRO_AW) begin : g_rows
      assign upper = addr[ADDR_W-1:MACRO_AW];
    end else begin : g_one_row
      assign upper = '0;
    end

    assign lower   = MACRO_AW'(addr);
    assign wr_word = TILED_W'(wr_data);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign row_en[row] = en && (upper == UPPER_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (MACRO)
          SP_512X8: begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(lower),
                .wd_in  (wr_word[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_word[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SP_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(lower),
                .wd_in  (wr_word[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_word[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SP_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(lower),
                .wd_in  (wr_word[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_word[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SP_256X64: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(lower),
                .wd_in  (wr_word[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_word[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SP_256X128: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(lower),
                .wd_in  (wr_word[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_word[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SP_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(lower),
                .wd_in  (wr_word[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_word[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SP_64X256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(lower),
                .wd_in  (wr_word[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_word[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          SP_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en[row]),
                .we_in  (we),
                .addr_in(lower),
                .wd_in  (wr_word[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_word[row][col*MACRO_WIDTH+:MACRO_WIDTH])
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
      rd_taken <= en && !we;
      rd_row   <= ROW_W'(upper);
    end

    // Hold the last word read. The macro output is undefined after a write or
    // an idle edge, so the wrapper keeps its own copy to give rd_data the
    // behavioral body's hold.
    assign rd_data = rd_taken ? WIDTH'(row_word[rd_row]) : rd_held;

    always_ff @(posedge clk) begin
      rd_held <= rd_data;
    end
  end else begin : g_flop
    logic [WIDTH-1:0] array[DEPTH];

    // Access the array, read data one cycle later. A write leaves rd_data as it was.
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          array[addr] <= wr_data;
        end else begin
          rd_data <= array[addr];
        end
      end
    end
  end

endmodule
