// Repair image access

module nmb_sched_image
  import nmb_cfg::*;
  import nmb_pkg::*;
  import nmb_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Repair unit's image port
    output logic               rd_valid,
    output logic   [MEM_W-1:0] rd_mem,
    input  logic               rd_ready,
    input  logic               rd_data_valid,
    input  image_t             rd_data,
    output logic               wr_valid,
    output logic   [MEM_W-1:0] wr_mem,
    output image_t             wr_data,
    input  logic               wr_ready,

    // Entry of the memory the dispatcher is about to send
    input  logic               flush,
    input  logic               want_valid,
    input  logic   [MEM_W-1:0] want_mem,
    output logic               have,
    output image_t             have_entry,

    // Job results
    input  logic                     upd_valid,
    output logic                     upd_ready,
    input  logic         [MEM_W-1:0] upd_mem,
    input  logic                     upd_failed,
    input  logic                     upd_retest,
    input  verdict_e                 upd_verdict,
    input  repair_t                  upd_repair,
    input  job_setting_t             upd_setting,
    output logic                     upd_idle,

    // Command sequences
    input  logic                       seq_rd_valid,
    input  logic   [        MEM_W-1:0] seq_rd_mem,
    output logic                       seq_rd_ready,
    output logic                       seq_rd_data_valid,
    output image_t                     seq_rd_data,
    output logic   [SETTING_SLOTS-1:0] seq_rd_stale,
    input  logic                       seq_wr_valid,
    input  logic   [        MEM_W-1:0] seq_wr_mem,
    input  image_t                     seq_wr_data,
    output logic                       seq_wr_ready,

    // Microcode writes
    input logic ucode_write
);

  typedef enum logic [1:0] {
    OWN_NONE,
    OWN_UPDATE,
    OWN_SEQUENCE,
    OWN_PREFETCH
  } owner_e;

  typedef enum logic [2:0] {
    UP_IDLE,
    UP_READ,
    UP_WAIT,
    UP_MERGE,
    UP_WRITE
  } update_state_e;

  // One read in flight at a time
  owner_e owner;
  logic [MEM_W-1:0] owner_mem;
  logic owner_stale;
  logic read_free;

  assign read_free = (owner == OWN_NONE);

  // Hold the job result being written back
  update_state_e up_state;
  logic up_writing;
  logic [MEM_W-1:0] up_mem;
  logic up_failed;
  logic up_retest;
  verdict_e up_verdict;
  repair_t up_repair;
  job_setting_t up_setting;
  image_t up_entry;
  slot_key_t up_key;
  logic [SETTING_SLOTS-1:0] up_hit;

  assign up_key.user = (up_setting.alg == ALG_USER);
  assign up_key.start = up_setting.start;
  assign up_key.pause = up_setting.pause;

  assign upd_ready = (up_state == UP_IDLE);
  assign upd_idle = (up_state == UP_IDLE);

  // Mark the code of every slot stale at a microcode write. A slot of alg 3 whose mark is set
  // refers to code that the microcode RAM no longer holds, so its memory counts as lost and
  // the slot is not re-tested. The write is taken through a register, so that the APB write
  // path ends at one flop.
  logic ucode_write_q;
  logic [NUM_MEMS-1:0][SETTING_SLOTS-1:0] code_stale;
  logic [SETTING_SLOTS-1:0] up_code_stale;
  logic [SETTING_SLOTS-1:0] read_code_stale;
  logic [SETTING_SLOTS-1:0] up_fresh;
  image_t up_merged;

  always_ff @(posedge clk) begin
    if (!rst_n) ucode_write_q <= 1'b0;
    else ucode_write_q <= ucode_write;
  end

  // Keep one prefetched entry
  logic buf_valid;
  logic [MEM_W-1:0] buf_mem;
  image_t buf_entry;


  assign have = buf_valid && (buf_mem == want_mem);
  assign have_entry = buf_entry;


  // Grant the read port, job results first
  logic rd_update;
  logic rd_sequence;
  logic rd_prefetch;

  always_comb begin
    rd_update   = 1'b0;
    rd_sequence = 1'b0;
    rd_prefetch = 1'b0;
    if (read_free) begin
      if (up_state == UP_READ) rd_update = 1'b1;
      else if (seq_rd_valid) rd_sequence = 1'b1;
      else if (want_valid && !have && !flush) rd_prefetch = 1'b1;
    end
  end

  assign rd_valid = rd_update || rd_sequence || rd_prefetch;
  assign rd_mem = rd_update ? up_mem : rd_sequence ? seq_rd_mem : want_mem;
  assign seq_rd_ready = rd_sequence && rd_ready;
  assign seq_rd_data_valid = rd_data_valid && (owner == OWN_SEQUENCE);

  // Grant the write port, job results first
  logic wr_update;

  assign wr_update = up_writing;
  assign wr_valid = wr_update || seq_wr_valid;
  assign wr_mem = wr_update ? up_mem : seq_wr_mem;
  assign wr_data = wr_update ? up_entry : seq_wr_data;
  assign seq_wr_ready = !wr_update && wr_ready;

  logic wr_fire;

  assign wr_fire = wr_valid && wr_ready;

  // Add a failing job's setting to the failing settings. A setting of alg 1 or 3 joins the slot
  // that it hit, or takes the lowest free slot, or is lost.
  function automatic settings_t failing_merged(settings_t old, job_setting_t setting,
                                               logic [SETTING_SLOTS-1:0] hit);
    settings_t failing;
    slot_t fresh;
    logic placed;
    failing = old;
    fresh.used = 1'b1;
    fresh.key.user = (setting.alg == ALG_USER);
    fresh.key.start = setting.start;
    fresh.key.pause = setting.pause;
    fresh.bg_mask = setting.bg_mask;
    placed = 1'b0;
    unique case (setting.alg)
      ALG_MARCH_C: begin
        failing.march_c = 1'b1;
        failing.march_c_bg = old.march_c_bg | setting.bg_mask;
      end
      ALG_TRANSPARENT: failing.transparent = 1'b1;
      default: begin
        for (int unsigned s = 0; s < SETTING_SLOTS; s++) begin
          if (!placed && hit[s]) begin
            failing.slots[s].bg_mask = old.slots[s].bg_mask | setting.bg_mask;
            placed = 1'b1;
          end
        end
        for (int unsigned s = 0; s < SETTING_SLOTS; s++) begin
          if (!placed && !old.slots[s].used) begin
            failing.slots[s] = fresh;
            placed = 1'b1;
          end
        end
        if (!placed) failing.lost = 1'b1;
      end
    endcase
    return failing;
  endfunction

  // Merge a job result into the entry
  function automatic image_t merged(image_t old, logic failed, logic retest, verdict_e verdict,
                                    repair_t alloc, job_setting_t setting,
                                    logic [SETTING_SLOTS-1:0] hit);
    image_t entry;
    entry = old;
    for (int unsigned i = 0; i < SPARE_ROWS; i++) begin
      entry.rows[i].state.used = alloc.rows[i].used;
      entry.rows[i].state.defective = alloc.rows[i].defective;
      if (alloc.rows[i].used && !old.rows[i].state.used) entry.rows[i].row = alloc.rows[i].row;
    end
    for (int unsigned i = 0; i < SPARE_COLS; i++) begin
      entry.cols[i].state.used = alloc.cols[i].used;
      entry.cols[i].state.defective = alloc.cols[i].defective;
      if (alloc.cols[i].used && !old.cols[i].state.used) begin
        entry.cols[i].bit_index = alloc.cols[i].bit_index;
      end
    end
    if (retest) begin
      entry.verdict = verdict;
    end else begin
      if (verdict > old.verdict) entry.verdict = verdict;
      entry.tested   = 1'b1;
      entry.analysed = 1'b0;
      if (failed) entry.failing = failing_merged(old.failing, setting, hit);
    end
    return entry;
  endfunction

  // Find the used slots of alg 3 in the entry read and in the entry merged
  logic [SETTING_SLOTS-1:0] read_user;
  logic [SETTING_SLOTS-1:0] up_user;

  for (genvar s = 0; s < SETTING_SLOTS; s++) begin : g_user
    assign read_user[s] = rd_data.failing.slots[s].used && rd_data.failing.slots[s].key.user;
    assign up_user[s]   = up_entry.failing.slots[s].used && up_entry.failing.slots[s].key.user;
  end

  // Merge from registers, fold the stale slots into the stored lost flag, and note the slots
  // that the job takes fresh
  always_comb begin
    up_merged = merged(up_entry, up_failed, up_retest, up_verdict, up_repair, up_setting, up_hit);
    up_merged.failing.lost = up_merged.failing.lost || ((up_user & up_code_stale) != '0);
    for (int unsigned s = 0; s < SETTING_SLOTS; s++) begin
      up_fresh[s] = up_merged.failing.slots[s].used && !up_entry.failing.slots[s].used;
    end
  end

  // Clear the mark of a slot that a failing job takes fresh. A microcode write wins, because
  // a mark left set can only make a memory count as not run.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_stale <= '0;
    end else if (ucode_write_q) begin
      code_stale <= '1;
    end else if (up_state == UP_MERGE) begin
      code_stale[up_mem] <= code_stale[up_mem] & ~up_fresh;
    end
  end

  // Select the marks of the entry being read a cycle after the read is granted, which is at
  // least one cycle before its data. No microcode write can fall in between, as a write
  // is refused while a command runs.
  always_ff @(posedge clk) begin
    if (!rst_n) read_code_stale <= '0;
    else read_code_stale <= code_stale[owner_mem];
  end

  // Show the command sequences the stale slots of alg 3, and the lost flag with them folded in
  assign seq_rd_stale = read_user & read_code_stale;

  always_comb begin
    seq_rd_data = rd_data;
    seq_rd_data.failing.lost = rd_data.failing.lost || (seq_rd_stale != '0);
  end

  logic prefetch_back;

  assign prefetch_back = rd_data_valid && (owner == OWN_PREFETCH);

  always_ff @(posedge clk) begin
    if (!rst_n) buf_entry <= '0;
    else if (prefetch_back) buf_entry <= rd_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner <= OWN_NONE;
      owner_mem <= '0;
      owner_stale <= 1'b0;
      buf_valid <= 1'b0;
      buf_mem <= '0;
      up_state <= UP_IDLE;
      up_writing <= 1'b0;
      up_mem <= '0;
      up_failed <= 1'b0;
      up_retest <= 1'b0;
      up_verdict <= VD_CLEAN;
      up_repair <= '0;
      up_setting <= '0;
      up_entry <= '0;
      up_hit <= '0;
      up_code_stale <= '0;
    end else begin
      // Track the read in flight
      if (rd_valid && rd_ready) begin
        owner <= rd_update ? OWN_UPDATE : rd_sequence ? OWN_SEQUENCE : OWN_PREFETCH;
        owner_mem <= rd_mem;
        owner_stale <= 1'b0;
      end else if (rd_data_valid) begin
        owner <= OWN_NONE;
      end

      // Drop a prefetch that a write or a new command has overtaken
      if ((wr_fire && (wr_mem == owner_mem)) || flush) owner_stale <= 1'b1;

      // Fill and invalidate the prefetch buffer. The entry takes every prefetch
      // read, and a read that a write or a new command has overtaken leaves the
      // buffer empty, so that the wide load follows two registers alone.
      if (prefetch_back) begin
        buf_valid <= !owner_stale && !flush && !(wr_fire && (wr_mem == owner_mem));
        buf_mem   <= owner_mem;
      end else if (flush || (wr_fire && (wr_mem == buf_mem))) begin
        buf_valid <= 1'b0;
      end

      // Write back a job result
      unique case (up_state)
        UP_IDLE: begin
          if (upd_valid) begin
            up_mem <= upd_mem;
            up_failed <= upd_failed;
            up_retest <= upd_retest;
            up_verdict <= upd_verdict;
            up_repair <= upd_repair;
            up_setting <= upd_setting;
            up_state <= UP_READ;
          end
        end
        UP_READ: begin
          if (rd_update && rd_ready) up_state <= UP_WAIT;
        end
        // Compare the slot keys as the entry arrives, and merge from registers in the next cycle
        UP_WAIT: begin
          if (rd_data_valid) begin
            up_entry <= rd_data;
            for (int unsigned s = 0; s < SETTING_SLOTS; s++) begin
              up_hit[s] <= rd_data.failing.slots[s].used && (rd_data.failing.slots[s].key == up_key);
            end
            up_code_stale <= code_stale[up_mem];
            up_state <= UP_MERGE;
          end
        end
        UP_MERGE: begin
          up_entry   <= up_merged;
          up_writing <= 1'b1;
          up_state   <= UP_WRITE;
        end
        UP_WRITE: begin
          if (wr_ready) begin
            up_writing <= 1'b0;
            up_state   <= UP_IDLE;
          end
        end
        default: up_state <= UP_IDLE;
      endcase
    end
  end

endmodule
