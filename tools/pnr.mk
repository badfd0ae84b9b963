# Layout of units

PNR_CONFIG    ?= syn/pnr/config.mk
PNR_CHECK     ?= syn/pnr/check.py
PNR_CORES     ?= 2
PNR_EXE       ?= $(shell command -v laypnr)
PNR_EQ_WALL   ?= 1800
PNR_PLATFORM   = $(FLOW_HOME)/platforms/asap7

PNR_NAME       = $(SYNTH_UNIT_NAME)
PNR_DIR        = $(abspath $(BUILD_DIR))/pnr/$(BUILD)/$(PNR_NAME)
PNR_WORK       = $(PNR_DIR)/flow
PNR_RESULTS    = $(PNR_WORK)/results/asap7/$(PNR_NAME)/base
PNR_REPORTS    = $(PNR_WORK)/reports/asap7/$(PNR_NAME)/base
PNR_LOGS       = $(PNR_WORK)/logs/asap7/$(PNR_NAME)/base

# Slow-corner cell and macro libraries, for eqcheck's reading of the netlist
PNR_EQ_LIBS    = $(filter-out %.lef,$(SYNTH_LIBS))

# The flow runs from a clean environment, so that this make's variables and
# jobserver do not reach it
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(PNR_WORK) \
  NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$(PNR_EXE) \
  PNR_TOP=$(UNIT) PNR_NAME=$(PNR_NAME) PNR_NETLIST=$(PNR_DIR)/synth/$(UNIT).v \
  PNR_SDC=$(abspath $(SYNTH_SDC)) PNR_MACROS="$$macros" PNR_PINS=$$pins PNR_AREA=$$area \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr pnr-unit pnr-synth pnr-flow pnr-check pnr-eqcheck

# Synthesize the unit, with the inner stages that guide eqcheck
pnr-synth: SYNTH_STAGES = $(PNR_DIR)/synth/stages
pnr-synth: SYNTH_THREADS = $(PNR_CORES)
pnr-synth:
	@test -n "$(UNIT)" || { echo "pnr: set UNIT, for example UNIT=nmb_link_node"; exit 1; }
	@test -n "$(PNR_EXE)" || { echo "pnr: laypnr not found"; exit 1; }
	@rm -rf $(PNR_DIR)
	$(call SYNTH_RUN,$(UNIT),$(SYNTH_FILES),$(PNR_DIR)/synth,$(PARAMS))

