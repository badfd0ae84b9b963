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
`include "test_repair.svh"
`include "test_fuse.svh"
`include "test_safety.svh"
`include "test_infield.svh"
`include "test_infield_mode.svh"
`include "test_safety_infield.svh"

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
    "repair_rows_cols": test_repair();
    "repair_spare_row": test_repair_spare_row();
    "repair_verdicts":  test_repair_verdicts();
    "repair_retention": test_repair_retention();
    "repair_wordline":  test_repair_wordline();
    "repair_reset":     test_repair_reset();
    "repair_model":     test_repair_model();
    "fuse_power_up":    test_fuse_power_up();
    "fuse_crc_retry":   test_fuse_crc_retry();
    "fuse_commit_weak": test_fuse_commit_weak();
    "fuse_cut":         test_fuse_cut();
    "fuse_full":        test_fuse_full();
    "fuse_retire":      test_fuse_retire();
    "fuse_reset":       test_fuse_reset();
    "safety_lockstep_engine": test_safety_lockstep_engine();
    "safety_lockstep_sched":  test_safety_lockstep_sched();
    "safety_check_missed":    test_safety_check_missed();
    "safety_watchdog":        test_safety_watchdog();
    "safety_second_fault":    test_safety_second_fault();
    "safety_fuse_engine":     test_safety_fuse_engine();
    "safety_fuse_sched":      test_safety_fuse_sched();
    "safety_sched_hold":      test_safety_sched_hold();
    "safety_engine_hold":     test_safety_engine_hold();
    "infield":          test_infield();
    "infield_traffic":  test_infield_traffic();
    "infield_edges":    test_infield_edges();
    "infield_abort":    test_infield_abort();
    "infield_reset":    test_infield_reset();
    "infield_bound":    test_infield_bound();
    "infield_events":   test_infield_events();
    "infield_busy":     test_infield_busy();
    "infield_large":    test_infield_large();
    "infield_large_run": test_infield_large_run();
    "infield_repair_reset": test_infield_repair_reset();
    "safety_infield_engine":   test_safety_infield_engine();
    "safety_infield_sched":    test_safety_infield_sched();
    "safety_infield_check":    test_safety_infield_check();
    "safety_infield_watchdog": test_safety_infield_watchdog();
    "safety_infield_memory":   test_safety_infield_memory();
    default: begin
      tb_error($sformatf("no test named %s", name));
    end
  endcase
endtask
