# Team tool commands

# Simulator: $(1) design file list, $(2) testbench file list, $(3) top, $(4) seed, $(5) plusargs,
# $(6) cache folder, $(7) threads for the run and for its compile
SIM_CMD = poppy sim $(if $(1),-f $(1)) -f $(2) --top $(3) --seed $(4) --cache $(6) \
  --threads $(7) --build-threads $(7) $(5)

# Elaboration check: latches, loops, undriven and multiply driven nets refused
ELAB_CMD = gatesyn lint --top $(2) --rules chip --no-latches -f $(1)

# Tool versions, printed by make tool-versions
.PHONY: tool-versions
tool-versions:
	@poppy --version
	@gatesyn --version
	@laypnr -version
	@eqcheck --version

-include tools/synth.mk
-include tools/pnr.mk
