// STATUS and ABORT bursts against a full result FIFO

localparam int unsigned FLOOD_BURST = 300;
localparam int unsigned FLOOD_WAIT_LIMIT = 200;

function automatic int unsigned flood_min(int unsigned a, int unsigned b);
  return (a < b) ? a : b;
endfunction

// Push each word with one CMD_HI write, CMD_LO holding zero, after up to
// gap_max idle cycles. With no gap the next setup phase follows the access
// phase at once, one push every two cycles.
task automatic flood_apb(word64_t words[$], int unsigned gap_max, string where);
  longint unsigned start;
  @(posedge clk);
  start = cycle;
  foreach (words[i]) begin
    logic [31:0] ignored;
    bit          error;
    bit          done;
    if (mon_cmd_lo !== words[i][31:0])
      tb_error($sformatf("%s: CMD_LO holds 0x%08h for 0x%016h", where, mon_cmd_lo, words[i]));
    if (gap_max > 0) repeat ($urandom_range(gap_max)) @(posedge clk);
    env.apb.transfer(1, REG_CMD_HI, words[i][63:32], 4'hF, ignored, error, done, 1);
    if (!done || error) tb_error($sformatf("%s: push %0d of 0x%016h refused", where, i, words[i]));
    void'(env.expect_command(words[i]));
  end
  if (words.size() > 1)
    tb_note($sformatf("%s: %0d words pushed by APB in %0d cycles", where, words.size(),
                      cycle - start));
endtask

// Push one word by JTAG and check the flags that its scan captured for the
// push before it
task automatic flood_jtag(word64_t word, bit check_flags, string where);
  logic [1:0] flags;
  void'(env.expect_command(word));
  env.jtag.push(word, flags, 8);
  if (check_flags && flags !== 2'b01)
    tb_error($sformatf("%s: JTAG flags %b for the push before 0x%016h, expected 01", where, flags,
                       word));
endtask

// Wait until the STATUS register shows what the path model holds
task automatic flood_settle(string where);
  logic [31:0] bits;
  longint unsigned start = cycle;
  forever begin
    env.apb.read_ok(REG_STATUS, bits);
    if (bits === env.held_register()) return;
    if (cycle - start > FLOOD_WAIT_LIMIT) begin
      tb_error($sformatf("%s: STATUS register 0x%08h (%s), the model expects 0x%08h (%s) with %s",
                         where, bits, env.status_text(bits), env.held_register(),
                         env.status_text(env.held_register()), env.bypass.text()));
      return;
    end
  end
endtask

// Every APB ABORT since the marks must raise the stop lines in the cycle
// after its abort cycle, and every ABORT of either port gives a pulse of its
// own
task automatic flood_check_stops(int unsigned push_mark, int unsigned stop_mark, int unsigned aborts,
                                 string where);
  bit stops[longint unsigned];
  int unsigned by_apb = 0;
  int unsigned missed = 0;
  for (int unsigned i = stop_mark; i < mon_stop_edges.size(); i++) stops[mon_stop_edges[i]] = 1;
  for (int unsigned i = push_mark; i < mon_apb_pushes.size(); i++) begin
    if (mon_apb_words[i][63:60] != OP_ABORT) continue;
    by_apb++;
    if (!stops.exists(mon_apb_pushes[i] + 2)) missed++;
  end
  if (missed != 0)
    tb_error($sformatf("%s: %0d of %0d APB ABORTs raised no stop lines in the cycle after their abort cycle",
                       where, missed, by_apb));
  if (stops.num() != aborts)
    tb_error($sformatf("%s: %0d stop pulses for %0d ABORTs", where, stops.num(), aborts));
  else
    tb_note($sformatf("%s: %0d ABORTs, %0d of them by APB, each with its own stop pulse", where,
                      aborts, by_apb));
endtask

// Read every record that the model holds, one at a time. Before each read the
// STATUS register must match the model, which after a read means that the
// waiting record has moved in, so the level in each status word is known.
task automatic flood_drain(int unsigned statuses, int unsigned aborts, string where);
  int unsigned got_status = 0;
  int unsigned got_abort = 0;
  tb_note($sformatf("%s: draining %0d records, model: %s", where, env.bypass.due(),
                    env.bypass.text()));
  while (env.bypass.due() > 0) begin
    word64_t rec;
    flood_settle(where);
    env.fetch(rec);
    if (rec_kind(rec) == REC_EMPTY) begin
      tb_error($sformatf("%s: result FIFO empty with %0d records due", where, env.bypass.due()));
      break;
    end
    if (rec_kind(rec) == REC_COMPLETION && rec_opcode(rec) == OP_STATUS) got_status++;
    if (rec_kind(rec) == REC_COMPLETION && rec_opcode(rec) == OP_ABORT) got_abort++;
    env.consume(rec);
    if ((got_status + got_abort) % 64 == 0)
      tb_note($sformatf("%s: %0d STATUS and %0d ABORT records read", where, got_status, got_abort));
  end

  // The FIFO is empty
  expect_idle_status(where);
  env.apb.expect_read(REG_RES_HI, 32'h0, 1);
  if (got_status != statuses || got_abort != aborts)
    tb_error($sformatf("%s: %0d STATUS and %0d ABORT records, expected %0d and %0d", where,
                       got_status, got_abort, statuses, aborts));
  tb_note($sformatf("%s: %0d STATUS and %0d ABORT records read, then an empty FIFO", where,
                    got_status, got_abort));
endtask

// The FIFO full after a burst: level 32, result available and FIFO full
task automatic flood_full(string where);
  flood_settle(where);
  env.apb.expect_read(REG_IRQ_STATUS, 32'h11, 0, 32'h11);
  tb_note($sformatf("%s: model %s", where, env.bypass.text()));
endtask

task automatic test_status_flood();
  word64_t words[$];
  int unsigned push_mark;
  int unsigned stop_mark;
  int unsigned full = RES_DEPTH + 1 + BYPASS_COUNT_LIMIT;
  env.collector_on = 0;
  traffic(10);
  wait_cycles(16);
  expect_idle_status("status_flood: start");
  env.apb.write_ok(REG_CMD_LO, 32'h0);

  tb_note($sformatf("status_flood: %0d STATUS by APB back to back, the FIFO never read",
                    FLOOD_BURST));
  env.hold_results();
  words.delete();
  repeat (FLOOD_BURST) words.push_back(op_word(OP_STATUS));
  push_mark = mon_apb_pushes.size();
  stop_mark = mon_stop_edges.size();
  flood_apb(words, 0, "STATUS burst");
  wait_cycles(100);
  flood_full("STATUS burst");
  flood_check_stops(push_mark, stop_mark, 0, "STATUS burst");
  flood_drain(full, 0, "STATUS burst");
  env.release_results();

  tb_note($sformatf("status_flood: %0d ABORT by APB back to back, the FIFO never read",
                    FLOOD_BURST));
  env.hold_results();
  words.delete();
  repeat (FLOOD_BURST) words.push_back(op_word(OP_ABORT));
  push_mark = mon_apb_pushes.size();
  stop_mark = mon_stop_edges.size();
  flood_apb(words, 0, "ABORT burst");
  wait_cycles(100);
  wait_all_idle(256, "ABORT burst");
  flood_full("ABORT burst");
  flood_check_stops(push_mark, stop_mark, FLOOD_BURST, "ABORT burst");
  flood_drain(0, full, "ABORT burst");
  env.release_results();

  begin
    int unsigned fill_status = 0;
    int unsigned fill_abort = 0;
    int unsigned burst_status = 0;
    int unsigned burst_abort = 0;
    int unsigned jtag_status = 0;
    int unsigned jtag_abort = 0;

    tb_note("status_flood: the FIFO filled one record at a time, STATUS and ABORT mixed");
    env.hold_results();
    push_mark = mon_apb_pushes.size();
    stop_mark = mon_stop_edges.size();
    for (int unsigned i = 0; i < RES_DEPTH; i++) begin
      words.delete();
      if ($urandom_range(1)) begin
        words.push_back(op_word(OP_ABORT));
        fill_abort++;
      end else begin
        words.push_back(op_word(OP_STATUS));
        fill_status++;
      end
      flood_apb(words, 0, $sformatf("fill %0d", i));
      flood_settle($sformatf("fill %0d", i));
    end
    tb_note($sformatf("fill: %0d STATUS and %0d ABORT, each written before the next push",
                      fill_status, fill_abort));

    // A STATUS waits for room, so no later request can go ahead of it
    words.delete();
    words.push_back(op_word(OP_STATUS));
    flood_apb(words, 0, "waiting STATUS");
    wait_cycles(50);
    flood_full("waiting STATUS");

    tb_note("status_flood: ABORT and STATUS mixed by APB, with pushes by JTAG beside them");
    words.delete();
    for (int unsigned i = 0; i < FLOOD_BURST; i++) words.push_back(op_word(OP_ABORT));
    for (int unsigned i = 0; i < FLOOD_BURST / 5; i++) words.push_back(op_word(OP_STATUS));
    words.shuffle();
    foreach (words[i]) begin
      if (words[i][63:60] == OP_ABORT) burst_abort++;
      else burst_status++;
    end
    fork
      flood_apb(words, 12, "mixed burst");
      begin
        word64_t jtag_words[$] = '{op_word(OP_STATUS), op_word(OP_ABORT), op_word(OP_ABORT),
                                   op_word(OP_STATUS), op_word(OP_STATUS)};
        foreach (jtag_words[i]) begin
          flood_jtag(jtag_words[i], i > 0, "mixed burst");
          if (jtag_words[i][63:60] == OP_ABORT) jtag_abort++;
          else jtag_status++;
        end
        tb_note($sformatf("mixed burst: %0d STATUS and %0d ABORT pushed by JTAG", jtag_status,
                          jtag_abort));
      end
    join
    wait_cycles(100);
    wait_all_idle(256, "mixed burst");
    flood_full("mixed burst");
    flood_check_stops(push_mark, stop_mark, fill_abort + burst_abort + jtag_abort, "mixed burst");
    tb_note($sformatf("mixed burst: fill %0d STATUS and %0d ABORT, then %0d STATUS and %0d ABORT",
                      fill_status + 1, fill_abort, burst_status + jtag_status,
                      burst_abort + jtag_abort));
    flood_drain(fill_status + 1 + flood_min(burst_status + jtag_status, BYPASS_COUNT_LIMIT),
                fill_abort + flood_min(burst_abort + jtag_abort, BYPASS_COUNT_LIMIT),
                "mixed burst");
    env.release_results();
  end

  tb_note("status_flood: a RUN of every memory after the bursts");
  env.collector_on = 1;
  env.run_and_check(run_groups(8'hFF, 0, 0, 'b1));
  expect_idle_status("status_flood: end");
  traffic(0);
  finish("status_flood");
endtask
