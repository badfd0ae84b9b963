// Fail log reference model

package nmb_log_model_pkg;

  import nmb_cfg::*;
  import nmb_pkg::*;

  class log_model;
    log_entry_t entries[$];
    bit overflow[COLLARS_PER_GROUP];
    int unsigned fails[COLLARS_PER_GROUP];

    function new();
      clear();
    endfunction

    function void clear();
      entries.delete();
      foreach (overflow[c]) overflow[c] = 0;
      foreach (fails[c]) fails[c] = 0;
    endfunction

    function log_model copy();
      log_model other = new();
      other.entries = entries;
      other.overflow = overflow;
      other.fails = fails;
      return other;
    endfunction

    function int find(logic [COLLAR_W-1:0] collar, maddr_t addr);
      foreach (entries[i]) begin
        if (entries[i].collar == collar && entries[i].addr == addr) return i;
      end
      return -1;
    endfunction

    // Apply one fail in arrival order
    function void apply(fail_t fail);
      int index;
      if (fails[fail.collar] < (1 << JOB_FAILS_W) - 1) fails[fail.collar]++;
      index = find(fail.collar, fail.addr);
      if (index >= 0) begin
        entries[index].map |= fail.map;
        if (entries[index].count != '1) entries[index].count++;
      end else if (entries.size() < LOG_DEPTH) begin
        log_entry_t entry;
        entry.collar = fail.collar;
        entry.addr = fail.addr;
        entry.map = fail.map;
        entry.count = 1;
        entry.element = fail.element;
        entry.bg = fail.bg;
        entries.push_back(entry);
      end else begin
        overflow[fail.collar] = 1;
      end
    endfunction

    // Answer a read-out request, with the collar's count and flag in every answer
    function diag_rsp_t lookup(diag_req_t req);
      diag_rsp_t rsp = '0;
      rsp.overflow = overflow[req.collar];
      rsp.fails = JOB_FAILS_W'(fails[req.collar]);
      for (int i = int'(req.from); i < entries.size(); i++) begin
        if (entries[i].collar == req.collar) begin
          rsp.found = 1'b1;
          rsp.index = LOG_AW'(i);
          rsp.entry = entries[i];
          return rsp;
        end
      end
      return rsp;
    endfunction

    function int unsigned count_of(logic [COLLAR_W-1:0] collar);
      int unsigned total = 0;
      foreach (entries[i]) if (entries[i].collar == collar) total++;
      return total;
    endfunction
  endclass

endpackage
