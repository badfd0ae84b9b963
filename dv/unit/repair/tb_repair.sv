// Repair unit testbench

module tb_repair;
  import nmb_geom_pkg::*;
  import nmb_cfg::*;
  import nmb_pkg::*;

  localparam int unsigned PROG_TIME = 6;
  localparam int unsigned SENSE_TIME = 3;
  localparam logic [7:0] RETRY = 8'h33;
  localparam int unsigned CHAIN_LENGTH = NUM_MEMS * REPAIR_W + NUM_GROUPS;
  localparam int unsigned SPARES = SPARE_ROWS + SPARE_COLS;
  localparam int unsigned OP_TIMEOUT = 2_000_000;
  localparam longint unsigned TEST_TIMEOUT = 4_000_000;

  typedef logic [31:0] record_t;

  logic clk = 1'b0;
  logic rst_n;
  logic por_n;
  logic clk_rst_n;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // End a stuck run with its error count, about ten times the large build's length
  always @(posedge clk) begin
    if (cycle == TEST_TIMEOUT)
      $fatal(1, "repair: cycle watchdog, %0d cycles reached with %0d errors", cycle, errors);
  end

  assign clk_rst_n = rst_n && por_n;

  // Design and its surroundings
  nmb_repair_if bus ();

  logic chain_capture;
  logic chain_shift;
  logic chain_update;
  logic [NUM_MEMS:0] chain;
  logic [FUSE_AW-1:0] fuse_addr;
  logic [3:0] fuse_bit;
  logic fuse_prog;
  logic fuse_sense;
  logic [FUSE_DW-1:0] fuse_rdata;
  logic [31:0] fuse_status;
  logic repair_ready;
  logic repair_error;

  nmb_repair #(
      .CTRL_STAGES(1)
  ) dut (
      .clk            (clk),
      .rst_n          (clk_rst_n),
      .por_n          (por_n),
      .repair         (bus.repair),
      .chain_capture  (chain_capture),
      .chain_shift    (chain_shift),
      .chain_update   (chain_update),
      .chain_out      (chain[0]),
      .chain_in       (chain[NUM_MEMS]),
      .fuse_addr      (fuse_addr),
      .fuse_bit       (fuse_bit),
      .fuse_prog      (fuse_prog),
      .fuse_sense     (fuse_sense),
      .fuse_rdata     (fuse_rdata),
      .fuse_prog_time (16'(PROG_TIME)),
      .fuse_sense_time(16'(SENSE_TIME)),
      .fuse_retry     (RETRY),
      .fuse_status    (fuse_status),
      .repair_ready   (repair_ready),
      .repair_error   (repair_error)
  );

  tb_repair_efuse efuse (
      .clk       (clk),
      .rst_n     (clk_rst_n),
      .fuse_addr (fuse_addr),
      .fuse_bit  (fuse_bit),
      .fuse_prog (fuse_prog),
      .fuse_sense(fuse_sense),
      .fuse_rdata(fuse_rdata),
      .prog_time (PROG_TIME),
      .sense_time(SENSE_TIME)
  );

  // Chain stages of the design and collar segments modelled from the collar's document
  repair_t collar_reg[NUM_MEMS];
  repair_t corrupt[NUM_MEMS];
  logic corrupt_now = 1'b0;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    logic stage_capture;
    logic stage_shift;
    logic stage_update;
    logic stage_data;

    nmb_repair_stage u_stage (
        .clk        (clk),
        .rst_n      (clk_rst_n),
        .capture_in (chain_capture),
        .shift_in   (chain_shift),
        .update_in  (chain_update),
        .data_in    (chain[g*COLLARS_PER_GROUP]),
        .capture_out(stage_capture),
        .shift_out  (stage_shift),
        .update_out (stage_update),
        .data_out   (stage_data)
    );

    for (genvar c = 0; c < COLLARS_PER_GROUP; c++) begin : g_collar
      localparam int unsigned MEM = g * COLLARS_PER_GROUP + c;
      repair_t segment_q;
      repair_t register_q;
      logic data_in;

      assign data_in = (c == 0) ? stage_data : chain[MEM];

      always_ff @(posedge clk) begin
        if (!por_n) begin
          segment_q  <= '0;
          register_q <= '0;
        end else begin
          if (stage_capture) segment_q <= register_q;
          else if (stage_shift) segment_q <= {data_in, segment_q[REPAIR_W-1:1]};
          if (stage_update) register_q <= segment_q;
          else if (corrupt_now) register_q <= register_q ^ corrupt[MEM];
        end
      end

      assign chain[MEM+1] = segment_q[0];
      assign collar_reg[MEM] = register_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model, written from the specification
  // ---------------------------------------------------------------------------

  image_t model[NUM_MEMS];
  repair_t collar_model[NUM_MEMS];

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic spare_state_t state_of(image_t entry, int unsigned spare);
    if (spare < SPARE_ROWS) return entry.rows[spare].state;
    return entry.cols[spare-SPARE_ROWS].state;
  endfunction

  function automatic int unsigned line_of(image_t entry, int unsigned spare);
    if (spare < SPARE_ROWS) return int'(entry.rows[spare].row);
    return int'(entry.cols[spare-SPARE_ROWS].bit_index);
  endfunction

  // Collar register contents from chosen flags, line zero for a spare that is neither
  function automatic repair_t segment_of(image_t entry, bit from_chain);
    repair_t seg;
    seg = '0;
    for (int unsigned s = 0; s < SPARES; s++) begin
      spare_state_t state;
      logic used;
      logic defective;
      state = state_of(entry, s);
      used = from_chain ? state.chain_used : state.used;
      defective = from_chain ? state.chain_defective : state.defective;
      if (s < SPARE_ROWS) begin
        seg.rows[s].used = used;
        seg.rows[s].defective = defective;
        seg.rows[s].row = (used || defective) ? entry.rows[s].row : '0;
      end else begin
        seg.cols[s-SPARE_ROWS].used = used;
        seg.cols[s-SPARE_ROWS].defective = defective;
        seg.cols[s-SPARE_ROWS].bit_index = (used || defective) ? entry.cols[s-SPARE_ROWS].bit_index : '0;
      end
    end
    return seg;
  endfunction

  function automatic image_t with_chain_from_alloc(image_t entry);
    for (int unsigned s = 0; s < SPARE_ROWS; s++) begin
      entry.rows[s].state.chain_used = entry.rows[s].state.used;
      entry.rows[s].state.chain_defective = entry.rows[s].state.defective;
    end
    for (int unsigned s = 0; s < SPARE_COLS; s++) begin
      entry.cols[s].state.chain_used = entry.cols[s].state.used;
      entry.cols[s].state.chain_defective = entry.cols[s].state.defective;
    end
    return entry;
  endfunction

  function automatic logic [15:0] crc16(logic [15:0] words[$]);
    logic [15:0] crc;
    crc = 16'hFFFF;
    foreach (words[w]) begin
      for (int i = 15; i >= 0; i--) begin
        logic feedback;
        feedback = crc[15] ^ words[w][i];
        crc = {crc[14:0], 1'b0};
        if (feedback) crc = crc ^ 16'h1021;
      end
    end
    return crc;
  endfunction

  function automatic record_t make_record(int unsigned kind, int unsigned spare, int unsigned mem,
                                          int unsigned line);
    record_t record;
    record = '0;
    record[31:30] = 2'(kind);
    record[29] = (spare >= SPARE_ROWS);
    record[28] = 1'((spare >= SPARE_ROWS) ? spare - SPARE_ROWS : spare);
    record[27:21] = 7'(mem);
    record[13:0] = 14'(line);
    return record;
  endfunction

  // Segment words that FUSE PROGRAM must write for the model's image
  function automatic void expected_segment(output logic [15:0] words[$], output int unsigned count);
    record_t records[$];
    records = {};
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      for (int unsigned s = 0; s < SPARES; s++) begin
        spare_state_t state;
        state = state_of(model[m], s);
        if (state.chain_used && !state.repair_burned)
          records.push_back(make_record(1, s, m, line_of(model[m], s)));
        if (state.defective && !state.retire_burned)
          records.push_back(make_record(2, s, m, line_of(model[m], s)));
      end
    end
    count = records.size();
    words = {};
    words.push_back(16'h8000 | 16'(count));
    foreach (records[r]) begin
      words.push_back(records[r][31:16]);
      words.push_back(records[r][15:0]);
    end
    words.push_back(crc16(words));
    words.push_back(16'h0007);
  endfunction

  // Burned flags that a committed segment sets
  function automatic void model_mark_burned();
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      for (int unsigned s = 0; s < SPARE_ROWS; s++) begin
        if (model[m].rows[s].state.chain_used) model[m].rows[s].state.repair_burned = 1'b1;
        if (model[m].rows[s].state.defective) model[m].rows[s].state.retire_burned = 1'b1;
      end
      for (int unsigned s = 0; s < SPARE_COLS; s++) begin
        if (model[m].cols[s].state.chain_used) model[m].cols[s].state.repair_burned = 1'b1;
        if (model[m].cols[s].state.defective) model[m].cols[s].state.retire_burned = 1'b1;
      end
    end
  endfunction

  // Walk the array as FUSE LOAD does, reading every word as stored
  function automatic bit model_load(output int unsigned applied, output int unsigned skipped,
                                    output int unsigned first_free);
    int unsigned position;
    applied = 0;
    skipped = 0;
    for (int unsigned m = 0; m < NUM_MEMS; m++) model[m] = '0;
    position = 0;
    while (position < FUSE_WORDS) begin
      logic [15:0] header;
      int unsigned count;
      int unsigned segment_end;
      logic [15:0] words[$];
      header = efuse.array[position];
      if (header == '0) break;
      if (!header[15]) begin
        position++;
        continue;
      end
      count = header[6:0];
      segment_end = position + 2 * count + 3;
      if (segment_end > FUSE_WORDS) return 1'b0;
      if (efuse.array[segment_end-1][2:0] == 3'b000) begin
        skipped++;
        position = segment_end;
        continue;
      end
      words = {};
      for (int unsigned w = position; w < segment_end - 2; w++) words.push_back(efuse.array[w]);
      if (crc16(words) != efuse.array[segment_end-2]) return 1'b0;
      for (int unsigned r = 0; r < count; r++) begin
        record_t record;
        int unsigned mem;
        int unsigned spare;
        record = {efuse.array[position+1+2*r], efuse.array[position+2+2*r]};
        mem = record[27:21];
        spare = record[29] ? SPARE_ROWS + record[28] : record[28];
        if (mem >= NUM_MEMS || (record[29] ? record[28] >= SPARE_COLS : record[28] >= SPARE_ROWS))
          continue;
        if (record[31:30] == 2'd1) begin
          if (spare < SPARE_ROWS) begin
            model[mem].rows[spare].state.used = 1'b1;
            model[mem].rows[spare].state.repair_burned = 1'b1;
            model[mem].rows[spare].row = RADDR_W'(record[13:0]);
          end else begin
            model[mem].cols[spare-SPARE_ROWS].state.used = 1'b1;
            model[mem].cols[spare-SPARE_ROWS].state.repair_burned = 1'b1;
            model[mem].cols[spare-SPARE_ROWS].bit_index = BIT_W'(record[13:0]);
          end
        end else if (record[31:30] == 2'd2) begin
          if (spare < SPARE_ROWS) begin
            model[mem].rows[spare].state.defective = 1'b1;
            model[mem].rows[spare].state.retire_burned = 1'b1;
          end else begin
            model[mem].cols[spare-SPARE_ROWS].state.defective = 1'b1;
            model[mem].cols[spare-SPARE_ROWS].state.retire_burned = 1'b1;
          end
        end
      end
      applied++;
      position = segment_end;
    end
    first_free = position;
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      model[m] = with_chain_from_alloc(model[m]);
      collar_model[m] = segment_of(model[m], 1'b1);
    end
    return 1'b1;
  endfunction

  // Image rebuilt from the collars after rst_n alone, burned flags kept
  function automatic void model_rebuild();
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      image_t rebuilt;
      rebuilt = '0;
      for (int unsigned s = 0; s < SPARE_ROWS; s++) begin
        rebuilt.rows[s].state.used = collar_model[m].rows[s].used;
        rebuilt.rows[s].state.defective = collar_model[m].rows[s].defective;
        rebuilt.rows[s].state.chain_used = collar_model[m].rows[s].used;
        rebuilt.rows[s].state.chain_defective = collar_model[m].rows[s].defective;
        rebuilt.rows[s].state.repair_burned = model[m].rows[s].state.repair_burned;
        rebuilt.rows[s].state.retire_burned = model[m].rows[s].state.retire_burned;
        rebuilt.rows[s].row = collar_model[m].rows[s].row;
      end
      for (int unsigned s = 0; s < SPARE_COLS; s++) begin
        rebuilt.cols[s].state.used = collar_model[m].cols[s].used;
        rebuilt.cols[s].state.defective = collar_model[m].cols[s].defective;
        rebuilt.cols[s].state.chain_used = collar_model[m].cols[s].used;
        rebuilt.cols[s].state.chain_defective = collar_model[m].cols[s].defective;
        rebuilt.cols[s].state.repair_burned = model[m].cols[s].state.repair_burned;
        rebuilt.cols[s].state.retire_burned = model[m].cols[s].state.retire_burned;
        rebuilt.cols[s].bit_index = collar_model[m].cols[s].bit_index;
      end
      model[m] = rebuilt;
    end
  endfunction

  // Image entry with a new allocation, as a REPAIR SOFT would find it
  function automatic image_t random_allocation(image_t entry);
    int unsigned free_spares[$];
    int unsigned spare;
    for (int unsigned s = 0; s < SPARES; s++) begin
      spare_state_t state;
      state = state_of(entry, s);
      if (!state.used && !state.defective) free_spares.push_back(s);
    end
    if (free_spares.size() != 0) begin
      spare = free_spares[$urandom_range(free_spares.size()-1)];
      if (spare < SPARE_ROWS) begin
        entry.rows[spare].state.used = 1'b1;
        entry.rows[spare].row = RADDR_W'($urandom);
      end else begin
        entry.cols[spare-SPARE_ROWS].state.used = 1'b1;
        entry.cols[spare-SPARE_ROWS].bit_index  = BIT_W'($urandom_range(MAX_WIDTH - 1));
      end
    end
    entry.tested = 1'b1;
    entry.analysed = 1'b1;
    entry.verdict = VD_REPAIRABLE;
    // Fill every bit of the failing settings, so that each column of the image RAM carries data
    for (int unsigned b = 0; b < $bits(settings_t); b++) entry.failing[b] = 1'($urandom);
    return entry;
  endfunction

  function automatic bit has_free_spare(image_t entry);
    for (int unsigned s = 0; s < SPARES; s++) begin
      spare_state_t state;
      state = state_of(entry, s);
      if (!state.used && !state.defective) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Scheduler side
  // ---------------------------------------------------------------------------

  initial begin
    bus.rd_valid = 1'b0;
    bus.rd_mem   = '0;
    bus.wr_valid = 1'b0;
    bus.wr_mem   = '0;
    bus.wr_data  = '0;
    bus.op_valid = 1'b0;
    bus.op       = RO_SHIFT;
    bus.abort    = 1'b0;
    bus.hold     = '0;
  end

  task automatic wait_port();
    int unsigned waited;
    waited = 0;
    while (!(bus.rd_ready && bus.wr_ready && bus.op_ready)) begin
      @(negedge clk);
      if (++waited > OP_TIMEOUT) $fatal(1, "repair: image port never opened");
    end
  endtask

  task automatic image_write(int unsigned mem, image_t entry);
    @(negedge clk);
    wait_port();
    bus.wr_valid = 1'b1;
    bus.wr_mem   = MEM_W'(mem);
    bus.wr_data  = entry;
    @(negedge clk);
    bus.wr_valid = 1'b0;
  endtask

  task automatic image_read(int unsigned mem, output image_t entry);
    @(negedge clk);
    wait_port();
    bus.rd_valid = 1'b1;
    bus.rd_mem   = MEM_W'(mem);
    @(negedge clk);
    bus.rd_valid = 1'b0;
    if (bus.rd_data_valid) fail("read data one cycle after the read");
    @(negedge clk);
    if (!bus.rd_data_valid) fail("no read data two cycles after the read");
    entry = bus.rd_data;
  endtask

  // Write the model's entries into the image
  task automatic load_image();
    for (int unsigned m = 0; m < NUM_MEMS; m++) image_write(m, model[m]);
  endtask

  task automatic check_image(string step);
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      image_t entry;
      image_read(m, entry);
      if (entry !== model[m])
        fail($sformatf("%s: image entry %0d is %h, expected %h", step, m, entry, model[m]));
    end
  endtask

  task automatic check_collars(string step);
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      if (collar_reg[m] !== collar_model[m])
        fail($sformatf(
             "%s: collar %0d holds %h, expected %h", step, m, collar_reg[m], collar_model[m]));
    end
  endtask

  longint unsigned op_start;
  longint unsigned op_cycles;

  // Start an operation, optionally abort it once the array has seen some pulses
  task automatic run_op(repair_op_e op, output rcode_e code, output logic [31:0] info,
                        input int abort_cycle = -1, input int abort_pulses = -1);
    int unsigned waited;
    @(negedge clk);
    wait_port();
    bus.op_valid = 1'b1;
    bus.op       = op;
    @(negedge clk);
    bus.op_valid = 1'b0;
    waited = 0;
    op_start = cycle;
    while (!bus.done) begin
      bus.abort = (abort_cycle >= 0 && waited == abort_cycle)
          || (abort_pulses >= 0 && efuse.prog_pulses >= abort_pulses && waited < OP_TIMEOUT);
      if (bus.rd_ready || bus.wr_ready || bus.op_ready)
        fail("image port open while an operation runs");
      @(negedge clk);
      if (++waited > OP_TIMEOUT) $fatal(1, "repair: operation %s never finished", op.name());
    end
    bus.abort = 1'b0;
    op_cycles = cycle - op_start + 1;
    code = bus.done_code;
    info = bus.done_info;
    if (!(bus.rd_ready && bus.wr_ready && bus.op_ready))
      fail("image port closed in the cycle of done");
    @(negedge clk);
    if (bus.done) fail("done high for more than one cycle");
  endtask

  task automatic expect_code(string step, rcode_e code, rcode_e expected);
    if (code != expected)
      fail($sformatf("%s: code %s, expected %s", step, code.name(), expected.name()));
  endtask

  task automatic wait_ready(string step);
    int unsigned waited;
    waited = 0;
    while (!(repair_ready && bus.ready)) begin
      @(negedge clk);
      if (++waited > OP_TIMEOUT) $fatal(1, "repair: %s never became ready", step);
    end
  endtask

  task automatic power_up();
    @(negedge clk);
    por_n = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (repair_ready || bus.ready || bus.rd_ready || bus.op_ready) fail("ready during reset");
    por_n = 1'b1;
    rst_n = 1'b1;
    wait_ready("power-up load");
  endtask

  // Shift the model's image and expect every taking memory in its collar
  task automatic shift_and_check(string step);
    rcode_e code;
    logic [31:0] info;
    run_op(RO_SHIFT, code, info);
    expect_code(step, code, RC_OK);
    if (info != '0) fail($sformatf("%s: done_info %h after a shift", step, info));
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      if (model[m].analysed && model[m].verdict == VD_REPAIRABLE && !bus.hold[m]) begin
        model[m] = with_chain_from_alloc(model[m]);
        collar_model[m] = segment_of(model[m], 1'b0);
      end
    end
    check_collars(step);
    check_image(step);
  endtask

  // Program and check the segment word by word against the model's
  task automatic program_and_check(string step);
    rcode_e code;
    logic [31:0] info;
    logic [15:0] words[$];
    int unsigned count;
    int unsigned base;
    base = 0;
    while (base < FUSE_WORDS && efuse.array[base] != '0) begin
      base = efuse.array[base][15] ? base + 2 * efuse.array[base][6:0] + 3 : base + 1;
    end
    expected_segment(words, count);
    run_op(RO_FUSE_PROGRAM, code, info);
    expect_code(step, code, RC_OK);
    if (info[31:24] != 8'(count))
      fail($sformatf("%s: %0d records burned, expected %0d", step, info[31:24], count));
    if (count == 0) begin
      if (info[23:15] != 9'(base))
        fail($sformatf("%s: first free word %0d, expected %0d", step, info[23:15], base));
    end else begin
      if (info[23:15] != 9'(base + words.size()))
        fail($sformatf(
             "%s: first free word %0d, expected %0d", step, info[23:15], base + words.size()));
      foreach (words[w]) begin
        if (efuse.array[base+w] !== words[w])
          fail($sformatf(
               "%s: fuse word %0d is %h, expected %h", step, base + w, efuse.array[base+w], words[w]
               ));
      end
      model_mark_burned();
    end
    if (fuse_status[19]) fail($sformatf("%s: FUSE_STATUS reports a failed program", step));
    check_image(step);
  endtask

  // Load on command and compare with the model's walk of the array
  task automatic load_and_check(string step, int unsigned loads = 1);
    rcode_e code;
    logic [31:0] info;
    int unsigned applied;
    int unsigned skipped;
    int unsigned first_free;
    if (!model_load(applied, skipped, first_free)) $fatal(1, "repair: model cannot load the array");
    run_op(RO_FUSE_LOAD, code, info);
    expect_code(step, code, RC_OK);
    if (info != {8'(applied), 8'(skipped), 2'(loads), 9'(first_free), 5'd0})
      fail($sformatf(
           "%s: done_info %h, expected applied %0d skipped %0d loads %0d free %0d",
           step,
           info,
           applied,
           skipped,
           loads,
           first_free
           ));
    if (fuse_status != {3'd0, 9'(first_free), fuse_status[19], 1'b0, 2'(loads), 8'(skipped), 8'(applied)})
      fail($sformatf("%s: FUSE_STATUS %h", step, fuse_status));
    if (!repair_ready || repair_error)
      fail($sformatf("%s: repair_ready or repair_error wrong", step));
    check_collars(step);
    check_image(step);
  endtask

  // New soft repairs on some memories with free spares
  task automatic allocate(int unsigned how_many);
    int unsigned done_count;
    done_count = 0;
    for (int unsigned tries = 0; tries < 4 * NUM_MEMS && done_count < how_many; tries++) begin
      int unsigned m;
      m = $urandom_range(NUM_MEMS - 1);
      if (has_free_spare(
              model[m]
          ) && !(model[m].analysed && model[m].verdict == VD_REPAIRABLE)) begin
        model[m] = random_allocation(model[m]);
        image_write(m, model[m]);
        done_count++;
      end
    end
    if (done_count == 0) fail("test set-up: no memory has a free spare left");
  endtask

  // Confirmed repairs leave the analysis, as REPAIR SOFT does after its re-test
  task automatic confirm_all();
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      if (model[m].analysed) begin
        model[m].analysed = 1'b0;
        model[m].verdict  = VD_CLEAN;
        model[m].failing  = '0;
        image_write(m, model[m]);
      end
    end
  endtask

  // Fail the set-up of a case whose segment would not fit
  task automatic check_room(string step);
    logic [15:0] words[$];
    int unsigned count;
    expected_segment(words, count);
    if (list_end() + words.size() > FUSE_WORDS)
      fail($sformatf("%s: no room left in the array", step));
  endtask

  function automatic int unsigned list_end();
    int unsigned base;
    base = 0;
    while (base < FUSE_WORDS && efuse.array[base] != '0) begin
      base = efuse.array[base][15] ? base + 2 * efuse.array[base][6:0] + 3 : base + 1;
    end
    return base;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  initial begin
    rcode_e code;
    logic [31:0] info;
    image_t entry;
    logic [15:0] words[$];
    int unsigned count;
    int unsigned base;
    int unsigned victim;
    int unsigned held;
    int unsigned bit_index;
    int unsigned pulses_before;
    int unsigned senses_before;

    rst_n = 1'b0;
    por_n = 1'b0;
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      model[m] = '0;
      collar_model[m] = '0;
      corrupt[m] = '0;
    end

    $display("repair: chain of %0d bits, %0d memories", CHAIN_LENGTH, NUM_MEMS);

    // Power-up with a blank array
    $display("repair: power-up load of a blank array");
    power_up();
    if (repair_error) fail("repair_error after a blank load");
    if (fuse_status != 32'h0001_0000)
      fail($sformatf("FUSE_STATUS %h after a blank load", fuse_status));
    if (efuse.prog_pulses != 0) fail("program pulses during a load");
    check_image("blank load");
    check_collars("blank load");

    // Image port: write, read, same-cycle forwarding, back-to-back reads
    $display("repair: image port");
    entry = random_allocation('0);
    image_write(3, entry);
    begin
      image_t readback;
      image_read(3, readback);
      if (readback !== entry) fail("image read after write");
    end
    @(negedge clk);
    bus.rd_valid = 1'b1;
    bus.rd_mem   = MEM_W'(5);
    bus.wr_valid = 1'b1;
    bus.wr_mem   = MEM_W'(5);
    bus.wr_data  = entry;
    @(negedge clk);
    bus.wr_valid = 1'b0;
    bus.rd_mem   = MEM_W'(3);
    @(negedge clk);
    bus.rd_valid = 1'b0;
    if (!bus.rd_data_valid || bus.rd_data !== entry)
      fail("read in the cycle of a write of one entry");
    @(negedge clk);
    if (!bus.rd_data_valid || bus.rd_data !== entry) fail("back-to-back read");
    @(negedge clk);
    if (bus.rd_data_valid) fail("read data without a read");
    image_write(3, '0);
    image_write(5, '0);
    check_image("image port");

    // Shift new allocations into the chain, some memories not taking theirs
    $display("repair: shift with read-back");
    allocate(4);
    for (int unsigned m = 0; m < NUM_MEMS; m += 4) begin
      if (!model[m].analysed && has_free_spare(model[m])) begin
        model[m] = random_allocation(model[m]);
        model[m].analysed = 1'b0;
        image_write(m, model[m]);
      end
    end
    shift_and_check("first shift");
    $display("repair: a shift took %0d cycles from its acceptance to done", op_cycles);
    shift_and_check("second shift");

    // A held memory keeps its own repair, and takes its allocation once released
    $display("repair: held memories left out of a shift");
    allocate(4);
    held = 0;
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      if (model[m].analysed && model[m].verdict == VD_REPAIRABLE && held < 2 &&
          segment_of(model[m], 1'b0) != collar_model[m]) begin
        bus.hold[m] = 1'b1;
        held++;
      end
    end
    if (held == 0) fail("test set-up: no new allocation to hold");
    shift_and_check("shift with held memories");
    bus.hold = '0;
    shift_and_check("shift after the release");

    // A corrupted collar gives CHAIN_ERROR and no update
    $display("repair: chain error on a corrupted collar");
    victim = $urandom_range(NUM_MEMS - 1);
    corrupt[victim] = repair_t'(1 << $urandom_range(REPAIR_W - 1));
    @(negedge clk);
    corrupt_now = 1'b1;
    @(negedge clk);
    corrupt_now = 1'b0;
    collar_model[victim] ^= corrupt[victim];
    allocate(1);
    run_op(RO_SHIFT, code, info);
    expect_code("corrupted collar", code, RC_CHAIN_ERROR);
    check_collars("corrupted collar");
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      image_t unchanged;
      unchanged = model[m];
      image_read(m, entry);
      if (entry !== unchanged) fail($sformatf("image entry %0d changed by a failed shift", m));
    end
    @(negedge clk);
    corrupt_now = 1'b1;
    @(negedge clk);
    corrupt_now = 1'b0;
    collar_model[victim] ^= corrupt[victim];
    shift_and_check("shift after the repair of the collar");

    // ABORT in mid-shift leaves collars and image as they were
    $display("repair: abort in mid-shift");
    confirm_all();
    allocate(1);
    run_op(RO_SHIFT, code, info, CHAIN_LENGTH / 2);
    expect_code("aborted shift", code, RC_ABORTED);
    check_collars("aborted shift");
    check_image("aborted shift");
    shift_and_check("shift after abort");

    // Program the soft repairs and check the segment
    $display("repair: fuse program");
    program_and_check("first program");
    pulses_before = efuse.prog_pulses;
    program_and_check("program with nothing to burn");
    if (efuse.prog_pulses != pulses_before) fail("pulses with nothing to burn");

    // Power cycle: the collars lose their repair and the load brings it back
    $display("repair: power cycle and load");
    confirm_all();
    power_up();
    begin
      int unsigned applied;
      int unsigned skipped;
      int unsigned first_free;
      void'(model_load(applied, skipped, first_free));
      if (fuse_status != {3'd0, 9'(first_free), 2'b00, 2'd1, 8'(skipped), 8'(applied)})
        fail($sformatf("FUSE_STATUS %h after power-up", fuse_status));
    end
    check_collars("power-up load");
    check_image("power-up load");

    // A weak bit that needs a second pulse
    $display("repair: weak bit programmed on the second pulse");
    allocate(1);
    shift_and_check("shift before the weak bit");
    check_room("shift before the weak bit");
    base = list_end();
    efuse.pulses_needed[base][15] = 2;
    program_and_check("weak header bit");
    if (efuse.pulses_seen[base][15] != 2) fail("weak bit not pulsed twice");
    confirm_all();

    // A bit that never verifies leaves the segment uncommitted
    $display("repair: bit that never verifies");
    allocate(1);
    shift_and_check("shift before the failing bit");
    check_room("shift before the failing bit");
    base = list_end();
    expected_segment(words, count);
    bit_index = 0;
    for (int b = 15; b >= 0; b--)
    if (words[1][b]) begin
      bit_index = b;
      break;
    end
    efuse.pulses_needed[base+1][bit_index] = 0;
    pulses_before = efuse.prog_pulses;
    run_op(RO_FUSE_PROGRAM, code, info);
    expect_code("failing bit", code, RC_FUSE_ERROR);
    if (efuse.pulses_seen[base+1][bit_index] != int'(RETRY[3:0]))
      fail($sformatf("failing bit pulsed %0d times", efuse.pulses_seen[base+1][bit_index]));
    if (efuse.array[base+words.size()-1] != '0) fail("commit mark programmed after a failure");
    if (info[31:24] != 0 || info[23:15] != 9'(base + words.size()))
      fail($sformatf("failing bit: done_info %h", info));
    if (!fuse_status[19]) fail("FUSE_STATUS does not report the failed program");
    check_image("failing bit");

    // The load skips the uncommitted segment and counts it
    $display("repair: load skips the uncommitted segment");
    load_and_check("load after a failed program");

    // The next program appends after the uncommitted segment
    $display("repair: program after an uncommitted segment");
    allocate(1);
    shift_and_check("shift after the skip");
    program_and_check("program after the skip");
    load_and_check("load after the appended segment");

    // ABORT in mid-program, then load, then program again
    $display("repair: abort in mid-program");
    allocate(1);
    shift_and_check("shift before the abort");
    check_room("shift before the abort");
    base = list_end();
    expected_segment(words, count);
    count = 0;
    for (int b = 0; b < 16; b++) count += words[0][b];
    pulses_before = efuse.prog_pulses;
    run_op(RO_FUSE_PROGRAM, code, info, -1, pulses_before + count + 2);
    expect_code("aborted program", code, RC_ABORTED);
    if (efuse.array[base] != words[0]) fail("header not complete after an abort");
    if (efuse.array[base+words.size()-1] != '0) fail("commit mark programmed after an abort");
    check_image("aborted program");
    load_and_check("load after the aborted program");
    allocate(1);
    shift_and_check("shift after the aborted program");
    program_and_check("program after the aborted program");
    load_and_check("load after the program that followed the abort");

    // A header whose bit 15 never verifies is a cut header
    $display("repair: cut header");
    allocate(1);
    shift_and_check("shift before the cut header");
    check_room("shift before the cut header");
    base = list_end();
    efuse.pulses_needed[base][15] = 0;
    run_op(RO_FUSE_PROGRAM, code, info);
    expect_code("cut header", code, RC_FUSE_ERROR);
    if (info[23:15] != 9'(base + 1))
      fail($sformatf("cut header: first free word %0d", info[23:15]));
    load_and_check("load over a cut header");
    allocate(1);
    shift_and_check("shift after the cut header");
    program_and_check("program after the cut header");
    load_and_check("load after the cut header");

    // A record read wrong twice fails the CRC once, and the reload passes
    $display("repair: CRC failure once");
    efuse.flips_left[2][0] = 2;
    load_and_check("CRC failure once", 2);

    // A record that always reads wrong fails three loads
    $display("repair: three failing loads");
    efuse.flips_left[2][0] = -1;
    run_op(RO_FUSE_LOAD, code, info);
    expect_code("three failing loads", code, RC_FUSE_ERROR);
    if (info[15:14] != 2'd3) fail($sformatf("%0d loads made, expected 3", info[15:14]));
    if (info[31:24] != 0) fail("segments applied after a failed load");
    if (!repair_ready || !repair_error || !bus.error)
      fail("repair_error not raised by a failed load");
    if (!fuse_status[18] || fuse_status[17:16] != 2'd3)
      fail($sformatf("FUSE_STATUS %h after a failed load", fuse_status));
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      model[m] = '0;
      collar_model[m] = '0;
    end
    check_collars("failed load");
    check_image("failed load");
    efuse.flips_left[2][0] = 0;
    load_and_check("load after the weak bit recovered");

    // A word whose two reads differ is read again
    $display("repair: double read with a retry");
    efuse.flips_left[0][15] = 1;
    load_and_check("unstable header read");

    // A word whose reads never agree fails every load
    $display("repair: unreadable word");
    efuse.alternate[1][0] = 1'b1;
    run_op(RO_FUSE_LOAD, code, info);
    expect_code("unreadable word", code, RC_FUSE_ERROR);
    if (info[15:14] != 2'd3) fail($sformatf("unreadable word: %0d loads made", info[15:14]));
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      model[m] = '0;
      collar_model[m] = '0;
    end
    check_collars("unreadable word");
    efuse.alternate[1][0] = 1'b0;
    load_and_check("load after the unreadable word");

    // A weak commit bit still leaves the segment committed
    $display("repair: weak commit bit");
    base = 2 * efuse.array[0][6:0] + 2;
    efuse.flips_left[base][0] = -1;
    load_and_check("weak commit bit");
    efuse.flips_left[base][0] = 0;

    // Retire a burned spare found defective, then power up
    $display("repair: retire a burned spare");
    victim = NUM_MEMS;
    bit_index = 0;
    for (int unsigned m = 0; m < NUM_MEMS && victim == NUM_MEMS; m++) begin
      for (int unsigned sp = 0; sp < SPARES; sp++) begin
        spare_state_t state;
        state = state_of(model[m], sp);
        if (victim == NUM_MEMS && state.repair_burned && !state.defective && has_free_spare(
                model[m]
            )) begin
          victim = m;
          bit_index = sp;
        end
      end
    end
    if (victim == NUM_MEMS) begin
      fail("test set-up: no burned spare to retire");
    end else begin
      if (bit_index < SPARE_ROWS) model[victim].rows[bit_index].state.defective = 1'b1;
      else model[victim].cols[bit_index-SPARE_ROWS].state.defective = 1'b1;
      model[victim] = random_allocation(model[victim]);
      image_write(victim, model[victim]);
      shift_and_check("shift of the retired spare");
      program_and_check("program of the retire record");
      confirm_all();
      power_up();
      begin
        int unsigned applied;
        int unsigned skipped;
        int unsigned first_free;
        void'(model_load(applied, skipped, first_free));
      end
      check_collars("power-up after the retire");
      check_image("power-up after the retire");
      if (bit_index < SPARE_ROWS ? !collar_reg[victim].rows[bit_index].defective
                                 : !collar_reg[victim].cols[bit_index-SPARE_ROWS].defective)
        fail("retired spare not marked defective after power-up");
    end

    // rst_n alone rebuilds the image from the chain and keeps the burned flags
    $display("repair: rst_n alone");
    allocate(1);
    shift_and_check("soft repairs before rst_n");
    senses_before = efuse.senses;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait_ready("rebuild after rst_n");
    if (efuse.senses != senses_before) fail("fuse activity after rst_n alone");
    model_rebuild();
    check_collars("rebuild after rst_n");
    check_image("rebuild after rst_n");
    if (fuse_status != '0 || repair_error) fail("FUSE_STATUS or repair_error kept over rst_n");

    // rst_n in mid-shift keeps the old repair
    $display("repair: rst_n in mid-shift");
    allocate(1);
    @(negedge clk);
    wait_port();
    bus.op_valid = 1'b1;
    bus.op = RO_SHIFT;
    @(negedge clk);
    bus.op_valid = 1'b0;
    repeat (CHAIN_LENGTH / 3) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    wait_ready("rebuild after rst_n in mid-shift");
    model_rebuild();
    check_collars("rst_n in mid-shift");
    check_image("rst_n in mid-shift");

    // rst_n in mid-program leaves the segment uncommitted, and the load skips it
    $display("repair: rst_n in mid-program");
    allocate(1);
    shift_and_check("shift before rst_n in mid-program");
    check_room("shift before rst_n in mid-program");
    base = list_end();
    expected_segment(words, count);
    count = 0;
    for (int b = 0; b < 16; b++) count += words[0][b];
    pulses_before = efuse.prog_pulses;
    @(negedge clk);
    wait_port();
    bus.op_valid = 1'b1;
    bus.op = RO_FUSE_PROGRAM;
    @(negedge clk);
    bus.op_valid = 1'b0;
    begin
      int unsigned waited;
      waited = 0;
      while (efuse.prog_pulses < pulses_before + count + 1) begin
        @(negedge clk);
        if (++waited > OP_TIMEOUT) $fatal(1, "repair: the header of the mid-program segment was never burned");
      end
    end
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    wait_ready("rebuild after rst_n in mid-program");
    if (efuse.array[base] != words[0]) fail("header not complete after rst_n in mid-program");
    if (efuse.array[base+words.size()-1] != '0) fail("commit mark programmed before rst_n");
    model_rebuild();
    check_collars("rst_n in mid-program");
    check_image("rst_n in mid-program");
    load_and_check("load after rst_n in mid-program");

    // ABORT while the list is walked burns nothing
    $display("repair: abort before any pulse");
    allocate(1);
    shift_and_check("shift before the early abort");
    check_room("shift before the early abort");
    pulses_before = efuse.prog_pulses;
    run_op(RO_FUSE_PROGRAM, code, info, 4);
    expect_code("early abort", code, RC_ABORTED);
    if (efuse.prog_pulses != pulses_before) fail("pulses after an early abort");
    check_image("early abort");

    // An unreadable header stops the program before any pulse
    $display("repair: unreadable header in the walk");
    efuse.alternate[0][15] = 1'b1;
    run_op(RO_FUSE_PROGRAM, code, info);
    expect_code("unreadable header", code, RC_FUSE_ERROR);
    if (efuse.prog_pulses != pulses_before) fail("pulses after an unreadable header");
    efuse.alternate[0][15] = 1'b0;

    // A zero bit that reads 1 fails the read-back CRC, and the segment stays uncommitted
    $display("repair: read-back CRC failure");
    base = list_end();
    expected_segment(words, count);
    bit_index = 0;
    for (int b = 0; b < 16; b++)
    if (!words[2][b]) begin
      bit_index = b;
      break;
    end
    efuse.flips_left[base+2][bit_index] = -1;
    run_op(RO_FUSE_PROGRAM, code, info);
    expect_code("read-back CRC failure", code, RC_FUSE_ERROR);
    if (efuse.array[base+words.size()-1] != '0) fail("commit mark programmed after a CRC failure");
    check_image("read-back CRC failure");
    efuse.flips_left[base+2][bit_index] = 0;
    load_and_check("load after the read-back CRC failure");

    // A full array refuses the segment before any pulse
    $display("repair: full array");
    base = list_end();
    for (int unsigned w = base; w < FUSE_WORDS - 4; w++) efuse.array[w] = 16'h0001;
    allocate(1);
    shift_and_check("shift before the full array");
    pulses_before = efuse.prog_pulses;
    run_op(RO_FUSE_PROGRAM, code, info);
    expect_code("full array", code, RC_FUSE_ERROR);
    if (efuse.prog_pulses != pulses_before) fail("pulses into a full array");
    if (info[23:15] != 9'(FUSE_WORDS - 4))
      fail($sformatf("full array: first free word %0d", info[23:15]));
    check_image("full array");
    load_and_check("load of a full array");

    // An array with no free word at all
    $display("repair: array with no free word");
    for (int unsigned w = FUSE_WORDS - 4; w < FUSE_WORDS; w++) efuse.array[w] = 16'h0001;
    allocate(1);
    shift_and_check("shift before the array with no free word");
    pulses_before = efuse.prog_pulses;
    run_op(RO_FUSE_PROGRAM, code, info);
    expect_code("no free word", code, RC_FUSE_ERROR);
    if (efuse.prog_pulses != pulses_before) fail("pulses into an array with no free word");
    if (info[23:15] != 9'(FUSE_WORDS))
      fail($sformatf("no free word: first free word %0d", info[23:15]));
    load_and_check("load of an array with no free word");

    if (efuse.errors != 0) fail($sformatf("%0d fuse timing errors", efuse.errors));
    if (errors != 0) $fatal(1, "repair tb failed with %0d errors", errors);
    $display("PASS: repair tb, %0d cycles, %0d program pulses, %0d senses", cycle,
             efuse.prog_pulses, efuse.senses);
    $finish;
  end

endmodule
