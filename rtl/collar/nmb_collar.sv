// Memory collar

module nmb_collar
  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;
#(
    parameter int unsigned MEM = 0
) (
    input logic clk,
    input logic rst_n,
    input logic por_n,

    nmb_tbus_if.collar tbus,
    nmb_rbus_if.collar rbus,

    input  logic                 func_req,
    input  logic                 func_we,
    input  logic [   ADDR_W-1:0] func_addr,
    input  logic [MAX_WIDTH-1:0] func_wdata,
    output logic [MAX_WIDTH-1:0] func_rdata,
    output logic                 func_busy,

    output logic                 mem_ce,
    output logic                 mem_we,
    output logic [   ADDR_W-1:0] mem_addr,
    output logic [MAX_WIDTH-1:0] mem_wdata,
    input  logic [MAX_WIDTH-1:0] mem_rdata,

    output logic [SPARE_ROWS-1:0]              rep_row_en,
    output logic [SPARE_ROWS-1:0][RADDR_W-1:0] rep_row_addr,
    output logic [SPARE_COLS-1:0]              rep_col_en,
    output logic [SPARE_COLS-1:0][  BIT_W-1:0] rep_col_bit,

    input  logic chain_capture,
    input  logic chain_shift,
    input  logic chain_update,
    input  logic chain_in,
    output logic chain_out
);

  // Geometry of this memory
  localparam geom_t GEOMETRY = GEOM[MEM];
  localparam int unsigned INDEX = MEM % COLLARS_PER_GROUP;
  localparam int unsigned LATENCY = int'(GEOMETRY.latency);
  localparam int unsigned WIDTH = int'(GEOMETRY.width);
  localparam int unsigned COL_BITS = int'(GEOMETRY.col_bits);
  localparam int unsigned ROW_BITS = geom_row_bits(GEOMETRY);
  localparam int unsigned BANK_BITS = int'(GEOMETRY.bank_bits);
  localparam int unsigned USED_ADDR_W = BANK_BITS + ROW_BITS + COL_BITS;

  localparam word_t WIDTH_MASK = {MAX_WIDTH{1'b1}} >> (MAX_WIDTH - WIDTH);
  localparam logic [ADDR_W-1:0] ADDR_MASK = {ADDR_W{1'b1}} >> (ADDR_W - USED_ADDR_W);

  localparam int unsigned WAIT_W = (ENTER_WAIT > 1) ? $clog2(ENTER_WAIT) : 1;
  localparam logic [WAIT_W-1:0] WAIT_LAST = WAIT_W'(ENTER_WAIT - 1);

  // Write data slices, each with its own copy of the access selects
  localparam int unsigned SLICE_W = 16;
  localparam int unsigned SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;

  // Access selects of one slice of the access register
  typedef struct packed {
    logic access;
    logic write;
    logic exit;
  } select_t;

  // Access selects of the address register
  typedef struct packed {
    logic access;
    logic exit;
  } addr_select_t;

  // Write descriptor fields of one slice
  typedef struct packed {
    logic transparent;
    logic invert;
  } slice_desc_t;

  // One returning operation on its way to the return bus
  typedef struct packed {
    logic valid;
    rkind_e kind;
    logic access;
    desc_t desc;
    logic invert;
    tag_t tag;
  } stage_t;

  // Pack bus address fields into this memory's own address
  function automatic logic [ADDR_W-1:0] memory_address(maddr_t address);
    logic [31:0] bank;
    logic [31:0] row;
    logic [31:0] col;
    bank = 32'(address.bank) & ((32'd1 << BANK_BITS) - 1);
    row  = 32'(address.row) & ((32'd1 << ROW_BITS) - 1);
    col  = 32'(address.col) & ((32'd1 << COL_BITS) - 1);
    return ADDR_W'((bank << (ROW_BITS + COL_BITS)) | (row << COL_BITS) | col);
  endfunction

  // Slice of a data bit. Bits above the width fall in the last slice.
  function automatic int unsigned slice_of(int unsigned bit_index);
    return (bit_index / SLICE_W < SLICES) ? bit_index / SLICE_W : SLICES - 1;
  endfunction

  // Whether the expected word is the inverse of its background or saved word
  function automatic logic word_invert(pattern_e pattern, logic polarity, logic transparent,
                                       logic row_lsb, logic col_lsb);
    logic flip;
    unique case (pattern)
      PAT_CHECKER: flip = row_lsb ^ col_lsb;
      PAT_ROW:     flip = row_lsb;
      PAT_COL:     flip = col_lsb;
      default:     flip = 1'b0;
    endcase
    return polarity ^ (flip && !transparent);
  endfunction

  logic ctrl_rst_n;

  logic in_hit;
  (* keep *) top_e in_op;
  logic in_access;
  logic in_write;
  logic in_exit;
  (* keep *) select_t [SLICES-1:0] slice_select;
  (* keep *) addr_select_t addr_select;
  (* keep *) slice_desc_t [SLICES-1:0] slice_desc;
  maddr_t in_addr;
  desc_t in_desc;
  logic in_invert;
  tag_t in_tag;

  logic is_read;
  logic is_write;
  logic is_save;
  logic is_check;
  logic is_status;
  logic is_enter;
  logic is_exit;
  logic is_access;

  logic enter_wait_q;
  logic [WAIT_W-1:0] enter_count_q;
  tag_t enter_tag_q;
  logic enter_now;
  logic [WAIT_W-1:0] enter_count;
  logic grant;
  logic refuse;

  logic test_q;
  logic test_d;
  logic busy_q;
  logic dirty_q;
  logic save_refused;
  logic restore_now;
  logic [ADDR_W-1:0] save_addr_q;
  word_t save_q;

  logic acc_ce;
  logic acc_we;
  logic [ADDR_W-1:0] acc_addr;
  word_t acc_wdata;

  stage_t issue;
  stage_t stage_q[LATENCY+1];
  stage_t head;
  desc_t expect_desc;
  word_t expected;
  word_t compare_data;
  logic compare;
  word_t map_d;

  logic m_valid;
  rkind_e m_kind;
  logic m_compare;
  logic m_skipped;
  tag_t m_tag;
  word_t map_q;

  logic ret_valid;
  logic [COLLAR_W-1:0] ret_source;
  rkind_e ret_kind;
  logic ret_fail;
  word_t ret_map;
  tag_t ret_tag;

  repair_t repair_q;
  logic [REPAIR_W-1:0] shift_q;

  // Hold control state in reset when either reset is low
  assign ctrl_rst_n = rst_n & por_n;

  // Capture the forward bus. Every collar of a group registers the same
  // operation, so its register is kept apart from its copies in the other
  // collars, which lie at their own memories. The memory accesses and the exit
  // are decoded at capture, because they select the wide access register.
  // Each slice of the write data and the address take their selects and
  // descriptor fields from copies of their own, which synthesis must keep
  // apart, because one select net over the whole word missed the clock.
  logic bus_hit;
  select_t bus_select;

  assign bus_hit = tbus.valid && (tbus.target == COLLAR_W'(INDEX));
  assign bus_select.access = bus_hit && (tbus.op inside {TOP_READ, TOP_WRITE, TOP_SAVE});
  assign bus_select.write = bus_hit && (tbus.op == TOP_WRITE);
  assign bus_select.exit = bus_hit && (tbus.op == TOP_EXIT);

  always_ff @(posedge clk) begin
    if (!ctrl_rst_n) begin
      in_hit       <= 1'b0;
      in_op        <= TOP_IDLE;
      in_access    <= 1'b0;
      in_write     <= 1'b0;
      in_exit      <= 1'b0;
      slice_select <= '0;
      addr_select  <= '0;
    end else begin
      in_hit             <= bus_hit;
      in_op              <= tbus.op;
      in_access          <= bus_select.access;
      in_write           <= bus_select.write;
      in_exit            <= bus_select.exit;
      slice_select       <= {SLICES{bus_select}};
      addr_select.access <= bus_select.access;
      addr_select.exit   <= bus_select.exit;
    end
  end

  logic bus_invert;

  assign bus_invert = word_invert(
      tbus.desc.pattern,
      tbus.desc.polarity,
      tbus.desc.transparent,
      tbus.addr.row[0],
      tbus.addr.col[0]
  );

  always_ff @(posedge clk) begin
    if (bus_hit) begin
      in_addr    <= tbus.addr;
      in_desc    <= tbus.desc;
      in_invert  <= bus_invert;
      in_tag     <= tbus.tag;
      slice_desc <= {SLICES{tbus.desc.transparent, bus_invert}};
    end
  end

  // Decode the operation
  assign is_read     = in_hit && (in_op == TOP_READ);
  assign is_write    = in_write;
  assign is_save     = in_hit && (in_op == TOP_SAVE);
  assign is_check    = in_hit && (in_op == TOP_CHECK);
  assign is_status   = in_hit && (in_op == TOP_STATUS);
  assign is_enter    = in_hit && (in_op == TOP_ENTER);
  assign is_exit     = in_exit;
  assign is_access   = test_q && in_access;

  // Enter handshake
  assign enter_now   = is_enter || enter_wait_q;
  assign enter_count = enter_wait_q ? enter_count_q : '0;
  assign grant       = enter_now && (!func_req || test_q);
  assign refuse      = enter_now && !grant && (enter_count == WAIT_LAST);

  always_ff @(posedge clk) begin
    if (!ctrl_rst_n) begin
      enter_wait_q  <= 1'b0;
      enter_count_q <= '0;
    end else if (enter_now && !grant && !refuse) begin
      enter_wait_q  <= 1'b1;
      enter_count_q <= enter_count + 1'b1;
    end else begin
      enter_wait_q  <= 1'b0;
      enter_count_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (is_enter) begin
      enter_tag_q <= in_tag;
    end
  end

  // Test mode
  always_comb begin
    test_d = test_q;
    if (grant) begin
      test_d = 1'b1;
    end else if (is_exit) begin
      test_d = 1'b0;
    end
    if (!ctrl_rst_n) begin
      test_d = 1'b0;
    end
  end

  // Write the saved word back on exit and while rst_n is low. That is why
  // busy_q and the save state take por_n as their only reset.
  assign restore_now = por_n && dirty_q && (!rst_n || is_exit);

  always_ff @(posedge clk) begin
    if (!por_n) begin
      test_q <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      test_q <= test_d;
      busy_q <= test_d || restore_now;
    end
  end

  // Save state. Only a transparent write to the saved word moves the dirty flag,
  // so a write elsewhere can neither hide nor fake an inverted saved word.
  logic at_save_addr;

  assign at_save_addr = (memory_address(in_addr) == save_addr_q);

  always_ff @(posedge clk) begin
    if (!por_n) begin
      dirty_q <= 1'b0;
    end else if (restore_now) begin
      dirty_q <= 1'b0;
    end else if (rst_n && is_write && test_q && in_desc.transparent && at_save_addr) begin
      dirty_q <= in_desc.polarity;
    end
  end

  // Refuse a save read while the saved word is inverted, as it holds the only copy
  assign save_refused = is_save && dirty_q;

  always_ff @(posedge clk) begin
    if (!por_n) begin
      save_addr_q <= '0;
    end else if (rst_n && is_save && test_q && !dirty_q) begin
      save_addr_q <= memory_address(in_addr);
    end
  end

  always_ff @(posedge clk) begin
    if (!por_n) begin
      save_q <= '0;
    end else if (ctrl_rst_n && head.valid && (head.kind == RK_SAVED) && head.access) begin
      save_q <= mem_rdata & WIDTH_MASK;
    end
  end

  // Register the test access
  always_ff @(posedge clk) begin
    if (!por_n) begin
      acc_ce <= 1'b0;
      acc_we <= 1'b0;
    end else if (restore_now) begin
      acc_ce <= 1'b1;
      acc_we <= 1'b1;
    end else if (!rst_n) begin
      acc_ce <= 1'b0;
      acc_we <= 1'b0;
    end else begin
      acc_ce <= is_access && !save_refused;
      acc_we <= is_access && is_write;
    end
  end

  logic addr_restore;
  logic addr_access;

  assign addr_restore = por_n && dirty_q && (!rst_n || addr_select.exit);
  assign addr_access  = rst_n && test_q && addr_select.access;

  always_ff @(posedge clk) begin
    if (!por_n) begin
      acc_addr <= '0;
    end else if (addr_restore) begin
      acc_addr <= save_addr_q;
    end else if (addr_access) begin
      acc_addr <= memory_address(in_addr);
    end
  end

  // Generate the word background. The pattern bit and the polarity are folded
  // into one inversion flag at the input register, as for the expected word,
  // so that the address bits do not fan out to every data bit on the write path.
  desc_t background_desc;
  word_t background;

  always_comb begin
    background_desc             = in_desc;
    background_desc.pattern     = PAT_SOLID;
    background_desc.polarity    = 1'b0;
    background_desc.transparent = 1'b0;
    background_desc.signature   = 1'b0;
  end

  nmb_dgen #(
      .WIDTH(WIDTH)
  ) u_write_gen (
      .desc   (background_desc),
      .row_lsb(1'b0),
      .col_lsb(1'b0),
      .save   (save_q),
      .word   (background)
  );

  // Decode the selects of each slice
  logic [SLICES-1:0] slice_restore;
  logic [SLICES-1:0] slice_access;

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    assign slice_restore[s] = por_n && dirty_q && (!rst_n || slice_select[s].exit);
    assign slice_access[s]  = rst_n && test_q && slice_select[s].access;
  end

  // Register the write data, zero for a read
  always_ff @(posedge clk) begin
    for (int i = 0; i < MAX_WIDTH; i++) begin
      if (!por_n) begin
        acc_wdata[i] <= 1'b0;
      end else if (slice_restore[slice_of(i)]) begin
        acc_wdata[i] <= save_q[i];
      end else if (slice_access[slice_of(i)]) begin
        acc_wdata[i] <= WIDTH_MASK[i] && slice_select[slice_of(i)].write &&
            ((slice_desc[slice_of(i)].transparent ? save_q[i] : background[i]) ^
             slice_desc[slice_of(i)].invert);
      end
    end
  end

  // Select the memory master
  assign mem_ce     = busy_q ? acc_ce : func_req;
  assign mem_we     = busy_q ? acc_we : func_we;
  assign mem_addr   = busy_q ? acc_addr : (func_addr & ADDR_MASK);
  assign mem_wdata  = busy_q ? acc_wdata : (func_wdata & WIDTH_MASK);
  assign func_rdata = mem_rdata;
  assign func_busy  = busy_q;

  // Start a returning operation
  always_comb begin
    issue = '0;
    if (grant || refuse) begin
      issue.valid = 1'b1;
      issue.kind  = grant ? RK_GRANT : RK_REFUSE;
      issue.tag   = enter_wait_q ? enter_tag_q : in_tag;
    end else if (is_read || is_save || is_check || is_status || is_exit) begin
      issue.valid = 1'b1;
      issue.access = test_q && !save_refused;
      issue.desc = in_desc;
      issue.invert = in_invert;
      issue.tag = in_tag;
      unique case (1'b1)
        is_read:   issue.kind = RK_READ;
        is_save:   issue.kind = RK_SAVED;
        is_check:  issue.kind = RK_CHECK;
        is_status: issue.kind = RK_STATUS;
        default:   issue.kind = RK_EXITED;
      endcase
    end
  end

  // Delay the descriptor by the read latency
  always_ff @(posedge clk) begin
    if (!ctrl_rst_n) begin
      for (int i = 0; i <= LATENCY; i++) begin
        stage_q[i] <= '0;
      end
    end else begin
      stage_q[0] <= issue;
      for (int i = 1; i <= LATENCY; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  assign head = stage_q[LATENCY];

  // Generate the expected word. The pattern bit and the polarity are folded
  // into one inversion flag at issue, so that the address bits do not fan out
  // to every data bit in the compare cycle.
  always_comb begin
    expect_desc          = head.desc;
    expect_desc.pattern  = PAT_SOLID;
    expect_desc.polarity = head.invert;
  end

  nmb_dgen #(
      .WIDTH(WIDTH)
  ) u_expect_gen (
      .desc   (expect_desc),
      .row_lsb(1'b0),
      .col_lsb(1'b0),
      .save   (save_q),
      .word   (expected)
  );

  // Compare the read data, or the inverse of the expected word for a check. A
  // signature read compares with a zero word and never fails, so its map is the
  // read word masked to the width.
  logic signature_read;

  assign compare = head.valid &&
      ((head.kind == RK_CHECK) || ((head.kind == RK_READ) && head.access));
  assign compare_data = (head.kind == RK_CHECK) ? ~expected : mem_rdata;
  assign signature_read = (head.kind == RK_READ) && head.desc.signature;

  always_comb begin
    if (head.kind == RK_STATUS) begin
      map_d = word_t'(repair_q);
    end else if (compare) begin
      map_d = (expected ^ compare_data) & WIDTH_MASK;
    end else begin
      map_d = '0;
    end
  end

  // Mark a save that loaded nothing and an exit that found test mode already gone
  logic skipped;

  assign skipped = head.valid && !head.access &&
      ((head.kind == RK_SAVED) || (head.kind == RK_EXITED));

  always_ff @(posedge clk) begin
    if (!ctrl_rst_n) begin
      m_valid   <= 1'b0;
      m_kind    <= RK_READ;
      m_compare <= 1'b0;
      m_skipped <= 1'b0;
      m_tag     <= '0;
    end else begin
      m_valid   <= head.valid;
      m_kind    <= head.kind;
      m_compare <= compare && !signature_read;
      m_skipped <= skipped;
      m_tag     <= head.tag;
    end
  end

  always_ff @(posedge clk) begin
    map_q <= map_d;
  end

  // Reduce the fail flag and drive the return bus
  always_ff @(posedge clk) begin
    if (!ctrl_rst_n || !m_valid) begin
      ret_valid  <= 1'b0;
      ret_source <= '0;
      ret_kind   <= RK_READ;
      ret_fail   <= 1'b0;
      ret_map    <= '0;
      ret_tag    <= '0;
    end else begin
      ret_valid  <= 1'b1;
      ret_source <= COLLAR_W'(INDEX);
      ret_kind   <= m_kind;
      ret_fail   <= (m_compare && (|map_q)) || m_skipped;
      ret_map    <= map_q;
      ret_tag    <= m_tag;
    end
  end

  assign rbus.valid  = ret_valid;
  assign rbus.source = ret_source;
  assign rbus.kind   = ret_kind;
  assign rbus.fail   = ret_fail;
  assign rbus.map    = ret_map;
  assign rbus.tag    = ret_tag;

  // Repair chain segment, shifted towards bit 0
  always_ff @(posedge clk) begin
    if (!por_n) begin
      shift_q <= '0;
    end else if (chain_capture) begin
      shift_q <= repair_q;
    end else if (chain_shift) begin
      shift_q <= {chain_in, shift_q[REPAIR_W-1:1]};
    end
  end

  always_ff @(posedge clk) begin
    if (!por_n) begin
      repair_q <= '0;
    end else if (chain_update) begin
      repair_q <= shift_q;
    end
  end

  assign chain_out = shift_q[0];

  // Drive the repair port
  for (genvar s = 0; s < SPARE_ROWS; s++) begin : g_spare_row
    assign rep_row_en[s]   = repair_q.rows[s].used && !repair_q.rows[s].defective;
    assign rep_row_addr[s] = repair_q.rows[s].row;
  end

  for (genvar s = 0; s < SPARE_COLS; s++) begin : g_spare_col
    assign rep_col_en[s]  = repair_q.cols[s].used && !repair_q.cols[s].defective;
    assign rep_col_bit[s] = repair_q.cols[s].bit_index;
  end

endmodule
