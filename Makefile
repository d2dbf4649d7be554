# wisent-mbist

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DELETE_ON_ERROR:
.SUFFIXES:

PYTHON ?= python3
BUILDS := full_default full_reduced lean_default lean_reduced

RTL_FORMAT_FILES = $(sort $(shell find rtl -name '*.v' -o -name '*.vh'))
VERIBLE_FORMAT := verible-verilog-format --flagfile=.verible-format

# The Full testbench connects the in-field handshake ports of the top
IFT_DEFINE := -DWM_INFIELD

# Verilator simulation builds. The generated C++ files are compiled one by one
# instead of in groups, because a one-line mutant changes only one or two of them
# and ccache then serves the rest from the test builds. The cold code, which runs
# once at start, is compiled without optimization.
SIM_CFLAGS ?= -O1
SIM_JOBS ?= $(shell nproc)
SIM_GROUPS := 0
SIM_OPTIONS := --binary --timing --assert --x-initial unique --x-assign unique \
	-O1 -j $(SIM_JOBS) --output-groups $(SIM_GROUPS) -Wno-fatal \
	-MAKEFLAGS OPT_FAST=$(SIM_CFLAGS) -MAKEFLAGS OPT_GLOBAL=$(SIM_CFLAGS) -MAKEFLAGS OPT_SLOW=-O0

# The testbench processes of tb_top are compiled like the cold code (dv/tb/tb_objects.mk)
TB_OPTIONS := -MAKEFLAGS --makefile=$(CURDIR)/dv/tb/tb_objects.mk

# Reuse compiled objects across builds and mutant copies
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(CURDIR)/build/ccache
endif

.PHONY: all lint waiver-check format format-check elab test detect bira mutants test-mutants formal coverage clean FORCE
.PHONY: $(BUILDS:%=lint-%) $(BUILDS:%=elab-%)

all: lint test elab

# Lint, format check and coverage waivers
lint: $(BUILDS:%=lint-%) format-check waiver-check

$(BUILDS:%=lint-%): lint-%:
	bash scripts/lint.sh $*

format-check:
	@test -n "$(RTL_FORMAT_FILES)" || { echo "format: no RTL files found"; exit 1; }
	@echo "format: checking $(words $(RTL_FORMAT_FILES)) files"
	$(VERIBLE_FORMAT) --verify --inplace $(RTL_FORMAT_FILES)
	@echo "format: clean"

# Resolve the coverage waivers against the sources
waiver-check:
	$(PYTHON) scripts/coverage.py check-waivers

format:
	@test -n "$(RTL_FORMAT_FILES)" || { echo "format: no RTL files found"; exit 1; }
	$(VERIBLE_FORMAT) --inplace $(RTL_FORMAT_FILES)

# Elaboration checks
elab: $(BUILDS:%=elab-%)

$(BUILDS:%=elab-%): elab-%:
	bash scripts/elab.sh $*

# Simulation binaries
# Verilator skips regeneration when no input changed, so these always run.
build/sim_%/Vtb: FORCE
	@mkdir -p $(@D)
	verilator $(SIM_OPTIONS) $(TB_OPTIONS) $(if $(filter reduced,$*),-DWM_BUILD_REDUCED) $(IFT_DEFINE) \
		--top-module tb_top --Mdir $(@D) -o Vtb -f rtl/full_$*.f -f dv/tb/tb.f

# The Lean default build runs two short tests and is needed by no mutant, so its model
# is compiled without optimization. That cuts its build to about a third, far more than
# its tests lose.
build/simlean_default/Vtb: SIM_MODEL_FLAGS = -MAKEFLAGS OPT_FAST=-O0

build/simlean_%/Vtb: FORCE
	@mkdir -p $(@D)
	verilator $(SIM_OPTIONS) $(TB_OPTIONS) $(SIM_MODEL_FLAGS) -DWM_LEAN $(if $(filter reduced,$*),-DWM_BUILD_REDUCED) \
		--top-module tb_top --Mdir $(@D) -o Vtb -f rtl/lean_$*.f -f dv/tb/tb.f

# Test builds of the reduced file lists without the ROM cluster, for the tests of an
# absent controller. They run only those short tests, so their model is compiled
# without optimization like the Lean default's.
NOROM_OPTIONS := -DWM_BUILD_NOROM -MAKEFLAGS OPT_FAST=-O0

build/sim_norom/Vtb: FORCE
	@mkdir -p $(@D)
	verilator $(SIM_OPTIONS) $(TB_OPTIONS) $(NOROM_OPTIONS) $(IFT_DEFINE) \
		--top-module tb_top --Mdir $(@D) -o Vtb -f rtl/full_reduced.f -f dv/tb/tb.f

build/simlean_norom/Vtb: FORCE
	@mkdir -p $(@D)
	verilator $(SIM_OPTIONS) $(TB_OPTIONS) $(NOROM_OPTIONS) -DWM_LEAN \
		--top-module tb_top --Mdir $(@D) -o Vtb -f rtl/lean_reduced.f -f dv/tb/tb.f

build/unit_%/Vtb: FORCE
	@mkdir -p $(@D)
	verilator $(SIM_OPTIONS) --top-module tb_$* --Mdir $(@D) -o Vtb -f dv/unit/$*/tb.f

