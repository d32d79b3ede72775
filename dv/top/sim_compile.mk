# Read by the make that Verilator runs on the generated C++ of the top-level
# simulators, after its own makefiles.

# Verilator inlines every test task of the testbench module into two
# coroutines of about 10 MB of C++ each, which it cannot split. gcc takes
# minutes to optimize each one, for code that runs only between clock edges,
# so they are compiled like the slow code, without optimization.
Vdbf_tb_top_dbf_tb_top__%.o: OPT_FAST = $(OPT_SLOW)
Vdbf_tb_top_dbf_tb_top__%.o: VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
