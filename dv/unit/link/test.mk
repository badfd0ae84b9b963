# Link unit tests, small and large build

# Every run takes under a second, so the four binaries compile at -O0. The
# small binary of nmb_link_tb took 74 s of CPU to build and 2 s to run all its
# tests at -O1, and 54 s and 7 s at -O0.
LINK_VL_CFLAGS := OPT_FAST=-O0 OPT_SLOW=-O0

TESTS += link_smoke
link_smoke_FILES := dv/unit/link/link.f
link_smoke_TOP := nmb_link_tb
link_smoke_BUILD := small
link_smoke_ARGS := +test=smoke

TESTS += link_random
link_random_FILES := dv/unit/link/link.f
link_random_TOP := nmb_link_tb
link_random_BUILD := small
link_random_ARGS := +test=random +cycles=40000 +drop=20 +corrupt=20 +dup=10
link_random_SEEDS := 1 2 3

TESTS += link_dr4
link_dr4_FILES := dv/unit/link/link.f
link_dr4_TOP := nmb_link_tb
link_dr4_BUILD := small
link_dr4_ARGS := +test=dr4

TESTS += link_dr5
link_dr5_FILES := dv/unit/link/link.f
link_dr5_TOP := nmb_link_tb
link_dr5_BUILD := small
link_dr5_ARGS := +test=dr5

TESTS += link_unreachable
link_unreachable_FILES := dv/unit/link/link.f
link_unreachable_TOP := nmb_link_tb
link_unreachable_BUILD := small
link_unreachable_ARGS := +test=unreachable

TESTS += link_giveup
link_giveup_FILES := dv/unit/link/link.f
link_giveup_TOP := nmb_link_short_tb
link_giveup_BUILD := small
link_giveup_ARGS := +test=giveup
link_giveup_SEEDS := 1 2

TESTS += link_reset
link_reset_FILES := dv/unit/link/link.f
link_reset_TOP := nmb_link_tb
link_reset_BUILD := small
link_reset_ARGS := +test=reset
link_reset_SEEDS := 1 2

TESTS += link_smoke_large
link_smoke_large_FILES := dv/unit/link/link.f
link_smoke_large_TOP := nmb_link_tb
link_smoke_large_BUILD := large
link_smoke_large_ARGS := +test=smoke

TESTS += link_random_large
link_random_large_FILES := dv/unit/link/link.f
link_random_large_TOP := nmb_link_tb
link_random_large_BUILD := large
link_random_large_ARGS := +test=random +cycles=40000 +drop=20 +corrupt=20 +dup=10
link_random_large_SEEDS := 4 5

TESTS += link_directed_large
link_directed_large_FILES := dv/unit/link/link.f
link_directed_large_TOP := nmb_link_tb
link_directed_large_BUILD := large
link_directed_large_ARGS := +test=dr5

TESTS += link_unreachable_large
link_unreachable_large_FILES := dv/unit/link/link.f
link_unreachable_large_TOP := nmb_link_tb
link_unreachable_large_BUILD := large
link_unreachable_large_ARGS := +test=unreachable

TESTS += link_giveup_large
link_giveup_large_FILES := dv/unit/link/link.f
link_giveup_large_TOP := nmb_link_short_tb
link_giveup_large_BUILD := large
link_giveup_large_ARGS := +test=giveup

TESTS += link_events
link_events_FILES := dv/unit/link/link.f
link_events_TOP := nmb_link_tb
link_events_BUILD := small
link_events_ARGS := +test=random +cycles=40000 +drop=20 +corrupt=20 +dup=10 +events=20 +infield=1
link_events_SEEDS := 1 2

TESTS += link_backpressure
link_backpressure_FILES := dv/unit/link/link.f
link_backpressure_TOP := nmb_link_tb
link_backpressure_BUILD := small
link_backpressure_ARGS := +test=backpressure +cycles=30000 +events=20 +traffic=60
link_backpressure_SEEDS := 1 2

TESTS += link_infield
link_infield_FILES := dv/unit/link/link.f
link_infield_TOP := nmb_link_tb
link_infield_BUILD := small
link_infield_ARGS := +test=infield

TESTS += link_events_large
link_events_large_FILES := dv/unit/link/link.f
link_events_large_TOP := nmb_link_tb
link_events_large_BUILD := large
link_events_large_ARGS := +test=random +cycles=40000 +drop=20 +corrupt=20 +dup=10 +events=10 +infield=1
link_events_large_SEEDS := 6

