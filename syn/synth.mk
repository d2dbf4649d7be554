# Synthesis of the Full and Lean default builds

SYNTH_VARIANTS := full lean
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
	$(PYTHON) syn/macro_area.py
	$(PYTHON) syn/area_report.py --top wm_mbist_$* --variant $* \
		$(SYNTH_DIR)/stat.json $(SYNTH_DIR)/sta_summary.txt | tee $(SYNTH_DIR)/area.txt
	@echo "synth: $* finished in $$(( $$(date +%s) - $$(cat $(SYNTH_DIR)/start_time) )) s"
