# Synthesis and timing of the default builds, collar areas of the Full reduced build,
# layout of the reduced builds and gate-level simulation of the default builds

SYNTH_VARIANTS := full lean
FLOW_SYNTH_DIR := build/flow_synth_
PNR_XP_CELLS ?= 1
PYTHON ?= python3

.PHONY: synth synth-flat synth-full_reduced $(SYNTH_VARIANTS:%=synth-%)

synth: $(SYNTH_VARIANTS:%=synth-%)
	$(MAKE) --no-print-directory synth-full_reduced COLLAR_DEFAULT_STAT=build/synth/stat.json

# The Full build keeps its reports in build/synth, Lean in build/synth_lean. The area
# per unit comes from a run that keeps the hierarchy, and the area target and the
# timing are judged on the flattened netlist of the layout flow's synthesis after
# repair_design and the hold repair have buffered it.
synth-full: SYNTH_DIR := build/synth
synth-lean: SYNTH_DIR := build/synth_lean

synth-flat: $(FLOW_SYNTH_DIR)full/netlist.v

# Flattened netlist of the layout flow's synthesis, one folder per default build, shared
# by make synth and make gls. It is made again when an input file or PNR_XP_CELLS changes.
FLOW_SYNTH_INPUTS := $(wildcard rtl/*.f rtl/*/*.v rtl/include/*.vh syn/wm_mbist.sdc syn/pnr/*.mk \
	syn/pnr/*.v)
FLOW_SYNTH = $(MAKE) --no-print-directory -C $(FLOW_SYNTH_DIR)$* -f $$FLOW_HOME/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/pnr/synth_$*.mk

.PRECIOUS: $(FLOW_SYNTH_DIR)%/netlist.v $(FLOW_SYNTH_DIR)%/options

$(FLOW_SYNTH_DIR)%/options: FORCE
	@mkdir -p $(@D)
	@echo "PNR_XP_CELLS=$(PNR_XP_CELLS)" | cmp -s - $@ || echo "PNR_XP_CELLS=$(PNR_XP_CELLS)" > $@

$(FLOW_SYNTH_DIR)%/netlist.v: $(FLOW_SYNTH_INPUTS) $(FLOW_SYNTH_DIR)%/options
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@rm -rf $(@D)/results $(@D)/reports $(@D)/logs $(@D)/objects $@
	@echo "synth: $* netlist from the layout flow's synthesis, log in $(@D)/flow.log"
	TMPDIR=/tmp $(FLOW_SYNTH) synth > $(@D)/flow.log 2>&1 \
		|| { tail -n 30 $(@D)/flow.log >&2; echo "synth: $* layout flow synthesis failed" >&2; exit 1; }
	cp $(@D)/results/asap7/wm_mbist_$*/base/1_2_yosys.v $@

$(SYNTH_VARIANTS:%=synth-%): synth-%: $(FLOW_SYNTH_DIR)%/netlist.v
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@test -f rtl/$*_default.f || { echo "synth: missing rtl/$*_default.f" >&2; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/*.v $(SYNTH_DIR)/*.json $(SYNTH_DIR)/*.txt $(SYNTH_DIR)/*.log \
		$(SYNTH_DIR)/*.sdc
	@date +%s > $(SYNTH_DIR)/start_time
	@echo "synth: $* default build, wm_mbist_$*, PNR_XP_CELLS=$(PNR_XP_CELLS), reports in $(SYNTH_DIR)"
	SYNTH_TOP=wm_mbist_$* SYNTH_FILELIST=rtl/$*_default.f SYNTH_DIR=$(SYNTH_DIR) \
		TMPDIR=/tmp PNR_XP_CELLS=$(PNR_XP_CELLS) yosys -q -l $(SYNTH_DIR)/synth.log -c syn/synth.tcl \
		|| { tail -n 30 $(SYNTH_DIR)/synth.log >&2; echo "synth: yosys failed" >&2; exit 1; }
	@echo "synth: $* flattened netlist before and after buffering, log in $(SYNTH_DIR)/sta.log"
	WM_SYNTH_DIR=$(CURDIR)/$(SYNTH_DIR) $(FLOW_SYNTH) RUN_SCRIPT=$(CURDIR)/syn/sta.tcl \
		RUN_LOG_NAME_STEM=wm_sta run > $(SYNTH_DIR)/sta.log 2>&1 \
		|| { grep -v STA-1111 $(SYNTH_DIR)/sta.log | tail -n 30 >&2; echo "synth: timing failed" >&2; exit 1; }
	grep '^sta:' $(SYNTH_DIR)/sta.log
	$(PYTHON) syn/macro_area.py
	$(PYTHON) syn/area_report.py --top wm_mbist_$* --variant $* $(SYNTH_DIR)/stat.json \
		$(FLOW_SYNTH_DIR)$*/reports/asap7/wm_mbist_$*/base/synth_stat.txt \
		$(SYNTH_DIR)/sta_summary.txt | tee $(SYNTH_DIR)/area.txt
	@echo "synth: $* hierarchical run, timing and report took $$(( $$(date +%s) - $$(cat $(SYNTH_DIR)/start_time) )) s"

# Area of each collar shape from a hierarchical run of the Full reduced build, which holds
# the only ROM. make synth runs it last and prints the Full default build's figures beside it.
# A second run of the same build at INFIELD 0 gives the in-field additions.
synth-full_reduced: SYNTH_DIR := build/synth_full_reduced
synth-full_reduced: BASE_DIR := build/synth_full_reduced_infield0

synth-full_reduced:
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@test -f rtl/full_reduced.f || { echo "synth: missing rtl/full_reduced.f" >&2; exit 1; }
	@test -f rtl/full_reduced.params || { echo "synth: missing rtl/full_reduced.params" >&2; exit 1; }
	@grep -Eq '^[[:space:]]*INFIELD[[:space:]]*=[[:space:]]*1[[:space:]]*$$' rtl/full_reduced.params \
		|| { echo "synth: rtl/full_reduced.params does not set INFIELD=1" >&2; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/*.v $(SYNTH_DIR)/*.json $(SYNTH_DIR)/*.txt $(SYNTH_DIR)/*.log
	@date +%s > $(SYNTH_DIR)/start_time
	@echo "synth: full reduced build, wm_mbist_full, PNR_XP_CELLS=$(PNR_XP_CELLS), reports in $(SYNTH_DIR)"
	SYNTH_TOP=wm_mbist_full SYNTH_FILELIST=rtl/full_reduced.f SYNTH_PARAMS=rtl/full_reduced.params \
		SYNTH_DIR=$(SYNTH_DIR) TMPDIR=/tmp PNR_XP_CELLS=$(PNR_XP_CELLS) \
		yosys -q -l $(SYNTH_DIR)/synth.log -c syn/synth.tcl \
		|| { tail -n 30 $(SYNTH_DIR)/synth.log >&2; echo "synth: yosys failed" >&2; exit 1; }
	$(PYTHON) syn/collar_area.py --top wm_mbist_full --params rtl/full_reduced.params \
		$(if $(COLLAR_DEFAULT_STAT),--default $(COLLAR_DEFAULT_STAT)) \
		$(SYNTH_DIR)/stat.json | tee $(SYNTH_DIR)/collar_area.txt
	@mkdir -p $(BASE_DIR)
	@rm -f $(BASE_DIR)/*.v $(BASE_DIR)/*.json $(BASE_DIR)/*.txt $(BASE_DIR)/*.log
	sed -E 's/^[[:space:]]*INFIELD[[:space:]]*=.*$$/INFIELD=0/' rtl/full_reduced.params \
		> $(BASE_DIR)/full_reduced.params
	@echo "synth: full reduced build at INFIELD 0, reports in $(BASE_DIR)"
	SYNTH_TOP=wm_mbist_full SYNTH_FILELIST=rtl/full_reduced.f \
		SYNTH_PARAMS=$(BASE_DIR)/full_reduced.params SYNTH_DIR=$(BASE_DIR) TMPDIR=/tmp \
		PNR_XP_CELLS=$(PNR_XP_CELLS) yosys -q -l $(BASE_DIR)/synth.log -c syn/synth.tcl \
		|| { tail -n 30 $(BASE_DIR)/synth.log >&2; echo "synth: yosys failed" >&2; exit 1; }
	$(PYTHON) syn/infield_area.py --top wm_mbist_full --params rtl/full_reduced.params \
		$(SYNTH_DIR)/stat.json $(BASE_DIR)/stat.json | tee $(SYNTH_DIR)/infield_area.txt
	@echo "synth: full reduced hierarchical run and report took $$(( $$(date +%s) - $$(cat $(SYNTH_DIR)/start_time) )) s"

# Layout of the reduced builds, one memory per shape, through detailed route and the
# report at both corners. The default builds pass 40,000 cells, so make synth times
# them instead. The two layouts run one after the other, because each detailed route
# needs much of the memory, and the second runs even when the first fails.
PNR_VARIANTS := full_reduced lean_reduced
PNR_FLOW = $(MAKE) --no-print-directory -C build/pnr_$* -f $$FLOW_HOME/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/pnr/config_$*.mk

.PHONY: pnr $(PNR_VARIANTS:%=pnr-%) $(PNR_VARIANTS:%=pnr-report-%)

pnr:
	status=0; \
	$(MAKE) --no-print-directory pnr-full_reduced || status=1; \
	$(MAKE) --no-print-directory pnr-lean_reduced || status=1; \
	exit $$status

# The flow picks up a stopped layout where it left off, so a folder started with
# other options must be removed first
$(PNR_VARIANTS:%=pnr-%): pnr-%:
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p build/pnr_$*
	@echo "PNR_XP_CELLS=$(PNR_XP_CELLS)" > build/pnr_$*/options.new
	@if [ -f build/pnr_$*/options ] && ! cmp -s build/pnr_$*/options build/pnr_$*/options.new; then \
		echo "pnr: build/pnr_$* was started with $$(cat build/pnr_$*/options), remove it first" >&2; \
		rm -f build/pnr_$*/options.new; exit 1; \
	fi
	@mv build/pnr_$*/options.new build/pnr_$*/options
	@date +%s > build/pnr_$*/start_time
	@echo "pnr: $* build through route, log in build/pnr_$*/flow.log"
	$(PNR_FLOW) finish > build/pnr_$*/flow.log 2>&1 \
		|| { tail -n 30 build/pnr_$*/flow.log >&2; echo "pnr: $* flow failed" >&2; exit 1; }
	@echo "pnr: $* flow finished in $$(( $$(date +%s) - $$(cat build/pnr_$*/start_time) )) s"
	$(MAKE) --no-print-directory pnr-report-$*

# Time the routed layout at both corners, then summarize and check it
$(PNR_VARIANTS:%=pnr-report-%): pnr-report-%:
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	@rm -f build/pnr_$*/reports/asap7/wm_mbist_$*/base/wm_signoff.txt \
		build/pnr_$*/reports/asap7/wm_mbist_$*/base/wm_failing.txt
	$(PNR_FLOW) RUN_SCRIPT=$(CURDIR)/syn/pnr/signoff.tcl RUN_LOG_NAME_STEM=wm_signoff run \
		> build/pnr_$*/signoff.log 2>&1 \
		|| { grep -v STA-1111 build/pnr_$*/signoff.log | tail -n 30 >&2; echo "pnr: $* signoff failed" >&2; exit 1; }
	grep '^signoff:' build/pnr_$*/signoff.log
	$(PYTHON) syn/pnr/pnr_report.py --variant $* --design wm_mbist_$(subst _reduced,,$*) \
		--nickname wm_mbist_$* build/pnr_$*

# Gate-level simulation of both default builds, each on the netlist of the layout
# flow's synthesis
GLS_VARIANTS := full lean

.PHONY: gls $(GLS_VARIANTS:%=gls-%) $(GLS_VARIANTS:%=gls-synth-%)

gls:
	status=0; \
	$(MAKE) --no-print-directory gls-full || status=1; \
	$(MAKE) --no-print-directory gls-lean || status=1; \
	exit $$status

$(GLS_VARIANTS:%=gls-%): gls-%: gls-synth-%
	bash scripts/gls.sh $*

$(GLS_VARIANTS:%=gls-synth-%): gls-synth-%: $(FLOW_SYNTH_DIR)%/netlist.v
