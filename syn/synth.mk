# Synthesis of the Full and Lean default builds, and layout of the Full default build

SYNTH_VARIANTS := full lean
SYNTH_FLAT_DIR := build/synth_flat
PYTHON ?= python3

.PHONY: synth $(SYNTH_VARIANTS:%=synth-%)

synth: $(SYNTH_VARIANTS:%=synth-%)

# The Full build keeps its reports in build/synth, Lean in build/synth_lean.
synth-full: SYNTH_DIR := build/synth
synth-lean: SYNTH_DIR := build/synth_lean

$(SYNTH_VARIANTS:%=synth-%): synth-%:
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@test -f rtl/$*_default.f || { echo "synth: missing rtl/$*_default.f" >&2; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/*.v $(SYNTH_DIR)/*.json $(SYNTH_DIR)/*.txt $(SYNTH_DIR)/*.log
	@date +%s > $(SYNTH_DIR)/start_time
	@echo "synth: $* default build, wm_mbist_$*, reports in $(SYNTH_DIR)"
	SYNTH_TOP=wm_mbist_$* SYNTH_FILELIST=rtl/$*_default.f SYNTH_DIR=$(SYNTH_DIR) TMPDIR=/tmp \
		yosys -q -l $(SYNTH_DIR)/synth.log -c syn/synth.tcl \
		|| { tail -n 30 $(SYNTH_DIR)/synth.log >&2; echo "synth: yosys failed" >&2; exit 1; }
	SYNTH_TOP=wm_mbist_$* SYNTH_DIR=$(SYNTH_DIR) \
		sta -no_init -no_splash -exit syn/sta.tcl | tee $(SYNTH_DIR)/sta.log
	@if [ "$*" = full ]; then \
		rm -rf $(SYNTH_FLAT_DIR) && mkdir -p $(SYNTH_FLAT_DIR) && \
		echo "synth: flattened netlist from the layout flow's synthesis, log in $(SYNTH_FLAT_DIR)/flow.log" && \
		$(MAKE) --no-print-directory -C $(SYNTH_FLAT_DIR) -f $$FLOW_HOME/Makefile \
			DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) synth > $(SYNTH_FLAT_DIR)/flow.log 2>&1 \
		|| { tail -n 30 $(SYNTH_FLAT_DIR)/flow.log >&2; echo "synth: layout flow synthesis failed" >&2; exit 1; }; \
	fi
	$(PYTHON) syn/macro_area.py
	$(PYTHON) syn/area_report.py --top wm_mbist_$* --variant $* \
		$(SYNTH_DIR)/stat.json $(SYNTH_DIR)/sta_summary.txt \
		$(if $(filter full,$*),$(SYNTH_FLAT_DIR)/reports/asap7/wm_mbist_full/base/synth_stat.txt) \
		| tee $(SYNTH_DIR)/area.txt
	@echo "synth: $* finished in $$(( $$(date +%s) - $$(cat $(SYNTH_DIR)/start_time) )) s"

# Layout of the Full default build through the platform flow, by default up to placement
PNR_CONFIG := syn/pnr/config.mk
PNR_DIR := build/pnr
PNR_STEP ?= place
PNR_STAGE_place := 3_place
PNR_STAGE_cts := 4_cts

.PHONY: pnr

pnr:
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	@test -n "$(PNR_STAGE_$(PNR_STEP))" || { echo "pnr: PNR_STEP must be place or cts" >&2; exit 1; }
	@mkdir -p $(PNR_DIR)
	@echo "pnr: running the flow to $(PNR_STEP), log in $(PNR_DIR)/flow_$(PNR_STEP).log"
	$(MAKE) --no-print-directory -C $(PNR_DIR) -f $$FLOW_HOME/Makefile \
		DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) $(PNR_STEP) > $(PNR_DIR)/flow_$(PNR_STEP).log 2>&1 \
		|| { tail -n 30 $(PNR_DIR)/flow_$(PNR_STEP).log >&2; echo "pnr: flow failed" >&2; exit 1; }
	$(MAKE) --no-print-directory -C $(PNR_DIR) -f $$FLOW_HOME/Makefile \
		DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) PNR_STAGE=$(PNR_STAGE_$(PNR_STEP)) \
		RUN_SCRIPT=$(CURDIR)/syn/pnr/slack.tcl RUN_LOG_NAME_STEM=slack_$(PNR_STEP) run \
		| grep '^slack:'
