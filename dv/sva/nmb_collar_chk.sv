// Collar checker

module nmb_collar_chk
  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;
#(
    parameter int unsigned MEM = 0
) (
    input logic clk,
    input logic rst_n,
    input logic por_n,

    input logic in_hit,
    input top_e in_op,
    input logic in_access,
    input logic in_write,
    input logic in_exit,
    input logic in_invert,
    input tag_t in_tag,

    input logic                 func_req,
    input logic                 func_we,
    input logic [   ADDR_W-1:0] func_addr,
    input logic [MAX_WIDTH-1:0] func_wdata,
    input logic                 func_busy,
    input logic                 mem_ce,
    input logic                 mem_we,
    input logic [   ADDR_W-1:0] mem_addr,
    input logic [MAX_WIDTH-1:0] mem_wdata,

    input logic               acc_ce,
    input word_t              acc_wdata,
    input logic               test_q,
    input logic               dirty_q,
    input logic               restore_now,
    input desc_t              in_desc,
    input logic  [ADDR_W-1:0] save_addr_q,
    input word_t              save_q,

    input logic                  ret_valid,
    input logic   [COLLAR_W-1:0] ret_source,
    input rkind_e                ret_kind,
    input logic                  ret_fail,
    input word_t                 ret_map,
    input tag_t                  ret_tag,

    input logic [SPARE_ROWS-1:0]              rep_row_en,
    input logic [SPARE_ROWS-1:0][RADDR_W-1:0] rep_row_addr,
    input logic [SPARE_COLS-1:0]              rep_col_en,
    input logic [SPARE_COLS-1:0][  BIT_W-1:0] rep_col_bit,
    input logic                               chain_capture,
    input logic                               chain_shift,
    input logic                               chain_update
);

  localparam geom_t GEOMETRY = GEOM[MEM];
  localparam int unsigned INDEX = MEM % COLLARS_PER_GROUP;
  localparam int unsigned LATENCY = int'(GEOMETRY.latency);
  localparam int unsigned RESULT_DELAY = LATENCY + 3;
  localparam int unsigned ROW_BITS = geom_row_bits(GEOMETRY);
  localparam int unsigned BANK_BITS = int'(GEOMETRY.bank_bits);
  localparam int unsigned COL_BITS = int'(GEOMETRY.col_bits);
  localparam int unsigned USED_ADDR_W = BANK_BITS + ROW_BITS + COL_BITS;
  localparam logic [ADDR_W-1:0] ADDR_MASK = {ADDR_W{1'b1}} >> (ADDR_W - USED_ADDR_W);
  localparam word_t WIDTH_MASK = {MAX_WIDTH{1'b1}} >> (MAX_WIDTH - int'(GEOMETRY.width));
  localparam int unsigned OPEN_W = RESULT_DELAY + ENTER_WAIT + 1;
  localparam int unsigned COUNT_W = $clog2(ENTER_WAIT + 1);
  localparam int unsigned REPAIR_PORT_W = SPARE_ROWS * (RADDR_W + 1) + SPARE_COLS * (BIT_W + 1);

  // Word background k sets bit i to bit k-1 of i
  function automatic word_t background_word(logic [BG_W-1:0] bg);
    word_t word;
    for (int unsigned i = 0; i < MAX_WIDTH; i++) begin
      word[i] = (bg != '0) && (((i >> (int'(bg) - 1)) & 1) != 0);
    end
    return word;
  endfunction

  logic ctrl_rst_n;
  logic fixed_op;
  rkind_e fixed_kind;
  logic enter_op;
  logic enter_open_q;
  logic enter_wait_q;
  logic [COUNT_W-1:0] enter_count_q;
  logic enter_pending;
  logic enter_last;
  logic enter_grant;
  logic enter_refuse;
  logic [$clog2(OPEN_W+1)-1:0] open_count;

  assign ctrl_rst_n = rst_n && por_n;

  // Classify the operation in the collar's input register
  assign enter_op = in_hit && (in_op == TOP_ENTER);
  assign fixed_op = in_hit && ((in_op == TOP_READ) || (in_op == TOP_SAVE) || (in_op == TOP_CHECK) ||
                               (in_op == TOP_STATUS) || (in_op == TOP_EXIT));

  always_comb begin
    unique case (in_op)
      TOP_SAVE:   fixed_kind = RK_SAVED;
      TOP_CHECK:  fixed_kind = RK_CHECK;
      TOP_STATUS: fixed_kind = RK_STATUS;
      TOP_EXIT:   fixed_kind = RK_EXITED;
      default:    fixed_kind = RK_READ;
    endcase
  end

  // Follow the enter handshake, one decision per request
  assign enter_pending = enter_op || enter_wait_q;
  assign enter_last = enter_wait_q && (int'(enter_count_q) == ENTER_WAIT - 1);
  assign enter_grant = enter_pending && (!func_req || test_q);
  assign enter_refuse  = enter_pending && !enter_grant &&
      (enter_last || (!enter_wait_q && (ENTER_WAIT == 1)));

  always_ff @(posedge clk) begin
    if (!ctrl_rst_n) begin
      enter_wait_q  <= 1'b0;
      enter_count_q <= '0;
    end else if (enter_pending && !enter_grant && !enter_refuse) begin
      enter_wait_q  <= 1'b1;
      enter_count_q <= enter_wait_q ? enter_count_q + 1'b1 : COUNT_W'(1);
    end else begin
      enter_wait_q  <= 1'b0;
      enter_count_q <= '0;
    end
  end

  // Track open requests and the returning operations in flight
  always_ff @(posedge clk) begin
    if (!ctrl_rst_n) begin
      enter_open_q <= 1'b0;
    end else if (ret_valid && ((ret_kind == RK_GRANT) || (ret_kind == RK_REFUSE))) begin
      enter_open_q <= 1'b0;
    end else if (enter_op) begin
      enter_open_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!ctrl_rst_n) begin
      open_count <= '0;
    end else begin
      open_count <= open_count + (fixed_op || enter_op) - ret_valid;
    end
  end

  // Values of earlier cycles and combined conditions
  logic grant_seen_q;
  logic update_seen_q;
  logic [ADDR_W-1:0] save_addr_past;
  word_t save_past;
  tag_t tag_delay[RESULT_DELAY+1];
  rkind_e kind_delay[RESULT_DELAY+1];
  logic outside_delay[RESULT_DELAY+1];
  logic signature_delay[RESULT_DELAY+1];
  logic [REPAIR_PORT_W-1:0] repair_port;
  logic [REPAIR_PORT_W-1:0] repair_port_q;

  logic result_on_time;
  logic functional_passed;
  logic test_in_range;
  logic return_zero;
  logic compare_result;
  logic map_consistent;
  logic check_result;
  logic restore_write;
  logic exit_op;
  word_t write_expected;

  assign tag_delay[0]     = in_tag;
  assign kind_delay[0]    = fixed_kind;
  assign outside_delay[0] = !test_q;
  assign signature_delay[0] = in_hit && (in_op == TOP_READ) && in_desc.signature;
  assign repair_port      = {rep_row_en, rep_row_addr, rep_col_en, rep_col_bit};

  always_ff @(posedge clk) begin
    grant_seen_q   <= enter_grant && !func_req;
    update_seen_q  <= chain_update || !por_n;
    save_addr_past <= save_addr_q;
    save_past      <= save_q;
    repair_port_q  <= repair_port;
    for (int i = 1; i <= RESULT_DELAY; i++) begin
      tag_delay[i]     <= tag_delay[i-1];
      kind_delay[i]    <= kind_delay[i-1];
      outside_delay[i] <= outside_delay[i-1];
      signature_delay[i] <= signature_delay[i-1];
    end
  end

  assign result_on_time = ret_valid && (ret_tag == tag_delay[RESULT_DELAY]) &&
      (ret_kind == kind_delay[RESULT_DELAY]);
  assign functional_passed = (mem_ce == func_req) && (mem_we == func_we) &&
      (mem_addr == (func_addr & ADDR_MASK)) && (mem_wdata == (func_wdata & WIDTH_MASK));
  assign test_in_range = ((mem_addr & ~ADDR_MASK) == '0) && ((mem_wdata & ~WIDTH_MASK) == '0);
  assign return_zero = (ret_source == '0) && (ret_kind == rkind_e'(0)) && !ret_fail &&
      (ret_map == '0) && (ret_tag == '0);
  assign compare_result = ret_valid && ((ret_kind == RK_READ) || (ret_kind == RK_CHECK)) &&
      !signature_delay[RESULT_DELAY];
  assign map_consistent = (ret_fail == (ret_map != '0)) && ((ret_map & ~WIDTH_MASK) == '0);
  assign check_result = ret_valid && (ret_kind == RK_CHECK);
  assign restore_write = func_busy && !test_q && mem_ce && mem_we && (mem_addr == save_addr_past);
  assign exit_op = in_hit && (in_op == TOP_EXIT);
  assign write_expected = !in_write ? '0 : WIDTH_MASK &
      ((in_desc.transparent ? save_q : background_word(in_desc.bg)) ^ {MAX_WIDTH{in_invert}});

  // Set by a test that holds this collar's comparator off, and cleared when
  // the fault is over
  bit excuse_check_all_ones = 1'b0;

  default clocking @(posedge clk);
  endclocking

  // Handshake
  a_busy_after_grant :
  assert property (disable iff (!por_n) $rose(func_busy) |-> grant_seen_q)
  else $error("collar %0d: func_busy rose without a grant", MEM);

  a_busy_from_grant :
  assert property (disable iff (!ctrl_rst_n) enter_grant |=> func_busy)
  else $error("collar %0d: no func_busy after a grant", MEM);

  a_grant_answer :
  assert property (disable iff (!ctrl_rst_n)
      enter_grant |-> ##RESULT_DELAY ret_valid && (ret_kind == RK_GRANT))
  else $error("collar %0d: grant not answered in time", MEM);

  a_refuse_answer :
  assert property (disable iff (!ctrl_rst_n)
      enter_refuse |-> ##RESULT_DELAY ret_valid && (ret_kind == RK_REFUSE) && !func_busy)
  else $error("collar %0d: refusal not answered in time, or busy", MEM);

  a_refuse_functional :
  assert property (disable iff (!ctrl_rst_n) enter_refuse |=> !func_busy)
  else $error("collar %0d: busy after a refusal", MEM);

  a_access_decode :
  assert property (disable iff (!ctrl_rst_n) in_access == (in_hit && (in_op inside {TOP_READ, TOP_WRITE, TOP_SAVE})) &&
      in_write == (in_hit && (in_op == TOP_WRITE)))
  else $error("collar %0d: access decode differs from the operation register", MEM);

  a_exit_decode :
  assert property (disable iff (!ctrl_rst_n) in_exit == exit_op)
  else $error("collar %0d: exit decode differs from the operation register", MEM);

  a_enter_alone :
  assert property (disable iff (!ctrl_rst_n) enter_open_q |-> !in_hit)
  else $error("collar %0d: operation issued while an enter request was open", MEM);

  // Exclusive access to the memory port
  a_functional_path :
  assert property (disable iff (!por_n) !func_busy |-> functional_passed)
  else $error("collar %0d: functional port not passed through", MEM);

  a_no_functional_in_test :
  assert property (disable iff (!por_n) func_busy |-> (mem_ce == acc_ce))
  else $error("collar %0d: functional access in test mode", MEM);

  a_no_test_in_functional :
  assert property (disable iff (!por_n) acc_ce |-> func_busy)
  else $error("collar %0d: test access lost in functional mode", MEM);

  // The port is test-owned only in test mode or for the write-back
  a_busy_owned :
  assert property (disable iff (!por_n) func_busy |-> test_q || restore_write)
  else $error("collar %0d: func_busy high outside test mode and write-back", MEM);

  a_busy_rise_idle :
  assert property (disable iff (!por_n) $rose(func_busy) |-> $past(!func_req))
  else $error("collar %0d: func_busy rose after a functional request", MEM);

  // A functional request held through func_busy is served when it falls
  a_master_holds :
  assert property (disable iff (!ctrl_rst_n) func_req && func_busy |=> func_req)
  else $error("collar %0d: functional master dropped a request while busy", MEM);

  a_request_served :
  assert property (disable iff (!por_n)
      $past(func_req && func_busy) && func_req && !func_busy |-> mem_ce && (mem_we == func_we) &&
      (mem_addr == (func_addr & ADDR_MASK)))
  else $error("collar %0d: held functional request not served", MEM);

  // Every slice of the access register takes the write data of a test access
  a_write_data :
  assert property (disable iff (!ctrl_rst_n)
      test_q && in_access && !restore_now |=> acc_wdata == $past(write_expected))
  else $error("collar %0d: access register write data differ from the operation", MEM);

  a_test_in_range :
  assert property (disable iff (!por_n) (func_busy && mem_ce) |-> test_in_range)
  else $error("collar %0d: test access outside the memory's address or width", MEM);

  // Results
  a_result_latency :
  assert property (disable iff (!ctrl_rst_n) fixed_op |-> ##RESULT_DELAY result_on_time)
  else $error("collar %0d: result missing, late or with the wrong tag", MEM);

  a_result_requested :
  assert property (disable iff (!ctrl_rst_n) ret_valid |-> (open_count != 0))
  else $error("collar %0d: result without an operation", MEM);

  a_result_source :
  assert property (disable iff (!ctrl_rst_n) ret_valid |-> (ret_source == COLLAR_W'(INDEX)))
  else $error("collar %0d: result with a wrong source", MEM);

  a_idle_zero :
  assert property (disable iff (!ctrl_rst_n) !ret_valid |-> return_zero)
  else $error("collar %0d: return bus not zero while idle", MEM);

  a_fail_is_map :
  assert property (disable iff (!ctrl_rst_n) compare_result |-> map_consistent)
  else $error("collar %0d: fail flag or map inconsistent", MEM);

  // A signature read answers with the read word and never fails
  a_signature_read :
  assert property (disable iff (!ctrl_rst_n)
      ret_valid && signature_delay[RESULT_DELAY] |-> !ret_fail && ((ret_map & ~WIDTH_MASK) == '0))
  else $error("collar %0d: signature read failed or its word exceeds the width", MEM);

  a_exit_marked :
  assert property (disable iff (!ctrl_rst_n)
      exit_op |-> ##RESULT_DELAY ret_fail == outside_delay[RESULT_DELAY])
  else $error("collar %0d: exit answer does not tell whether test mode was held", MEM);

  a_fail_kinds :
  assert property (disable iff (!ctrl_rst_n)
      ret_valid && ret_fail |-> ret_kind inside {RK_READ, RK_CHECK, RK_SAVED, RK_EXITED})
  else $error("collar %0d: fail set on a result kind that has none", MEM);

  a_check_all_ones :
  assert property (disable iff (!ctrl_rst_n || excuse_check_all_ones)
      check_result |-> ret_fail && (ret_map == WIDTH_MASK))
  else $error("collar %0d: check result not all ones", MEM);

  // Save state and restore
  a_dirty_owned :
  assert property (disable iff (!por_n) dirty_q |-> func_busy && test_q)
  else $error("collar %0d: dirty word outside test mode", MEM);

  a_reset_restore :
  assert property (disable iff (!por_n)
      (!rst_n && dirty_q) |=> restore_write && !dirty_q && (mem_wdata == save_past))
  else $error("collar %0d: no restore in reset", MEM);

  a_reset_release :
  assert property (disable iff (!por_n) (!rst_n && !dirty_q) |=> !func_busy)
  else $error("collar %0d: busy after reset with nothing to restore", MEM);

  a_exit_restore :
  assert property (disable iff (!ctrl_rst_n)
      (exit_op && dirty_q) |=> restore_write ##1 (!func_busy || test_q))
  else $error("collar %0d: exit without restore", MEM);

  a_exit_clean :
  assert property (disable iff (!ctrl_rst_n) (exit_op && !dirty_q) |=> !func_busy)
  else $error("collar %0d: busy after exit", MEM);

  // Repair chain and port
  a_chain_one_command :
  assert property (disable iff (!por_n) $onehot0({chain_capture, chain_shift, chain_update}))
  else $error("collar %0d: more than one chain command at once", MEM);

  // Only a transparent write of polarity 1 leaves the saved word inverted
  a_dirty_set :
  assert property (disable iff (!ctrl_rst_n)
      $rose(dirty_q) && $past(ctrl_rst_n) |->
      $past(in_hit && in_op == TOP_WRITE && test_q && in_desc.transparent && in_desc.polarity))
  else $error("collar %0d: dirty flag set without an inverting write", MEM);

  // The flag clears by a write of polarity 0 or the write-back
  a_dirty_clear :
  assert property (disable iff (!por_n)
      $fell(dirty_q) && $past(por_n) |->
      $past(restore_now || (in_hit && test_q && in_op == TOP_WRITE && !in_desc.polarity)))
  else $error("collar %0d: dirty flag cleared without a write of the saved word", MEM);

  // A save read never replaces an inverted saved word
  a_save_refused :
  assert property (disable iff (!ctrl_rst_n)
      in_hit && in_op == TOP_SAVE && dirty_q |=> dirty_q && !acc_ce)
  else $error("collar %0d: save read taken while the saved word is inverted", MEM);

  a_save_kept :
  assert property (disable iff (!por_n) dirty_q |=> $stable(save_addr_q) && $stable(save_q))
  else $error("collar %0d: saved word or address changed while inverted", MEM);

  // func_busy never falls with a word left inverted
  a_dirty_busy :
  assert property (disable iff (!por_n) $fell(func_busy) && $past(por_n) |-> !$past(dirty_q))
  else $error("collar %0d: functional mode with the saved word inverted", MEM);

  a_repair_port_stable :
  assert property (disable iff (!por_n) (repair_port != repair_port_q) |-> update_seen_q)
  else $error("collar %0d: repair port changed without an update", MEM);

endmodule

bind nmb_collar nmb_collar_chk #(
    .MEM(MEM)
) u_collar_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .por_n        (por_n),
    .in_hit       (in_hit),
    .in_op        (in_op),
    .in_access    (in_access),
    .in_write     (in_write),
    .in_exit      (in_exit),
    .in_invert    (in_invert),
    .in_tag       (in_tag),
    .func_req     (func_req),
    .func_we      (func_we),
    .func_addr    (func_addr),
    .func_wdata   (func_wdata),
    .func_busy    (func_busy),
    .mem_ce       (mem_ce),
    .mem_we       (mem_we),
    .mem_addr     (mem_addr),
    .mem_wdata    (mem_wdata),
    .acc_ce       (acc_ce),
    .acc_wdata    (acc_wdata),
    .test_q       (test_q),
    .dirty_q      (dirty_q),
    .restore_now  (restore_now),
    .in_desc      (in_desc),
    .save_addr_q  (save_addr_q),
    .save_q       (save_q),
    .ret_valid    (ret_valid),
    .ret_source   (ret_source),
    .ret_kind     (ret_kind),
    .ret_fail     (ret_fail),
    .ret_map      (ret_map),
    .ret_tag      (ret_tag),
    .rep_row_en   (rep_row_en),
    .rep_row_addr (rep_row_addr),
    .rep_col_en   (rep_col_en),
    .rep_col_bit  (rep_col_bit),
    .chain_capture(chain_capture),
    .chain_shift  (chain_shift),
    .chain_update (chain_update)
);
