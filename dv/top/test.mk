# Top-level tests of nmb_top

TOP_TB_FILES := dv/top/tb_top.f

# Small build, one test name per scenario
TOP_SMALL_TESTS := smoke registers run_groups run_mem run_all run_user faults \
  diag_backpressure status queue_full invalid refusal budget abort abort_sweep \
  abort_dispatch reset_clk reset_tap tck_stopped link_errors element_cost

define TOP_SMALL_TEST
TESTS += top_$(1)
top_$(1)_FILES := $(TOP_TB_FILES)
top_$(1)_TOP := tb_top
top_$(1)_BUILD := small
top_$(1)_ARGS := +test=$(1)
top_$(1)_SEEDS := 1 2
endef
$(foreach t,$(TOP_SMALL_TESTS),$(eval $(call TOP_SMALL_TEST,$(t))))

# Long runs take one seed
top_run_all_SEEDS := 3
top_abort_dispatch_SEEDS := 4
top_element_cost_SEEDS := 5


# Fault location campaign: 125 runs of 16 faults on the campaign build, in
# four processes that make can run in parallel
TOP_CAMPAIGN_PARTS := 0:32 32:31 63:31 94:31

define TOP_CAMPAIGN_TEST
TESTS += top_campaign_$(2)
top_campaign_$(2)_FILES := dv/top/campaign/campaign.f
top_campaign_$(2)_TOP := tb_top
top_campaign_$(2)_BUILD :=
top_campaign_$(2)_ARGS := +test=campaign +first_run=$(2) +runs=$(3) +timeout=40000000
top_campaign_$(2)_SEEDS := 1
top_campaign_$(2)_SIM_ONLY := yes
endef
$(foreach p,$(TOP_CAMPAIGN_PARTS),$(eval $(call TOP_CAMPAIGN_TEST,$(p),$(word 1,$(subst :, ,$(p))),$(word 2,$(subst :, ,$(p))))))

# Signature detection: the same 125 runs of 16 faults with the misr bit, in
# four processes
TOP_SIG_CAMPAIGN_PARTS := $(TOP_CAMPAIGN_PARTS)

define TOP_SIG_CAMPAIGN_TEST
TESTS += top_sig_campaign_$(2)
top_sig_campaign_$(2)_FILES := dv/top/campaign/campaign.f
top_sig_campaign_$(2)_TOP := tb_top
top_sig_campaign_$(2)_BUILD :=
top_sig_campaign_$(2)_ARGS := +test=sig_campaign +first_run=$(2) +runs=$(3) +timeout=40000000
top_sig_campaign_$(2)_SEEDS := 1
top_sig_campaign_$(2)_SIM_ONLY := yes
endef
$(foreach p,$(TOP_SIG_CAMPAIGN_PARTS),$(eval $(call TOP_SIG_CAMPAIGN_TEST,$(p),$(word 1,$(subst :, ,$(p))),$(word 2,$(subst :, ,$(p))))))

# Key-on schedule on the large build, in the simulator alone, because a
# Verilator build of the large build takes over 20 minutes. Light mode follows
# test mode and the drawn power only, because checking every operation of 128
# memories triples the run time. It is the longest run, so it runs ahead of
# every other job of a full machine. It takes one thread, like every other run,
# because most of its time is spent in one thread of the simulator and more
# threads cost far more CPU time than they save in wall time.
TESTS += top_keyon
top_keyon_FILES := $(TOP_TB_FILES)
top_keyon_TOP := tb_top
top_keyon_BUILD := large
top_keyon_ARGS := +test=keyon +light +timeout=6000000
top_keyon_SEEDS := 1
top_keyon_SIM_ONLY := yes
top_keyon_NICE := -10

# Redundancy analysis, soft repair and fuses. The fuse timing is written
# short (20 and 4 cycles) except in fuse_power_up, which burns its first
# segment with the default timing.
TOP_REPAIR_TESTS := repair_model repair_rows_cols repair_spare_row repair_verdicts repair_retention \
  repair_wordline repair_reset fuse_power_up fuse_crc_retry fuse_commit_weak fuse_cut fuse_full fuse_reset

$(foreach t,$(TOP_REPAIR_TESTS),$(eval $(call TOP_SMALL_TEST,$(t))))
$(foreach t,$(TOP_REPAIR_TESTS),$(eval top_$(t)_SEEDS := 1))
top_fuse_crc_retry_SEEDS := 1 2
top_fuse_commit_weak_SEEDS := 1 2
top_fuse_reset_SEEDS := 1 2

# Re-tests of REPAIR SOFT with the failing settings: the start and the pause
# of each setting, a pause taken from the PAUSE register, two slots on two
# memories, the lost flag, and a shift with nothing to re-test
TOP_RETEST_TESTS := retest_start retest_pause retest_pause_register retest_slots retest_lost \
  retest_shift
