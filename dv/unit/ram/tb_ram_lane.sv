// One RAM wrapper against a reference array

module tb_ram_lane #(
    parameter bit          SINGLE_PORT        = 1'b0,
    parameter int unsigned DEPTH              = 64,
    parameter int unsigned WIDTH              = 64,
    parameter int unsigned EXPECT_MACRO_DEPTH = 0,
    parameter int unsigned EXPECT_MACRO_WIDTH = 0,
    parameter int unsigned RANDOM_OPS         = 3000
) (
    input  logic        clk,
    input  logic        start,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
`ifdef NMB_RAM_MACROS
  localparam bit MACRO_BODY = 1'b1;
`else
  localparam bit MACRO_BODY = 1'b0;
`endif
  localparam bit MAPPED = MACRO_BODY && (EXPECT_MACRO_DEPTH > 0);
  localparam int unsigned HOT_ADDRESSES = 4;

  logic                     wr_en;
  logic        [ADDR_W-1:0] wr_addr;
  logic        [ WIDTH-1:0] wr_data;
  logic                     rd_en;
  logic        [ADDR_W-1:0] rd_addr;
  logic        [ WIDTH-1:0] rd_data;

  logic        [ WIDTH-1:0] reference      [        DEPTH];
  bit                       written        [        DEPTH];
  logic        [ WIDTH-1:0] expected;
  bit                       expected_known;
  int unsigned              hot            [HOT_ADDRESSES];
  int unsigned              checks;
  int unsigned              collisions;
  int unsigned              last_written;
  string                    name;
  bit                       took_macros;
  int unsigned              took_depth;
  int unsigned              took_width;
  string                    expected_body;
  string                    taken_body;

  // Device under test
  if (SINGLE_PORT) begin : g_1rw
    logic [ADDR_W-1:0] addr;

    // Give the single port the write address when writing
    assign addr = wr_en ? wr_addr : rd_addr;

    nmb_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .en     (wr_en || rd_en),
        .we     (wr_en),
        .addr   (addr),
        .wr_data(wr_data),
        .rd_data(rd_data)
    );

    // Read back which body the wrapper took
    assign took_macros = u_ram.USE_MACROS;
    assign took_depth  = u_ram.MACRO_DEPTH;
    assign took_width  = u_ram.MACRO_WIDTH;
  end else begin : g_1r1w
    nmb_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

    // Read back which body the wrapper took
    assign took_macros = u_ram.USE_MACROS;
    assign took_depth  = u_ram.MACRO_DEPTH;
    assign took_width  = u_ram.MACRO_WIDTH;
  end

  function automatic void error(string text);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %s at %0t: %s", name, $time, text);
    end
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [31:0] chunk;
    chunk = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (i % 32 == 0) chunk = $urandom();
      word[i] = chunk[i%32];
    end
    return word;
  endfunction

  // Pick an address, often a corner or a macro row boundary
  function automatic int unsigned random_address();
    if ($urandom_range(3) == 0) return hot[$urandom_range(HOT_ADDRESSES-1)];
    return $urandom_range(DEPTH - 1);
  endfunction

  // Compare the word read at the last edge, or held since
  task automatic check_output();
    checks++;
    if (expected_known && (rd_data !== expected)) begin
      error($sformatf("read data %h, expected %h", rd_data, expected));
    end
  endtask

  // Check the last edge, then drive one cycle and predict it
  task automatic cycle(bit write, int unsigned waddr, logic [WIDTH-1:0] wdata, bit read,
                       int unsigned raddr);
    @(negedge clk);
    check_output();
    wr_en   = write;
    wr_addr = ADDR_W'(waddr);
    wr_data = wdata;
    rd_en   = read;
    rd_addr = ADDR_W'(raddr);

    // Read before write, so a read of the word being written returns the old word
    if (read) begin
      expected = reference[raddr];
      expected_known = written[raddr];
    end
    if (write) begin
      reference[waddr] = wdata;
      written[waddr] = 1'b1;
      last_written = waddr;
    end
  endtask

  task automatic fill();
    for (int unsigned address = 0; address < DEPTH; address++) begin
      bit read = !SINGLE_PORT && (address > 0) && ($urandom_range(1) == 0);
      cycle(1'b1, address, random_word(), read, (address > 0) ? $urandom_range(address - 1) : 0);
    end
  endtask

  task automatic random_two_port();
    for (int unsigned op = 0; op < RANDOM_OPS; op++) begin
      int unsigned choice = $urandom_range(7);
      int unsigned waddr = random_address();
      int unsigned raddr = random_address();
      bit write = $urandom_range(1);
      bit read = $urandom_range(2) != 0;
      case (choice)
        0: begin
          raddr = waddr;
          write = 1'b1;
          read  = 1'b1;
          collisions++;
        end
        1: begin
          raddr = last_written;
          read  = 1'b1;
        end
        2: begin
          read = 1'b0;
        end
        default: ;
      endcase
      cycle(write, waddr, random_word(), read, raddr);
    end
  endtask

  task automatic random_single_port();
    for (int unsigned op = 0; op < RANDOM_OPS; op++) begin
      int unsigned choice = $urandom_range(7);
      int unsigned address = random_address();
      case (choice)
        0, 1, 2: cycle(1'b1, address, random_word(), 1'b0, 0);
        3: cycle(1'b0, 0, random_word(), 1'b1, last_written);
        4: cycle(1'b0, 0, random_word(), 1'b0, 0);
        default: cycle(1'b0, 0, random_word(), 1'b1, address);
      endcase
    end
  endtask

  // Read every word once more
  task automatic sweep();
    for (int unsigned address = 0; address < DEPTH; address++) begin
      cycle(1'b0, 0, random_word(), 1'b1, address);
    end
    cycle(1'b0, 0, random_word(), 1'b0, 0);
    cycle(1'b0, 0, random_word(), 1'b0, 0);
  endtask

  initial begin
    name = $sformatf("%s %0dx%0d", SINGLE_PORT ? string'("1rw") : string'("1r1w"), DEPTH, WIDTH);
    done = 1'b0;
    errors = 0;
    checks = 0;
    collisions = 0;
    last_written = 0;
    expected_known = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    hot[0] = 0;
    hot[1] = DEPTH - 1;
    hot[2] = (EXPECT_MACRO_DEPTH > 0 && EXPECT_MACRO_DEPTH < DEPTH) ? EXPECT_MACRO_DEPTH - 1 :
        DEPTH / 2;
    hot[3] = (EXPECT_MACRO_DEPTH > 0 && EXPECT_MACRO_DEPTH < DEPTH) ? EXPECT_MACRO_DEPTH :
        DEPTH / 2 + 1;
    wait (start);

    // Check which body the wrapper took
    expected_body = MAPPED ? $sformatf("%0dx%0d macros", EXPECT_MACRO_DEPTH, EXPECT_MACRO_WIDTH) :
        "flops";
    taken_body = took_macros ? $sformatf("%0dx%0d macros", took_depth, took_width) : "flops";
    if (taken_body != expected_body) begin
      error($sformatf("expected %s, found %s", expected_body, taken_body));
    end

    fill();
    if (SINGLE_PORT) begin
      random_single_port();
    end else begin
      random_two_port();
    end
    sweep();

    $display("%s: %s, %0d checks, %0d read-during-write, %0d errors", name, taken_body, checks,
             collisions, errors);
    done = 1'b1;
  end

endmodule
