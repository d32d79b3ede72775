# Read by the make of the generated C++ of the top-level simulators, after
# the makefiles that Verilator writes.

# Verilator inlines every test task of the testbench module into two
# coroutines of about 10 MB of C++ each, which it cannot split. gcc takes
# minutes to optimize each one, for code that runs only between clock edges,
# so they are compiled like the slow code, without optimization and with its
# precompiled header. The override beats the OPT_FAST given on the command line.
# Both settings are private, because the fast precompiled header is also a
# prerequisite of these objects and would otherwise be built with them.
TB_TOP_OBJS := $(filter Vdbf_tb_top_dbf_tb_top__%.o,$(VK_OBJS_FAST))
$(TB_TOP_OBJS): private override OPT_FAST = $(OPT_SLOW)
$(TB_TOP_OBJS): private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(TB_TOP_OBJS): $(VK_PCH_H).slow.gch