# Coverage builds, one per simulation binary of the test list. The cold code is
# compiled without optimization, because the coverage setup is one function with
# a call per point and takes gcc many minutes at -O1.
COV_DIR := build/cov
COV_OPTIONS := --binary --timing --assert --x-initial unique --x-assign unique \
	-O1 -j $(SIM_JOBS) --output-groups $(SIM_GROUPS) -Wno-fatal \
	-MAKEFLAGS OPT_FAST=$(SIM_CFLAGS) -MAKEFLAGS OPT_SLOW=-O0 \
	--coverage-line --coverage-user -DWM_COVERAGE dv/coverage/coverage.vlt
COV_BINARIES := $(COV_DIR)/sim_default/Vtb $(COV_DIR)/sim_reduced/Vtb \
	$(COV_DIR)/simlean_default/Vtb $(COV_DIR)/simlean_reduced/Vtb \
	$(COV_DIR)/sim_norom/Vtb $(COV_DIR)/simlean_norom/Vtb \
	$(COV_DIR)/unit_march/Vtb $(COV_DIR)/unit_bira/Vtb $(COV_DIR)/unit_chain/Vtb \
	$(COV_DIR)/unit_collar_r32/Vtb $(COV_DIR)/unit_rom_model/Vtb
COV_JOBS ?= 3
COV_SIM_JOBS ?= 1

$(COV_DIR)/sim_%/Vtb: FORCE
	@mkdir -p $(@D)
	verilator $(COV_OPTIONS) $(if $(filter reduced,$*),-DWM_BUILD_REDUCED) $(IFT_DEFINE) \
		--top-module tb_top --Mdir $(@D) -o Vtb -f rtl/full_$*.f -f dv/tb/tb.f

$(COV_DIR)/simlean_%/Vtb: FORCE
	@mkdir -p $(@D)
	verilator $(COV_OPTIONS) -DWM_LEAN $(if $(filter reduced,$*),-DWM_BUILD_REDUCED) \
		--top-module tb_top --Mdir $(@D) -o Vtb -f rtl/lean_$*.f -f dv/tb/tb.f

$(COV_DIR)/sim_norom/Vtb: FORCE
	@mkdir -p $(@D)
	verilator $(COV_OPTIONS) -DWM_BUILD_NOROM $(IFT_DEFINE) \
		--top-module tb_top --Mdir $(@D) -o Vtb -f rtl/full_reduced.f -f dv/tb/tb.f

$(COV_DIR)/simlean_norom/Vtb: FORCE
	@mkdir -p $(@D)
	verilator $(COV_OPTIONS) -DWM_BUILD_NOROM -DWM_LEAN \
		--top-module tb_top --Mdir $(@D) -o Vtb -f rtl/lean_reduced.f -f dv/tb/tb.f

$(COV_DIR)/unit_%/Vtb: FORCE
	@mkdir -p $(@D)
	verilator $(COV_OPTIONS) --top-module tb_$* --Mdir $(@D) -o Vtb \
		-f dv/unit/$*/tb.f

# Detection target of the reference model
detect:
	$(PYTHON) dv/model/detect.py

# Repair analysis figure on the model's maps
BIRA_SEED ?= 7

bira: build/unit_bira/Vtb
	build/unit_bira/Vtb +verilator+rand+reset+2 +verilator+seed+$(BIRA_SEED) +seed=$(BIRA_SEED) \
		+out=build/unit_bira
	$(PYTHON) dv/model/check_bira.py build/unit_bira

# Tests and mutants
test:
	$(PYTHON) scripts/run_tests.py $(if $(JOBS),-j $(JOBS))

mutants:
	$(PYTHON) scripts/run_mutants.py $(if $(JOBS),-j $(JOBS))

# Both in one set of job slots, each mutant starting once its test has passed unmodified
test-mutants:
	$(PYTHON) scripts/run_mutants.py --with-tests $(if $(JOBS),-j $(JOBS))

# Unit proofs
formal:
	$(PYTHON) scripts/run_formal.py $(if $(JOBS),-j $(JOBS))

# Line, branch and covergroup coverage over the simulations of the test list.
# The report runs even when a test fails, and either failure fails the target.
# Builds and tests share COV_JOBS cores, three by default, because the machines are shared.
# Each build compiles with COV_SIM_JOBS jobs, one by default.
coverage:
	rm -rf $(COV_DIR)/data $(COV_DIR)/coverage.dat
	$(MAKE) --no-print-directory -j $(COV_JOBS) SIM_JOBS=$(COV_SIM_JOBS) $(COV_BINARIES)
	$(PYTHON) scripts/coverage.py list --dir $(COV_DIR)
	status=0; \
	$(PYTHON) scripts/run_tests.py -j $(COV_JOBS) --list $(COV_DIR)/list.txt \
		--known $(COV_DIR)/known_failing.txt --logs $(COV_DIR)/logs || status=1; \
	$(PYTHON) scripts/coverage.py report --dir $(COV_DIR) || status=1; \
	exit $$status

clean:
	rm -rf build

FORCE:

include syn/synth.mk