TESTS += link_backpressure_large
link_backpressure_large_FILES := dv/unit/link/link.f
link_backpressure_large_TOP := nmb_link_tb
link_backpressure_large_BUILD := large
link_backpressure_large_ARGS := +test=backpressure +cycles=30000 +events=10 +traffic=30

TESTS += link_beats
link_beats_FILES := dv/unit/link/link.f
link_beats_TOP := nmb_link_tb
link_beats_BUILD := small
link_beats_ARGS := +test=beats

TESTS += link_beats_large
link_beats_large_FILES := dv/unit/link/link.f
link_beats_large_TOP := nmb_link_tb
link_beats_large_BUILD := large
link_beats_large_ARGS := +test=beats

TESTS += link_pairs
link_pairs_FILES := dv/unit/link/link.f
link_pairs_TOP := nmb_link_tb
link_pairs_BUILD := small
link_pairs_ARGS := +test=pairs

TESTS += link_pairs_large
link_pairs_large_FILES := dv/unit/link/link.f
link_pairs_large_TOP := nmb_link_tb
link_pairs_large_BUILD := large
link_pairs_large_ARGS := +test=pairs

# Proof that mutant row 16 is equivalent to the link node in both builds, and
# a control mutant that the same proof must refuse (outside CI)
LINK_PROOF_DIR := $(BUILD_DIR)/link_proof
LINK_ROW16_OLD := FRAG_W'(FRAGMENTS - 1)
LINK_ROW16_NEW := FRAG_W'(FRAGMENTS + 1)
LINK_CONTROL_NEW := FRAG_W'(FRAGMENTS - 2)

.PHONY: link-proof-row16
link-proof-row16:
	@for build in small large; do \
	  for kind in row16 control; do \
	    dir=$(LINK_PROOF_DIR)/$$kind-$$build; mkdir -p $$dir; \
	    new="$(LINK_ROW16_NEW)"; [ $$kind = control ] && new="$(LINK_CONTROL_NEW)"; \
	    sed "s/$(LINK_ROW16_OLD)/$$new/" rtl/link/nmb_link_node.sv > $$dir/nmb_link_node.sv; \
	    if cmp -s rtl/link/nmb_link_node.sv $$dir/nmb_link_node.sv; then \
	      echo "link-proof-row16: $$kind not applied, FAILED"; exit 1; fi; \
	    sed -e "s#@BUILD@#$$build#g" -e "s#@MUTANT@#$$dir#g" dv/unit/link/proof/node_mutant.ys > $$dir/proof.ys; \
	    echo "link-proof-row16: $$kind, $$build build"; \
	    yosys -q -l $$dir/proof.log -s $$dir/proof.ys > /dev/null 2>&1; status=$$?; \
	    grep -E "^Found [0-9]+ .equiv cells|are proven" $$dir/proof.log | tail -2; \
	    if [ $$kind = row16 ] && [ $$status -ne 0 ]; then \
	      echo "link-proof-row16: row 16 not proved equivalent, FAILED (log $$dir/proof.log)"; exit 1; fi; \
	    if [ $$kind = control ] && [ $$status -eq 0 ]; then \
	      echo "link-proof-row16: control mutant passed, the proof is vacuous, FAILED"; exit 1; fi; \
	  done; \
	done; echo "link-proof-row16: PASS"

TESTS += link_protocol
link_protocol_FILES := dv/unit/link/link.f
link_protocol_TOP := nmb_link_tb
link_protocol_BUILD := small
link_protocol_ARGS := +test=protocol +cycles=5000 +link_forged_frames

TESTS += link_protocol_large
link_protocol_large_FILES := dv/unit/link/link.f
link_protocol_large_TOP := nmb_link_tb
link_protocol_large_BUILD := large
link_protocol_large_ARGS := +test=protocol +cycles=5000 +link_forged_frames

TESTS += link_signature
link_signature_FILES := dv/unit/link/link.f
link_signature_TOP := nmb_link_tb
link_signature_BUILD := small
link_signature_ARGS := +test=signature +cycles=20000 +events=10 +infield=1
link_signature_SEEDS := 1 2

TESTS += link_signature_large
link_signature_large_FILES := dv/unit/link/link.f
link_signature_large_TOP := nmb_link_tb
link_signature_large_BUILD := large
link_signature_large_ARGS := +test=signature +cycles=20000 +events=3 +infield=1
link_signature_large_SEEDS := 4

$(foreach t,$(filter link_%,$(TESTS)),$(eval $(t)_VL_CFLAGS := $(LINK_VL_CFLAGS)))