$(foreach t,$(TOP_RETEST_TESTS),$(eval $(call TOP_SMALL_TEST,$(t))))
$(foreach t,$(TOP_RETEST_TESTS),$(eval top_$(t)_SEEDS := 1))

# A microcode write between a failing RUN of alg 3 and REPAIR SOFT, then the
# same input with no write, and a write that leaves the code with no end, on
# two seeds
$(eval $(call TOP_SMALL_TEST,retest_ucode))
$(eval $(call TOP_SMALL_TEST,retest_ucode_unterminated))

# Microcode writes against the failing settings: an unchanged entry, stale and
# fresh slots of two memories with a merge into the stale one, a CONFIG
# outside the code beside March C with a second round, and writes that are
# refused, removed by ABORT or BUSY during INFIELD
TOP_RETEST_UCODE_TESTS := retest_ucode_slots retest_ucode_march retest_ucode_kept
$(foreach t,$(TOP_RETEST_UCODE_TESTS),$(eval $(call TOP_SMALL_TEST,$(t))))
$(foreach t,$(TOP_RETEST_UCODE_TESTS),$(eval top_$(t)_SEEDS := 1))

# Large build once, for the chain through all 128 collars. Verilator takes
# far longer to compile the large build than the simulator takes to run it,
# so it runs in the simulator alone.
TESTS += top_fuse_retire
top_fuse_retire_FILES := $(TOP_TB_FILES)
top_fuse_retire_TOP := tb_top
top_fuse_retire_BUILD := large
top_fuse_retire_ARGS := +test=fuse_retire
top_fuse_retire_SEEDS := 1
top_fuse_retire_SIM_ONLY := yes


# Safety faults in mid-RUN, small build
TOP_SAFETY_TESTS := safety_lockstep_engine safety_lockstep_sched safety_check_missed safety_watchdog \
  safety_second_fault
$(foreach t,$(TOP_SAFETY_TESTS),$(eval $(call TOP_SMALL_TEST,$(t))))

# Transparent test: RUN alg=2 keeps every word, with a fault and with aborts
TESTS += top_infield
top_infield_FILES := $(TOP_TB_FILES)
top_infield_TOP := tb_top
top_infield_BUILD := small
top_infield_ARGS := +test=infield
top_infield_SEEDS := 1 2

# In-field mode: windows, events and commands during the mode, small build
TOP_INFIELD_TESTS := infield_traffic infield_edges infield_abort infield_reset infield_bound \
  infield_events infield_busy infield_repair_reset infield_late_frame
$(foreach t,$(TOP_INFIELD_TESTS),$(eval $(call TOP_SMALL_TEST,$(t))))
$(foreach t,$(TOP_INFIELD_TESTS),$(eval top_$(t)_SEEDS := 1))
$(foreach t,$(TOP_INFIELD_TESTS),$(eval top_$(t)_ARGS += +timeout=2000000))

# One short in-field run on the large build, in the simulator alone
TESTS += top_infield_large
top_infield_large_FILES := $(TOP_TB_FILES)
top_infield_large_TOP := tb_top
top_infield_large_BUILD := large
top_infield_large_ARGS := +test=infield_large +timeout=400000
top_infield_large_SEEDS := 1
top_infield_large_SIM_ONLY := yes

# RUN alg=2 on two memories of the large build, in the simulator alone for the
# same reason as top_fuse_retire
TESTS += top_infield_large_run
top_infield_large_run_FILES := $(TOP_TB_FILES)
top_infield_large_run_TOP := tb_top
top_infield_large_run_BUILD := large
top_infield_large_run_ARGS := +test=infield_large_run
top_infield_large_run_SEEDS := 1
top_infield_large_run_SIM_ONLY := yes

# Safety faults in mid-FUSE PROGRAM and a difference between two copies held
# over many cycles, small build
TOP_SAFETY_HOLD_TESTS := safety_fuse_engine safety_fuse_sched safety_sched_hold safety_engine_hold
$(foreach t,$(TOP_SAFETY_HOLD_TESTS),$(eval $(call TOP_SMALL_TEST,$(t))))

# Safety faults in mid-INFIELD window, small build
TOP_SAFETY_INFIELD_TESTS := safety_infield_engine safety_infield_sched safety_infield_check \
  safety_infield_watchdog safety_infield_memory
$(foreach t,$(TOP_SAFETY_INFIELD_TESTS),$(eval $(call TOP_SMALL_TEST,$(t))))

# ABORT, faults and link protocol errors at the border of a dispatch, a pop
# and a push, with the scheduler's down and up ports watched, small build
TOP_BORDER_TESTS := abort_border fault_border stop_quiet abort_push protocol_error abort_results \
  result_border \
  unreachable_dispatch
