# Synthesis of the Full default build

SYNTH_TOP := wm_mbist_full
SYNTH_FILELIST := rtl/full_default.f
SYNTH_DIR := build/synth
PYTHON ?= python3

.PHONY: synth

synth:
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@test -f $(SYNTH_FILELIST) || { echo "synth: missing $(SYNTH_FILELIST)" >&2; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/*.v $(SYNTH_DIR)/*.json $(SYNTH_DIR)/*.txt $(SYNTH_DIR)/*.log
	@date +%s > $(SYNTH_DIR)/start_time
	SYNTH_TOP=$(SYNTH_TOP) SYNTH_FILELIST=$(SYNTH_FILELIST) SYNTH_DIR=$(SYNTH_DIR) TMPDIR=/tmp \
		yosys -q -l $(SYNTH_DIR)/synth.log -c syn/synth.tcl \
		|| { tail -n 30 $(SYNTH_DIR)/synth.log >&2; echo "synth: yosys failed" >&2; exit 1; }
	SYNTH_TOP=$(SYNTH_TOP) SYNTH_DIR=$(SYNTH_DIR) \
		sta -no_init -no_splash -exit syn/sta.tcl | tee $(SYNTH_DIR)/sta.log
	$(PYTHON) syn/macro_area.py
	$(PYTHON) syn/area_report.py --top $(SYNTH_TOP) $(SYNTH_DIR)/stat.json $(SYNTH_DIR)/sta_summary.txt \
		| tee $(SYNTH_DIR)/area.txt
	@echo "synth: finished in $$(( $$(date +%s) - $$(cat $(SYNTH_DIR)/start_time) )) s"