# Place and route the netlist from floorplan to the final report
pnr-flow:
	@mkdir -p $(PNR_RESULTS) $(PNR_LOGS)
	@cp $(PNR_DIR)/synth/$(UNIT).v $(PNR_RESULTS)/1_2_yosys.v
	@cp $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@macros=$$(grep -ohE '^ *fake(ram|regfile)[0-9a-z_]+ ' $(PNR_RESULTS)/1_2_yosys.v | sort -u | tr -d ' ' | tr '\n' ' '); \
	  pins=$$(awk -v top=$(UNIT) '/^module /{inside = ($$2 ~ "^" top "[(]" || $$2 == top)} \
	    inside && /^ *(input|output|inout) /{width = 1; \
	    if (match($$0, /\[[0-9]+:[0-9]+\]/)) {split(substr($$0, RSTART + 1, RLENGTH - 2), r, ":"); \
	    width = (r[1] > r[2] ? r[1] - r[2] : r[2] - r[1]) + 1}; count += width} END{print count + 0}' \
	    $(PNR_RESULTS)/1_2_yosys.v); \
	  area=$$(awk '{for (i = 1; i < NF; i++) if ($$i == "area") print $$(i + 1)}' $(PNR_DIR)/synth/summary.txt); \
	  echo "pnr: $(PNR_NAME) on $(PNR_CORES) cores, $$pins pins, macros: $${macros:-none}, logs in $(PNR_LOGS)"; \
	  start=$$(date +%s); \
	  $(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1; status=$$?; \
	  echo "$$(( $$(date +%s) - start ))" > $(PNR_DIR)/flow_seconds; \
	  if [ $$status -ne 0 ]; then tail -20 $(PNR_DIR)/flow.log; echo "pnr: $(PNR_NAME) flow FAILED (exit $$status, see $(PNR_DIR)/flow.log)"; exit 1; fi

# Check routing, DRC and slack at both corners from the final reports
pnr-check:
	python3 $(PNR_CHECK) --reports $(PNR_REPORTS) --logs $(PNR_LOGS) \
	  --synth $(PNR_DIR)/synth/summary.txt --seconds $(PNR_DIR)/flow_seconds \
	  --summary $(PNR_DIR)/summary.txt

# Prove the routed netlist equal to the RTL
pnr-eqcheck:
	@rm -rf $(PNR_DIR)/eq && mkdir -p $(PNR_DIR)/eq/in
	@cp $(PNR_RESULTS)/6_final.v $(PNR_DIR)/eq/in/routed.v
	@echo "pnr: reference of $(UNIT) for eqcheck"
	@gatesyn ref --top $(UNIT) $(addprefix --lib ,$(PNR_EQ_LIBS)) --ignore-assertions \
	  $(addprefix -D ,$(SYNTH_DEFINES)) $(addprefix -G ,$(PARAMS)) -f $(SYNTH_FILES) \
	  -o $(PNR_DIR)/eq/in/ref.v --findings $(PNR_DIR)/eq/findings.txt > $(PNR_DIR)/eq/ref.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/eq/ref.log; echo "pnr: reference FAILED"; exit 1; }
	@clocks=$$(grep -qE '^ *input +tck *;|[(,] *tck *[,)]' $(PNR_RESULTS)/6_final.v && echo "clk, tck" || echo "clk"); \
	  { echo "input_paths:"; \
	    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	    echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	    echo "verilog_design1_top: '$(UNIT)'"; \
	    echo "verilog_design2_top: '$(UNIT)'"; \
	    echo "liberty_files: [$$(echo $(PNR_EQ_LIBS) | sed 's/ /, /g')]"; \
	    echo "mode: replace"; \
	    echo "golden_x: free"; \
	    echo "coarse_cells: true"; \
	    echo "clock: [$$clocks]"; \
	    case "$$clocks" in *tck*) echo "control_rule: off";; esac; \
	    echo "hints: ['in/stages']"; \
	    echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	    echo "threads: $(PNR_CORES)"; \
	    echo "report_json: report.json"; \
	  } > $(PNR_DIR)/eq/job.yaml
	@cp -r $(PNR_DIR)/synth/stages $(PNR_DIR)/eq/in/stages
	@echo "pnr: eqcheck of the routed $(PNR_NAME)"
	@cd $(PNR_DIR)/eq && start=$$(date +%s); eqcheck --config job.yaml > eqcheck.log 2>&1; status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  case $$status in 0) result=equivalent;; 1) result=different;; 2) result=no_answer;; *) result=error_$$status;; esac; \
	  echo "equivalence $$result seconds $$seconds" >> $(PNR_DIR)/summary.txt; \
	  echo "pnr: eqcheck $$result in $$seconds s (exit $$status, log $(PNR_DIR)/eq/eqcheck.log)"; \
	  test $$status -eq 0

# Run one unit end to end
pnr-unit:
	@$(MAKE) --no-print-directory pnr-synth
	@$(MAKE) --no-print-directory pnr-flow
	@$(MAKE) --no-print-directory pnr-check
	@$(MAKE) --no-print-directory pnr-eqcheck
	@echo "pnr: $(PNR_NAME) passed"; cat $(PNR_DIR)/summary.txt