$(foreach t,$(TOP_BORDER_TESTS),$(eval $(call TOP_SMALL_TEST,$(t))))
$(foreach t,$(TOP_BORDER_TESTS),$(eval top_$(t)_SEEDS := 1))
$(foreach t,$(TOP_BORDER_TESTS),$(eval top_$(t)_ARGS += +timeout=400000))

# Pause lengths at the memory port and JTAG pushes by the shortest TAP path,
# small build
TOP_PAUSE_PUSH_TESTS := pause_length jtag_back_to_back
$(foreach t,$(TOP_PAUSE_PUSH_TESTS),$(eval $(call TOP_SMALL_TEST,$(t))))

# JTAG tester rules broken: pushes closer than eight TCK cycles, and the
# first TCK edge of a TAP that powered up in Update-DR of CMD without trst_n,
# during por_n, during the fuse load and after it, small build
TOP_JTAG_RULE_TESTS := jtag_rules
$(foreach t,$(TOP_JTAG_RULE_TESTS),$(eval $(call TOP_SMALL_TEST,$(t))))
$(foreach t,$(TOP_JTAG_RULE_TESTS),$(eval top_$(t)_SEEDS := 1))

# STATUS and ABORT bursts against a full result FIFO that is never read,
# small build
TOP_FLOOD_TESTS := status_flood
$(foreach t,$(TOP_FLOOD_TESTS),$(eval $(call TOP_SMALL_TEST,$(t))))

# Random in-field mode with traffic, faults, commands, ABORT and rst_n,
# small build
TOP_RANDOM_INFIELD_TESTS := random_infield
$(foreach t,$(TOP_RANDOM_INFIELD_TESTS),$(eval $(call TOP_SMALL_TEST,$(t))))
$(foreach t,$(TOP_RANDOM_INFIELD_TESTS),$(eval top_$(t)_SEEDS := 1 2 3))
$(foreach t,$(TOP_RANDOM_INFIELD_TESTS),$(eval top_$(t)_ARGS += +timeout=1500000))

# APB and JTAG as two independent random hosts, with trst_n while idle and in
# mid-traffic, small build
$(eval $(call TOP_SMALL_TEST,random_hosts))
top_random_hosts_SEEDS := 1 2 3

# Random command mix through APB: RUN, DIAG, STATUS, ANALYZE, CONFIG, INVALID
# and ABORT, with the result reader paused at random and faults in a few
# memories, small build
TOP_RANDOM_TESTS := random_commands
$(foreach t,$(TOP_RANDOM_TESTS),$(eval $(call TOP_SMALL_TEST,$(t))))
top_random_commands_SEEDS := 1 2 3
top_random_commands_ARGS += +mix_cycles=400000

# Signature mode: signature RUNs at every read latency, memories with and
# without compare data, not tested for want of an expected signature, element
# cost, the stuck signature compare, a signature fail then its repair, a
# microcode write before the compare RUN of a failing alg 3 setting, also with
# a second failing signature RUN after the write, a March C flag and a flag set
# again after a write, ABORT and rst_n in every stage, an unreachable group and
# INFIELD, small build
TOP_SIGNATURE_TESTS := sig_latency sig_groups sig_not_tested sig_element_cost sig_check_stuck \
  sig_fail_repair sig_ucode sig_ucode_second_fail sig_ucode_fresh sig_abort sig_reset \
  sig_unreachable sig_infield
$(foreach t,$(TOP_SIGNATURE_TESTS),$(eval $(call TOP_SMALL_TEST,$(t))))
$(foreach t,$(TOP_SIGNATURE_TESTS),$(eval top_$(t)_SEEDS := 1))
top_sig_infield_ARGS += +timeout=2000000

# Resets through the reset tree: rst_n and por_n pulses in a RUN, at a JTAG
# push, in the shift of REPAIR SOFT and in in-field windows, an APB access and
# functional requests in every cycle around both ends of a reset, and a JTAG
# push held pending by rst_n, small build
TOP_RESET_TREE_TESTS := reset_traffic reset_edges reset_jtag_pending
$(foreach t,$(TOP_RESET_TREE_TESTS),$(eval $(call TOP_SMALL_TEST,$(t))))
top_reset_traffic_ARGS += +timeout=3000000

# Groups with and without compare data on the large build, in the simulator
# alone for the same reason as top_fuse_retire
TESTS += top_sig_groups_large
top_sig_groups_large_FILES := $(TOP_TB_FILES)
top_sig_groups_large_TOP := tb_top
top_sig_groups_large_BUILD := large
top_sig_groups_large_ARGS := +test=sig_groups_large
top_sig_groups_large_SEEDS := 1
top_sig_groups_large_SIM_ONLY := yes
