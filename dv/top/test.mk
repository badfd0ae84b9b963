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

top_reset_clk_KNOWN_ISSUE := seed 1 fires the host checker's a_release_after_request after rst_n in mid-traffic (nmb_host_chk.sv)
top_link_errors_KNOWN_ISSUE := the ring hop signals are not documented in doc/link.rst yet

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

# Key-on schedule on the large build, its own process. Light mode follows
# test mode and the drawn power only, because checking every operation of 128
# memories triples the run time. The large build takes Verilator far longer to
# compile than the run takes, so the simulator runs it alone.
TESTS += top_keyon
top_keyon_FILES := $(TOP_TB_FILES)
top_keyon_TOP := tb_top
top_keyon_BUILD := large
top_keyon_ARGS := +test=keyon +light +timeout=6000000
top_keyon_SEEDS := 1
top_keyon_SIM_ONLY := 1
top_keyon_SIM_ONLY := yes
LONG_TESTS += top_keyon

top_reset_clk_KNOWN_ISSUE := the host checker assertion a_release_after_request fails after a 2-cycle rst_n in the simulator

# Transparent test: RUN alg=2 keeps every word, with a fault and with aborts
TESTS += top_infield
top_infield_FILES := $(TOP_TB_FILES)
top_infield_TOP := tb_top
top_infield_BUILD := small
top_infield_ARGS := +test=infield
top_infield_SEEDS := 1 2
