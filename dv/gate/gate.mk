GATE_SPLIT = $(SYN_BUILD)/reduced
GATE_BUILD = $(abspath $(BUILD))/gate
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_COMB_CELLS = $(addprefix $(GATE_CELL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
	OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v)
GATE_VERILATOR_CELLS = $(GATE_COMB_CELLS) dv/gate/dbf_gate_cells.v
GATE_ICARUS_CELLS = $(GATE_COMB_CELLS) $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v $(GATE_CELL_DIR)/empty.v
GATE_MACROS = dv/gate/fakeregfile_128x64.v
GATE_NETLIST = $(PYTHON) dv/gate/gate_netlist.py --split $(GATE_SPLIT) --clock-gate syn/dbf_clock_gate.v
GATE_TIME ?= /usr/bin/time -v
ICARUS ?= iverilog
VVP ?= vvp

# the per-module netlists of the reduced cluster, synthesized or taken from the cache
.PHONY: gate-netlists
gate-netlists: synth-split-reduced
	$(SYN_SPLIT_MAKE) SYN_SPLIT=$(GATE_SPLIT) netlists

# Units whose synthesized netlists replace their RTL in the top-level
# testbench. The other units stay RTL, because a simulator build with more
# of the netlist does not fit this machine (doc/verification.rst).
GATE_SIM_UNITS ?= dbf_cluster_aon_p0 dbf_tcu_p0 dbf_stream_switch_p0
GATE_SIM_TEST ?= smoke
GATE_SIM_SEED ?= 21

# Verilator's gate pass took most of the conversion of the RTL top level, and
# the reduced top-level tests pass without it and without C++ optimization
# (doc/verification.rst), so the netlist build goes the same way.
GATE_CONVERT ?= -fno-gate
GATE_OPT_FAST ?= -O0
GATE_SIM_DIR = $(GATE_BUILD)/sim
GATE_SIM_SRCS = $(TB_TOP_SRCS) dv/gate/dbf_gate_window.sv dv/gate/dbf_gate_binds.sv

# The cell models carry their own timescale of 1 ns, which the testbench
# files read after them would take, so every file is held to 1 ps.
$(GATE_SIM_DIR)/sim: $(TB_TOP_DEPS) $(GATE_MACROS) dv/gate/dbf_gate_cells.v dv/gate/gate.vlt \
		dv/gate/gate_netlist.py dv/gate/dbf_gate_window.sv dv/gate/dbf_gate_binds.sv | gate-netlists
	@mkdir -p $(GATE_SIM_DIR)/model
	$(GATE_NETLIST) --out $(GATE_SIM_DIR) --lists $(TB_TOP_RTL_LISTS) --units $(GATE_SIM_UNITS)
	cd $(GATE_SIM_DIR)/model && for source in $(TB_TOP_MODEL_SRCS); do \
		$(CC) -O2 -I$(CURDIR)/dv/model -c $(CURDIR)/$$source || exit 1; done
	rm -f $(GATE_SIM_DIR)/model/libdbf_tb_model.a
	ar rcs $(GATE_SIM_DIR)/model/libdbf_tb_model.a $(GATE_SIM_DIR)/model/*.o
	$(GATE_TIME) $(VERILATOR) --binary --timing --assert -Wno-fatal -Irtl/include -O2 \
		--MAKEFLAGS OPT_FAST=$(GATE_OPT_FAST) --x-assign unique --x-initial unique \
		--trace-saif --trace-underscore $(GATE_CONVERT) -j $(JOBS) -DDBF_GATE_NETLIST \
		--top-module dbf_tb_top $(RTL_REDUCED_PARAMS) -Idv/top --timescale-override 1ps/1ps -Wno-lint -Wno-style \
		dv/top/dbf_tb.vlt dv/gate/gate.vlt -f $(GATE_SIM_DIR)/rtl.f $(GATE_SIM_DIR)/netlist.v \
		$(GATE_VERILATOR_CELLS) $(GATE_MACROS) $(GATE_SIM_SRCS) \
		$(GATE_SIM_DIR)/model/libdbf_tb_model.a --MAKEFLAGS "-f $(CURDIR)/dv/top/sim_compile.mk" \
		--Mdir $(GATE_SIM_DIR)/obj -o $(GATE_SIM_DIR)/sim > $(GATE_SIM_DIR)/build.log 2>&1 \
		|| (tail -n 40 $(GATE_SIM_DIR)/build.log; exit 1)
	@grep -E "Elapsed|Maximum resident" $(GATE_SIM_DIR)/build.log

.PHONY: gate-sim
gate-sim: $(GATE_SIM_DIR)/sim
	@echo "netlist units: $(GATE_SIM_UNITS)"
	$(GATE_SIM_DIR)/sim +test=$(GATE_SIM_TEST) +verilator+seed+$(GATE_SIM_SEED) $(TB_TOP_RUN)

# Reset from X in Icarus. The listed units are netlists with the platform's
# cell models and every other unit is RTL, which Icarus also starts from X.
# Icarus needs 17 to 27 kB per leaf cell to compile a netlist with its cell
# timing, so each group is one run, the command processor's the largest at
# 6.8 GB. The five largest units are too large whole, and in the group tops
# only their own top-level cells are netlists, with their children as RTL.
GATE_RESET_GROUPS ?= aon small xch tops mem cp
GATE_RESET_aon = dbf_cluster_aon_p0
GATE_RESET_small = dbf_spm_p0 dbf_stream_switch_p0 dbf_tcu_p0 dbf_aut_p0
GATE_RESET_xch = dbf_xch_p0
GATE_RESET_mem = dbf_mem_p0
GATE_RESET_cp = dbf_cp_p0
GATE_SHALLOW_tops = dbf_ntt_p0 dbf_msa_p0 dbf_p2u_p0 dbf_ewu_p0 dbf_kxu_p0
GATE_RESET_DIR = $(GATE_BUILD)/reset
GATE_RESET_PARAMS = $(patsubst -G%,-Pdbf_gate_reset_tb.%,$(RTL_REDUCED_PARAMS))

$(GATE_RESET_DIR)/%/sim.vvp: dv/gate/dbf_gate_reset_tb.v dv/gate/gate_netlist.py $(GATE_MACROS) \
		$(shell cat rtl/*/*.f 2>/dev/null | grep -v '^[+-]') | gate-netlists
	@mkdir -p $(@D)
	$(GATE_NETLIST) --out $(@D) --lists rtl/dbf_cluster.f --monitor --units $(GATE_RESET_$*) \
		--shallow $(GATE_SHALLOW_$*)
	$(GATE_TIME) $(ICARUS) -g2012 -gspecify -Irtl/include -s dbf_gate_reset_tb $(GATE_RESET_PARAMS) \
		-o $@ -f $(@D)/rtl.f $(@D)/netlist.v $(GATE_ICARUS_CELLS) $(GATE_MACROS) \
		dv/gate/dbf_gate_reset_tb.v > $(@D)/build.log 2>&1 || (grep -v "warning\|sorry" $(@D)/build.log | tail -n 40; exit 1)
	@grep -E "Elapsed|Maximum resident" $(@D)/build.log

