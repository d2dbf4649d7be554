# Testbench process objects

# Compile the files that hold only initial processes of tb_top like the cold code. Verilator
# inlines every task into the process that calls it, so the isolation runner alone becomes one
# 20 MB coroutine that gcc takes about ten minutes to optimize, most of it in incremental SSA
# updates, against under a minute without optimization. These processes only drive the
# stimulus, and the design logic, in files of its own, keeps OPT_FAST.
TB_PROCESS_SOURCES := $(shell grep -l '___eval_initial__' $(VM_CLASSES_FAST:%=%.cpp) \
	| xargs -r grep -L -E '^void [A-Za-z0-9_]+___(act|nba|ico)_')
TB_PROCESS_OBJECTS := $(TB_PROCESS_SOURCES:.cpp=.o)

# Stop when no file matches, because a Verilator that names its functions otherwise would
# silently bring back the long optimized compile
ifeq ($(TB_PROCESS_OBJECTS),)
$(error tb_objects.mk: no generated file holds only testbench processes, check the function names)
endif

# Keep the overrides private, so that the shared header the objects need is built with its own flags
$(TB_PROCESS_OBJECTS): private override OPT_FAST = $(OPT_SLOW)
$(TB_PROCESS_OBJECTS): private override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(TB_PROCESS_OBJECTS): $(VK_PCH_H).slow.gch