# Gate-level runs of the small build's netlist in Poppy, from unknown values,
# with the platform's cell models and the RAM macros' models
GATE_NETLIST  ?= $(BUILD_DIR)/synth/small/nmb_top/nmb_top.v
GATE_DIR       = $(BUILD_DIR)/gate
GATE_CELLS     = $(sort $(wildcard $(PNR_PLATFORM)/verilog/stdcell/*RVT*.v)) \
                 $(PNR_PLATFORM)/verilog/stdcell/empty.v
GATE_PACKAGES  = $(shell grep -E '_pkg\.sv|nmb_cfg\.sv|nmb_if\.sv' rtl/small.f)

.PHONY: gate-smoke gate-reset

$(GATE_DIR)/gate.f: rtl/small.f rtl/asap7_models.f dv/top/tb_top.f
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST) (run make synth-small)"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@{ printf '%s\n' $(GATE_PACKAGES) $(GATE_NETLIST) $(GATE_CELLS); \
	   grep -v '^+define' rtl/asap7_models.f; \
	   echo '+incdir+syn/pnr/gate'; \
	   grep -v 'dv/sva/' dv/top/tb_top.f; } > $@

# $(1) test name
define GATE_RUN
	@echo "gate: $(1) on $(GATE_NETLIST)"
	@start=$$(date +%s); \
	  poppy sim -f $(GATE_DIR)/gate.f --top tb_top -nospecify --seed 1 +test=$(1) \
	    --cache $(GATE_DIR)/cache > $(GATE_DIR)/$(1).log 2>&1; status=$$?; \
	  grep -E '^(test|PASS|FAIL|ERROR)' $(GATE_DIR)/$(1).log | head -20; \
	  echo "gate: $(1) ended after $$(( $$(date +%s) - start )) s"; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(GATE_DIR)/$(1).log; then \
	    echo "gate: $(1) FAILED (log $(GATE_DIR)/$(1).log)"; exit 1; fi
endef

# Run the smoke test on the netlist
gate-smoke: $(GATE_DIR)/gate.f
	$(call GATE_RUN,smoke)

# Leave reset from unknown values with every control output known
gate-reset: $(GATE_DIR)/gate.f
	$(call GATE_RUN,reset_known)

# Take every unit of the list through the layout, then run the small build's
# netlist. Each line of the list is a target of its own, so `make -j3 pnr`
# lays out three units at once (two cores each). A failed unit is recorded
# and the others go on, so that the table is complete.
PNR_UNITS  ?= syn/pnr/units.txt
PNR_STATUS  = $(abspath $(BUILD_DIR))/pnr/status
PNR_LINES   = $(shell awk '$$1 != "" && $$1 !~ /^\#/ {print NR}' $(PNR_UNITS) 2>/dev/null)

.PHONY: pnr-gate $(addprefix pnr-line-,$(PNR_LINES))

$(addprefix pnr-line-,$(PNR_LINES)): pnr-line-%:
	@mkdir -p $(PNR_STATUS)
	@set -- $$(sed -n '$*p' $(PNR_UNITS)); build=$$1; unit=$$2; shift 2; params="$$*"; \
	  echo "pnr: ==== $$unit $$params ($$build build)"; \
	  if $(MAKE) --no-print-directory pnr-unit BUILD=$$build UNIT=$$unit PARAMS="$$params" \
	    > $(PNR_STATUS)/$*.log 2>&1 < /dev/null; then result=passed; else result=FAILED; fi; \
	  grep -E '^pnr: (eqcheck|.* FAILED)' $(PNR_STATUS)/$*.log; \
	  echo "$$result $$build $$unit$${params:+ $$params}" > $(PNR_STATUS)/$*; \
	  echo "pnr: $$unit$${params:+ $$params} ($$build build) $$result"

pnr-gate:
	@mkdir -p $(PNR_STATUS)
	@echo "pnr: ==== gate-level runs of the small build"
	@if { $(MAKE) --no-print-directory synth-small SYNTH_THREADS=$(PNR_CORES) \
	    && $(MAKE) --no-print-directory gate-smoke \
	    && $(MAKE) --no-print-directory gate-reset; } > $(PNR_STATUS)/gate.log 2>&1 < /dev/null; \
	  then result=passed; else result=FAILED; fi; \
	  grep -E '^gate: ' $(PNR_STATUS)/gate.log; \
	  echo "$$result gate-level runs" > $(PNR_STATUS)/gate

pnr:
	@test -f $(PNR_UNITS) || { echo "pnr: no unit list $(PNR_UNITS)"; exit 1; }
	@test -n "$(PNR_LINES)" || { echo "pnr: no unit in $(PNR_UNITS)"; exit 1; }
	@rm -rf $(PNR_STATUS)
	@$(MAKE) --no-print-directory $(addprefix pnr-line-,$(PNR_LINES)) pnr-gate
	@failed=0; for line in $(PNR_LINES) gate; do \
	    if [ ! -f $(PNR_STATUS)/$$line ]; then echo "pnr: no result for line $$line"; failed=1; \
	    elif ! grep -q '^passed ' $(PNR_STATUS)/$$line; then cat $(PNR_STATUS)/$$line; failed=1; fi; \
	  done; \
	  if [ $$failed -ne 0 ]; then echo "pnr: FAILED (logs in $(PNR_STATUS))"; exit 1; fi; \
	  echo "pnr: every unit and the gate-level runs passed"