.PHONY: gate-reset $(addprefix gate-reset-,$(GATE_RESET_GROUPS))
gate-reset: $(addprefix gate-reset-,$(GATE_RESET_GROUPS))

$(addprefix gate-reset-,$(GATE_RESET_GROUPS)): gate-reset-%: $(GATE_RESET_DIR)/%/sim.vvp
	@echo "netlist units: $(GATE_RESET_$*) $(GATE_SHALLOW_$*)"
	$(GATE_TIME) $(VVP) -n $< > $(GATE_RESET_DIR)/$*/run.log 2>&1 || true
	@grep -E "^(port|unit|reset|Elapsed|Maximum resident)" $(GATE_RESET_DIR)/$*/run.log
	@grep -q "^reset check PASSED" $(GATE_RESET_DIR)/$*/run.log

# Activity of each window comes from two runs of one seed, stopped at its
# start and at its end (dv/gate/dbf_gate_window.sv).
GATE_POWER_DIR = $(GATE_BUILD)/power
GATE_POWER_LIBS = $(wildcard $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
	AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz OA_RVT_TT_nldm_211120.lib.gz \
	SIMPLE_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib)) \
	$(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
GATE_WINDOW_busy = +test=ntt_throughput +verilator+seed+23
GATE_WINDOW_quiesced = +test=qchannel +verilator+seed+14 +window_limit=400

$(GATE_POWER_DIR)/%.saif: $(GATE_SIM_DIR)/sim dv/gate/saif_window.py
	@mkdir -p $(@D)
	for edge in start end; do \
		$(GATE_SIM_DIR)/sim $(GATE_WINDOW_$*) $(TB_TOP_RUN) +window=$* +window_edge=$$edge \
			+saif=$(@D)/$*_$$edge.saif > $(@D)/$*_$$edge.log 2>&1; \
		grep -q "^activity window $* $$edge" $(@D)/$*_$$edge.log || { tail -n 20 $(@D)/$*_$$edge.log; exit 1; }; \
		grep "^activity window" $(@D)/$*_$$edge.log; \
	done
	$(PYTHON) dv/gate/saif_window.py $(@D)/$*_start.saif $(@D)/$*_end.saif $@

.PHONY: power
power: $(GATE_POWER_DIR)/busy.saif $(GATE_POWER_DIR)/quiesced.saif
	$(PYTHON) dv/gate/power.py --split $(GATE_SPLIT) --clock-gate syn/dbf_clock_gate.v \
		--tcl dv/gate/power.tcl --sta $(STA) --out $(GATE_POWER_DIR) --busy $(GATE_POWER_DIR)/busy.saif \
		--quiesced $(GATE_POWER_DIR)/quiesced.saif \
		--busy-log $(GATE_POWER_DIR)/busy_end.log --simulated $(GATE_SIM_UNITS) --libs $(GATE_POWER_LIBS)
