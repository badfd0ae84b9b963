// Collar ownership proof harness

module nmb_collar_formal
  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;
#(
    parameter int unsigned MEM = 9
) (
    input logic clk,
    input logic rst_n,
    input logic por_n,

    input logic                  bus_valid,
    input logic   [COLLAR_W-1:0] bus_target,
    input top_e                  bus_op,
    input maddr_t                bus_addr,
    input desc_t                 bus_desc,
    input tag_t                  bus_tag,

    input logic                 func_req,
    input logic                 func_we,
    input logic [   ADDR_W-1:0] func_addr,
    input logic [MAX_WIDTH-1:0] func_wdata,
    input logic [MAX_WIDTH-1:0] mem_rdata,

    input logic chain_capture,
    input logic chain_shift,
    input logic chain_update,
    input logic chain_in
);

  localparam geom_t GEOMETRY = GEOM[MEM];
  localparam int unsigned INDEX = MEM % COLLARS_PER_GROUP;
  localparam int unsigned LATENCY = int'(GEOMETRY.latency);
  localparam int unsigned COL_BITS = int'(GEOMETRY.col_bits);
  localparam int unsigned ROW_BITS = geom_row_bits(GEOMETRY);
  localparam int unsigned BANK_BITS = int'(GEOMETRY.bank_bits);
  localparam int unsigned USED_ADDR_W = BANK_BITS + ROW_BITS + COL_BITS;
  localparam logic [ADDR_W-1:0] ADDR_MASK = {ADDR_W{1'b1}} >> (ADDR_W - USED_ADDR_W);
  localparam word_t WIDTH_MASK = {MAX_WIDTH{1'b1}} >> (MAX_WIDTH - int'(GEOMETRY.width));
  localparam int unsigned COUNT_W = $clog2(ENTER_WAIT + 1);

  // Pack the bus address fields as {bank, row, column} at the low bits
  function automatic logic [ADDR_W-1:0] packed_address(maddr_t address);
    logic [ADDR_W-1:0] column;
    logic [ADDR_W-1:0] row;
    logic [ADDR_W-1:0] bank;
    column = ADDR_W'(address.col) & ~({ADDR_W{1'b1}} << COL_BITS);
    row    = ADDR_W'(address.row) & ~({ADDR_W{1'b1}} << ROW_BITS);
    bank   = ADDR_W'(address.bank) & ~({ADDR_W{1'b1}} << BANK_BITS);
    return (bank << (ROW_BITS + COL_BITS)) | (row << COL_BITS) | column;
  endfunction

  nmb_tbus_if tbus ();
  nmb_rbus_if rbus ();

  assign tbus.valid  = bus_valid;
  assign tbus.target = bus_target;
  assign tbus.op     = bus_op;
  assign tbus.addr   = bus_addr;
  assign tbus.desc   = bus_desc;
  assign tbus.tag    = bus_tag;

  logic [MAX_WIDTH-1:0] func_rdata;
  logic func_busy;
  logic mem_ce;
  logic mem_we;
  logic [ADDR_W-1:0] mem_addr;
  logic [MAX_WIDTH-1:0] mem_wdata;
  logic [SPARE_ROWS-1:0] rep_row_en;
  logic [SPARE_ROWS-1:0][RADDR_W-1:0] rep_row_addr;
  logic [SPARE_COLS-1:0] rep_col_en;
  logic [SPARE_COLS-1:0][BIT_W-1:0] rep_col_bit;
  logic chain_out;

  nmb_collar #(
      .MEM(MEM)
  ) u_collar (
      .clk          (clk),
      .rst_n        (rst_n),
      .por_n        (por_n),
      .tbus         (tbus.collar),
      .rbus         (rbus.collar),
      .func_req     (func_req),
      .func_we      (func_we),
      .func_addr    (func_addr),
      .func_wdata   (func_wdata),
      .func_rdata   (func_rdata),
      .func_busy    (func_busy),
      .mem_ce       (mem_ce),
      .mem_we       (mem_we),
      .mem_addr     (mem_addr),
      .mem_wdata    (mem_wdata),
      .mem_rdata    (mem_rdata),
      .rep_row_en   (rep_row_en),
      .rep_row_addr (rep_row_addr),
      .rep_col_en   (rep_col_en),
      .rep_col_bit  (rep_col_bit),
      .chain_capture(chain_capture),
      .chain_shift  (chain_shift),
      .chain_update (chain_update),
      .chain_in     (chain_in),
      .chain_out    (chain_out)
  );

  // Start in power-on reset
  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    checking <= 1'b1;
  end

  always_comb begin
    if (!checking) assume (!por_n && !rst_n);
  end

  // Hold rst_n low for at least two cycles
  logic rst_n_q = 1'b0;
  logic rst_fell_q = 1'b0;

  always_ff @(posedge clk) begin
    rst_n_q    <= rst_n;
    rst_fell_q <= rst_n_q && !rst_n;
  end

  always_comb begin
    if (rst_fell_q) assume (!rst_n);
  end

  // Hold a functional request and its fields while func_busy is high
  logic held_q = 1'b0;
  logic held_we;
  logic [ADDR_W-1:0] held_addr;
  logic [MAX_WIDTH-1:0] held_wdata;

  always_ff @(posedge clk) begin
    held_q     <= checking && func_req && func_busy;
    held_we    <= func_we;
    held_addr  <= func_addr;
    held_wdata <= func_wdata;
  end

  always_comb begin
    if (held_q) begin
      assume (func_req && func_we == held_we && func_addr == held_addr && func_wdata == held_wdata);
    end
  end

  // Decode the operation in the collar's input register, as cycle 1 of the specification
  logic mine;
  logic in_hit = 1'b0;
  top_e in_op;
  logic [ADDR_W-1:0] in_addr;
  desc_t in_desc;
  tag_t in_tag;

  assign mine = bus_valid && (bus_target == COLLAR_W'(INDEX));

  always_ff @(posedge clk) begin
    in_hit <= rst_n && por_n && mine;
    if (mine) begin
      in_op   <= bus_op;
      in_addr <= packed_address(bus_addr);
      in_desc <= bus_desc;
      in_tag  <= bus_tag;
    end
  end

  // Follow test mode, the enter handshake and the save state from the ports
  logic test_mode = 1'b0;
  logic enter_wait = 1'b0;
  logic [COUNT_W-1:0] enter_count = '0;
  logic dirty = 1'b0;
  logic [ADDR_W-1:0] save_addr = '0;
  word_t save_word = '0;
  logic [LATENCY:0] save_flight = '0;
  logic save_open = 1'b0;

  logic enter_now;
  logic grant;
  logic refuse;
  logic exit_now;
  logic restore;
  logic access;

  assign enter_now = (in_hit && in_op == TOP_ENTER) || enter_wait;
  assign grant = enter_now && (!func_req || test_mode);
  assign refuse = enter_now && !grant && (enter_wait ? enter_count : '0) == COUNT_W'(ENTER_WAIT - 1);
  assign exit_now = in_hit && in_op == TOP_EXIT;
  assign restore = por_n && dirty && (!rst_n || exit_now);
  assign access = rst_n && por_n && in_hit && test_mode &&
      (in_op inside {TOP_READ, TOP_WRITE} || (in_op == TOP_SAVE && !dirty));

  always_ff @(posedge clk) begin
    if (!rst_n || !por_n) begin
      test_mode   <= 1'b0;
      enter_wait  <= 1'b0;
      enter_count <= '0;
    end else begin
      if (grant) test_mode <= 1'b1;
      else if (exit_now) test_mode <= 1'b0;
      enter_wait <= enter_now && !grant && !refuse;
      enter_count <= (enter_now && !grant && !refuse) ? (enter_wait ? enter_count : '0) + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!por_n) begin
      dirty     <= 1'b0;
      save_addr <= '0;
      save_word <= '0;
    end else begin
      if (restore) begin
        dirty <= 1'b0;
      end else if (rst_n && in_hit && in_op == TOP_WRITE && test_mode && in_desc.transparent &&
                   in_addr == save_addr) begin
        dirty <= in_desc.polarity;
      end
      if (access && in_op == TOP_SAVE) save_addr <= in_addr;
      if (rst_n && save_flight[LATENCY]) save_word <= mem_rdata & WIDTH_MASK;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !por_n) begin
      save_flight <= '0;
    end else begin
      save_flight <= {save_flight[LATENCY-1:0], access && in_op == TOP_SAVE};
    end
  end

  // Send the collar nothing while an enter request is undecided, and no
  // write between a save read and its answer
  always_ff @(posedge clk) begin
    if (!rst_n || !por_n) begin
      save_open <= 1'b0;
    end else if (mine && bus_op == TOP_SAVE) begin
      save_open <= 1'b1;
    end else if (rbus.valid && rbus.kind == RK_SAVED) begin
      save_open <= 1'b0;
    end
  end

  always_comb begin
    if (enter_now) assume (!mine);
    if (save_open) assume (!(mine && bus_op == TOP_WRITE));
  end

  // Expect one answer 3 + L cycles after each decode or enter decision, in
  // order and with its tag. A reset drops the answers in flight.
  typedef struct packed {
    logic valid;
    rkind_e kind;
    tag_t tag;
    logic signature;
    logic access;
  } answer_t;

  answer_t answer_due[LATENCY+3];
  answer_t answer_now;
  tag_t enter_tag;

  always_ff @(posedge clk) begin
    if (in_hit && in_op == TOP_ENTER) enter_tag <= in_tag;
  end

  always_comb begin
    answer_now = '0;
    if (grant || refuse) begin
      answer_now.valid = 1'b1;
      answer_now.kind  = grant ? RK_GRANT : RK_REFUSE;
      answer_now.tag   = enter_wait ? enter_tag : in_tag;
    end else if (in_hit && in_op inside {TOP_READ, TOP_SAVE, TOP_CHECK, TOP_STATUS, TOP_EXIT}) begin
      answer_now.valid     = 1'b1;
      answer_now.tag       = in_tag;
      answer_now.signature = (in_op == TOP_READ) && in_desc.signature;
      answer_now.access    = access;
      unique case (in_op)
        TOP_READ: answer_now.kind = RK_READ;
        TOP_SAVE: answer_now.kind = RK_SAVED;
        TOP_CHECK: answer_now.kind = RK_CHECK;
        TOP_STATUS: answer_now.kind = RK_STATUS;
        default: answer_now.kind = RK_EXITED;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LATENCY + 3; i++) begin
      if (!rst_n || !por_n) begin
        answer_due[i] <= '0;
      end else if (i == LATENCY + 2) begin
        answer_due[i] <= answer_now;
      end else begin
        answer_due[i] <= answer_due[i+1];
      end
    end
  end

  // Keep the read data of the compare stage, two cycles before the answer
  word_t read_word_q;
  word_t read_word_qq;

  always_ff @(posedge clk) begin
    read_word_q  <= mem_rdata & WIDTH_MASK;
    read_word_qq <= read_word_q;
  end

  // Predict the owner and the access of the memory port
  logic busy_expected = 1'b0;
  logic restore_q = 1'b0;
  logic access_q = 1'b0;
  logic access_we;
  logic [ADDR_W-1:0] access_addr;
  logic [ADDR_W-1:0] restore_addr;
  word_t restore_word;

  always_ff @(posedge clk) begin
    restore_q <= restore;
    access_q <= access && !restore;
    access_we <= in_op == TOP_WRITE;
    access_addr <= in_addr;
    restore_addr <= save_addr;
    restore_word <= save_word;
    busy_expected <= por_n && ((rst_n && (grant || (test_mode && !exit_now))) || restore);
  end

  logic functional_passed;

  assign functional_passed = mem_ce == func_req && mem_we == func_we &&
      mem_addr == (func_addr & ADDR_MASK) && mem_wdata == (func_wdata & WIDTH_MASK);

  // Check the owner of the memory port
  logic busy_q = 1'b0;
  logic func_req_q = 1'b0;

  always_ff @(posedge clk) begin
    busy_q     <= func_busy;
    func_req_q <= func_req;
  end

  always_comb begin
    if (checking) begin
      a_busy_exact : assert (func_busy == busy_expected);
      a_functional_owner : assert (func_busy || functional_passed);
      a_test_owner : assert (!func_busy || mem_ce == (access_q || restore_q));
      a_test_access :
      assert (!access_q || (func_busy && mem_we == access_we && mem_addr == access_addr));
      a_restore_write :
      assert (!restore_q || (func_busy && mem_we && mem_addr == restore_addr &&
                                               mem_wdata == restore_word));
      a_busy_idle_rise : assert (!func_busy || busy_q || !func_req_q);
      a_answer_time :
      assert (rbus.valid == answer_due[0].valid && (!rbus.valid ||
                              (rbus.kind == answer_due[0].kind && rbus.tag == answer_due[0].tag &&
                               rbus.source == COLLAR_W'(INDEX))));
      a_signature_read :
      assert (!rbus.valid || !answer_due[0].signature || (!rbus.fail &&
          rbus.map == (answer_due[0].access ? read_word_qq : '0)));
      a_request_served :
      assert (!held_q || func_busy || (mem_ce && mem_we == held_we &&
                                 mem_addr == (held_addr & ADDR_MASK)));
      a_release_clean : assert (func_busy || !dirty);
      a_dirty_in_test : assert (!dirty || (test_mode && func_busy));
    end
  end

  // Reach a late grant, a refusal, the write-back at exit and in reset, a
  // request served after waiting and a signature read of a nonzero word
  always_comb begin
    if (checking) begin
      c_grant_last :
      cover (grant && !test_mode && enter_wait && enter_count == COUNT_W'(ENTER_WAIT - 1));
      c_refuse : cover (refuse);
      c_exit_restore : cover (restore_q && rst_n);
      c_reset_restore : cover (restore_q && !rst_n);
      c_request_waited : cover (held_q && !func_busy);
      c_signature_read : cover (rbus.valid && answer_due[0].signature && rbus.map != '0);
    end
  end

endmodule
