// Top-level tests

`include "test_common.svh"
`include "test_smoke.svh"
`include "test_run.svh"
`include "test_faults.svh"
`include "test_commands.svh"
`include "test_abort.svh"
`include "test_resets.svh"
`include "test_link.svh"
`include "test_targets.svh"
`include "test_infield.svh"

task automatic run_test(string name);
  case (name)
    "smoke":            test_smoke();
    "registers":        test_registers();
    "run_groups":       test_run_groups();
    "run_mem":          test_run_mem();
    "run_all":          test_run_all();
    "run_user":         test_run_user();
    "faults":           test_faults();
    "diag_backpressure": test_diag_backpressure();
    "status":           test_status();
    "queue_full":       test_queue_full();
    "invalid":          test_invalid();
    "refusal":          test_refusal();
    "budget":           test_budget();
    "abort":            test_abort();
    "abort_sweep":      test_abort_sweep();
    "abort_dispatch":   test_abort_dispatch();
    "reset_clk":        test_reset_clk();
    "reset_tap":        test_reset_tap();
    "tck_stopped":      test_tck_stopped();
    "link_errors":      test_link_errors();
    "element_cost":     test_element_cost();
    "campaign":         test_campaign();
    "keyon":            test_keyon();
    "infield":          test_infield();
    default: begin
      tb_error($sformatf("no test named %s", name));
    end
  endcase
endtask
