# Flow settings shared by every build on ASAP7

PNR_REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Sources from the variant's file list, with the clock gate on its cell
PNR_RTL_FILES := $(shell sed -n 's,^\(rtl/.*\.v\)$$,\1,p' $(PNR_REPO)/$(PNR_FILELIST))
export VERILOG_FILES = $(addprefix $(PNR_REPO)/,$(filter-out rtl/common/wm_clk_gate.v,$(PNR_RTL_FILES))) \
	$(PNR_REPO)/syn/pnr/wm_clk_gate_asap7.v
export VERILOG_INCLUDE_DIRS = $(PNR_REPO)/rtl/include
export SDC_FILE = $(PNR_REPO)/syn/wm_mbist.sdc

# Synthesis
# Area-oriented mapping, because the flow's repair steps size the few critical paths. The
# non-inverting flop is left out, as DFFHQNx1 with an inverter is smaller. The platform sets
# its cell list after this file, so the override keeps the addition.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export ABC_AREA = 1

# The xp drive strengths are used, as the routed layouts of both reduced builds with them
# are clean and meet timing at both corners. PNR_XP_CELLS=0 leaves them out.
PNR_XP_CELLS ?= 1
ifeq ($(PNR_XP_CELLS),1)
override export DONT_USE_CELLS = *x1p*_ASAP7* SDF* ICG* DFFHQx4_ASAP7_75t_R
else
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* DFFHQx4_ASAP7_75t_R
endif

# Slow corner for optimization, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Four threads at most, because the memory of detailed routing grows with the thread count
export NUM_CORES ?= $(shell n=$$(nproc); echo $$(( n > 4 ? 4 : n )))
