// Host checker

module nmb_host_chk
  import nmb_pkg::*;
  import nmb_cfg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tck,
    input logic trst_n,

    // APB
    input logic               psel,
    input logic               penable,
    input logic               pwrite,
    input logic [PADDR_W-1:0] paddr,
    input logic [       31:0] pwdata,
    input logic [        3:0] pstrb,
    input logic [       31:0] prdata,
    input logic               pready,
    input logic               pslverr,
    input logic               apb_active,

    // Scheduler side
    input logic        cmd_valid,
    input logic [63:0] cmd,
    input logic        cmd_ready,
    input logic        cmd_killed,
    input logic [ 3:0] cmd_level,
    input logic        abort,
    input logic        status_req,
    input logic        res_valid,
    input logic        res_ready,
    input logic [ 5:0] res_level,

    // Queues
    input logic        apb_cmd_write,
    input logic        jtag_cmd_valid,
    input logic        jtag_cmd_take,
    input logic        apb_res_pop,
    input logic        cmd_push,
    input logic        cmd_pop,
    input logic [ 3:0] cmd_count,
    input logic [ 3:0] kill_count,
    input logic        res_push,
    input logic        res_pop,
    input logic [ 5:0] res_count,
    input logic        jtag_res_want,
    input logic        jtag_res_give,
    input logic        res_hold,
    input logic [63:0] slot_data,

    // Crossing, clk side
    input logic        cmd_req_sync,
    input logic [ 1:0] cmd_ack_ok,
    input logic [ 1:0] cmd_ack_no,
    input logic [ 1:0] cmd_answer,
    input logic        res_req_sync,
    input logic [ 1:0] res_ack_ok,
    input logic [ 1:0] res_ack_no,
    input logic        status_req_sync,
    input logic [ 1:0] status_ack_ok,
    input logic [ 1:0] status_ack_no,
    input logic [31:0] status_snapshot,

    // Crossing, tck side
    input logic        cmd_req,
    input logic        cmd_id,
    input logic        res_id,
    input logic        status_id,
    input logic [63:0] cmd_hold,
    input logic [ 1:0] cmd_ok_tck,
    input logic [ 1:0] cmd_no_tck,
    input logic        res_req,
    input logic        res_held,
    input logic [ 1:0] res_ok_tck,
    input logic [ 1:0] res_no_tck,
    input logic        status_req_tck,
    input logic [ 1:0] status_ok_tck,
    input logic [ 1:0] status_no_tck
);

  localparam logic [PADDR_W-1:0] CONFIG_FIRST = REG_CFG_FIRST;

  typedef struct packed {
    logic [PADDR_W-1:0] paddr;
    logic               pwrite;
    logic [31:0]        pwdata;
    logic [3:0]         pstrb;
  } apb_request_t;

  // Handshake lines of the three channels, {status, result, command}, with
  // one answer line per request id
  typedef struct packed {
    logic [2:0]      req;
    logic [2:0]      id;
    logic [2:0][1:0] ok;
    logic [2:0][1:0] no;
  } lines_t;

  logic                setup_seen;
  logic                no_wait;
  logic                config_read;
  apb_request_t        request;
  apb_request_t        request_last;
  logic                hold_last;
  logic         [63:0] cmd_last;
  logic                head_waits;

  lines_t              clk_lines;
  lines_t              clk_last;
  lines_t              tck_lines;
  lines_t              tck_last;
  logic         [ 1:0] answer_last;
  logic         [63:0] slot_last;
  logic         [31:0] snapshot_last;
  logic         [63:0] hold_word_last;
  logic                res_held_last;
  logic         [63:0] slot_tck_last;
  logic                clk_live_last;
  logic                tck_live_last;
  logic         [ 2:0] clk_rose;
  logic         [ 2:0] clk_fell;
  logic         [ 2:0] tck_rose;
  logic         [ 2:0] tck_fell;
  logic         [ 2:0] clk_several;
  logic         [ 2:0] tck_any_last;
  logic         [ 2:0] tck_answer_last;

  assign no_wait = paddr < CONFIG_FIRST || paddr[1:0] != 2'b00 || pwrite;
  assign config_read = !no_wait;
  assign request = '{paddr: paddr, pwrite: pwrite, pwdata: pwdata, pstrb: pstrb};
  assign head_waits = cmd_valid && !cmd_ready;

  assign clk_lines = '{
          req: {status_req_sync, res_req_sync, cmd_req_sync},
          id: '0,
          ok: {status_ack_ok, res_ack_ok, cmd_ack_ok},
          no: {status_ack_no, res_ack_no, cmd_ack_no}
      };
  assign tck_lines = '{
          req: {status_req_tck, res_req, cmd_req},
          id: {status_id, res_id, cmd_id},
          ok: {status_ok_tck, res_ok_tck, cmd_ok_tck},
          no: {status_no_tck, res_no_tck, cmd_no_tck}
      };

  // Keep last-cycle copies in both domains
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_seen <= 1'b0;
    end else begin
      setup_seen <= psel && !penable;
    end
    request_last  <= request;
    hold_last     <= psel && penable && !pready;
    cmd_last      <= cmd;
    clk_last      <= clk_lines;
    answer_last   <= cmd_answer;
    slot_last     <= slot_data;
    snapshot_last <= status_snapshot;
    clk_live_last <= rst_n;
  end

  always_ff @(posedge tck) begin
    tck_last       <= tck_lines;
    hold_word_last <= cmd_hold;
    res_held_last  <= res_held;
    slot_tck_last  <= slot_data;
    tck_live_last  <= trst_n;
  end

  // Reduce the answer lines per channel
  always_comb begin
    for (int c = 0; c < 3; c++) begin
      logic [3:0] lines;
      lines = {clk_lines.ok[c], clk_lines.no[c]};
      clk_several[c] = (lines & (lines - 4'd1)) != '0;
      clk_rose[c] = ({clk_lines.ok[c], clk_lines.no[c]} & ~{clk_last.ok[c], clk_last.no[c]}) != '0;
      clk_fell[c] = (~{clk_lines.ok[c], clk_lines.no[c]} & {clk_last.ok[c], clk_last.no[c]}) != '0;
      tck_any_last[c] = {tck_last.ok[c], tck_last.no[c]} != '0;
      tck_answer_last[c] = tck_last.ok[c][tck_last.id[c]] || tck_last.no[c][tck_last.id[c]];
    end
  end

  assign tck_rose = tck_lines.req & ~tck_last.req;
  assign tck_fell = ~tck_lines.req & tck_last.req;

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------

  // Master: one setup cycle, then a steady access phase
  a_apb_setup_one :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_last |-> psel && penable && request == request_last);

  // Slave: nothing completes in reset, zero wait states except configuration reads
  a_apb_reset_not_ready :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_apb_active_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_active |-> psel && penable);

  a_apb_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_seen && psel && penable && no_wait |-> pready);

  a_apb_config_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_seen && psel && penable && config_read |-> !pready ##1 pready);

  a_apb_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready && !pwrite && pslverr |-> prdata == '0);

  // ---------------------------------------------------------------------------
  // Command queue and result FIFO
  // ---------------------------------------------------------------------------

  a_cmd_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_push |-> cmd_count < 4'(CMD_DEPTH));

  a_cmd_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_pop |-> cmd_count != '0);

  a_cmd_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_level <= 4'(CMD_DEPTH) && cmd_level == cmd_count && cmd_valid == (cmd_count != '0));

  a_cmd_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) head_waits |=> cmd_valid && cmd == cmd_last);

  a_kill_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
    kill_count <= cmd_count && cmd_killed == (kill_count != '0));

  // APB first when both push in one cycle, JTAG in the next
  a_same_cycle_apb_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    jtag_cmd_valid && apb_cmd_write |-> !jtag_cmd_take ##1 jtag_cmd_take);

  a_jtag_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    jtag_cmd_valid && !apb_cmd_write |-> jtag_cmd_take);

  a_bypass_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(abort && status_req));

  a_res_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_push |-> res_count < 6'(RES_DEPTH) && res_level < 6'(RES_DEPTH));

  a_res_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) res_pop |-> res_count != '0);

  a_res_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_level <= 6'(RES_DEPTH) && res_level == res_count
      && res_ready == (res_level < 6'(RES_DEPTH)));

  a_res_push_ready :
  assert property (@(posedge clk) disable iff (!rst_n) res_push |-> res_valid && res_ready);

  // Each record leaves by one reader, and JTAG waits while APB holds the head
  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(apb_res_pop && jtag_res_give));

  a_jtag_waits_for_apb :
  assert property (@(posedge clk) disable iff (!rst_n)
    jtag_res_want && !res_hold |-> jtag_res_give);

  // ---------------------------------------------------------------------------
  // Handshakes, clk side: one answer at a time, four-phase order, data held
  // ---------------------------------------------------------------------------

  // rst_n clears the answer lines whatever the request does, so the rules that
  // compare with the previous cycle start one cycle after rst_n rises

  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) clk_several == '0);

  a_answer_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    clk_live_last |-> (clk_rose & ~clk_last.req) == '0);

  a_release_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    clk_live_last |-> (clk_fell & clk_last.req) == '0);

  a_cmd_answer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    clk_live_last && cmd_ack_ok != '0 && clk_last.ok[0] != '0 |-> cmd_answer == answer_last);

  a_res_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    clk_live_last && res_ack_ok != '0 && clk_last.ok[1] != '0 |-> slot_data == slot_last);

  a_status_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    clk_live_last && status_ack_ok != '0 && clk_last.ok[2] != '0
      |-> status_snapshot == snapshot_last);

  // ---------------------------------------------------------------------------
  // Handshakes, tck side: raise only when idle, hold data, drop after the answer
  // ---------------------------------------------------------------------------

  a_raise_when_idle :
  assert property (@(posedge tck) disable iff (!trst_n)
    tck_live_last |-> (tck_rose & tck_any_last) == '0);

  a_id_toggles :
  assert property (@(posedge tck) disable iff (!trst_n)
    tck_live_last |-> (tck_rose & ~(tck_lines.id ^ tck_last.id)) == '0);

  a_cmd_hold_stable :
  assert property (@(posedge tck) disable iff (!trst_n)
    cmd_req && tck_last.req[0] |-> cmd_hold == hold_word_last);

  // Pushes and status requests fall only on an answer to their own id. A TAP
  // reset clears them, so the rules start one edge after trst_n rises.
  a_cmd_drop_answered :
  assert property (@(posedge tck) disable iff (!trst_n)
    tck_live_last && tck_fell[0] |-> tck_answer_last[0]);

  a_status_drop_answered :
  assert property (@(posedge tck) disable iff (!trst_n)
    tck_live_last && tck_fell[2] |-> tck_answer_last[2]);

  a_res_drop_answered :
  assert property (@(posedge tck) disable iff (!trst_n)
    tck_live_last && tck_fell[1] |-> tck_answer_last[1]);

  // A fetched record stays put until the capture that shifts it out
  a_res_slot_kept :
  assert property (@(posedge tck) disable iff (!trst_n)
    res_held && res_held_last |-> slot_data == slot_tck_last);

  a_res_held_idle :
  assert property (@(posedge tck) disable iff (!trst_n) res_held |-> !res_req);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  c_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) jtag_cmd_valid && apb_cmd_write);

  c_cmd_full :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_count == 4'(CMD_DEPTH));

  c_res_full :
  cover property (@(posedge clk) disable iff (!rst_n) res_level == 6'(RES_DEPTH));

  c_stale_refused :
  cover property (@(posedge clk) disable iff (!rst_n) clk_rose[0] && cmd_ack_no != '0);

  c_res_taken :
  cover property (@(posedge clk) disable iff (!rst_n) jtag_res_give && res_count != '0);

  c_res_empty :
  cover property (@(posedge clk) disable iff (!rst_n) jtag_res_give && res_count == '0);

  c_res_waits_for_apb :
  cover property (@(posedge clk) disable iff (!rst_n) jtag_res_want && res_hold);

endmodule
