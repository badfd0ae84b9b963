// Shared test steps

// Random functional traffic on every memory
task automatic traffic(int unsigned rate);
  foreach (env.agents[m]) env.agents[m].set_mode(rate == 0 ? FM_IDLE : FM_RANDOM, rate);
endtask

// Wait until a memory is in test mode
task automatic wait_busy(int unsigned mem, longint unsigned limit = 200_000);
  longint unsigned start = cycle;
  while (func_busy[mem] !== 1'b1) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      tb_error($sformatf("mem %0d never entered test mode", mem));
      return;
    end
  end
endtask

// Wait until any memory is in test mode
task automatic wait_any_busy(longint unsigned limit = 200_000);
  longint unsigned start = cycle;
  while (func_busy == '0) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      tb_error("no memory entered test mode");
      return;
    end
  end
endtask

// Every collar must be back in functional mode within the bound
task automatic wait_all_idle(longint unsigned limit, string why);
  longint unsigned start = cycle;
  while (func_busy != '0) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      tb_error($sformatf("func_busy 0x%0h still high %0d cycles after %s", func_busy, limit, why));
      return;
    end
  end
endtask

// Expect a completion for a command that must run at once, through APB
task automatic command_expect(word64_t word, longint unsigned limit = 20_000);
  cmd_rec cmd;
  env.issue(word, cmd);
  env.drain(limit, $sformatf("command 0x%016h", word));
endtask

// Put one fault into a memory and forget its shadow contents
function automatic void inject(int unsigned mem, fault_t fault);
  env.agents[mem].inject(fault);
endfunction

function automatic void clear_faults();
  foreach (env.agents[m]) env.agents[m].clear_faults();
endfunction

// Read the status register
task automatic read_status(output status_word_t status);
  logic [31:0] bits;
  env.apb.read_ok(REG_STATUS, bits);
  status = status_of(bits);
endtask

// The status register shows an idle engine with empty queues
task automatic expect_idle_status(string where);
  status_word_t status;
  read_status(status);
  env.check_status_word(status, where);
  if (status.busy || status.cmd_level != 0 || status.res_level != 0 || status.opcode != 0)
    tb_error($sformatf("%s: status 0x%08h is not idle", where, status));
endtask
