FLOW_HOME ?= /opt/orfs/flow
STA ?= sta
SYN_BUILD = $(abspath $(BUILD))/syn

# synth-<name> synthesizes SYN_TOP from the file list SYN_FILELIST
# and reports the worst setup slack at the slow corner
define syn_block
.PHONY: synth-$(1)
synth-$(1):
	$$(MAKE) --no-print-directory synth-block SYN_NAME=$(1) SYN_TOP=$(2) SYN_FILELIST="$(3)" \
		SYN_PARAMS="$(4)"
endef

SYN_NAME ?= $(SYN_TOP)
SYN_HIERARCHICAL ?= 0
SYN_MEMORY_MAX_BITS ?= 4096
SYN_REPORT ?= report_slack.tcl
SYN_MACRO_LIBS = $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
SYN_WORK = $(SYN_BUILD)/$(SYN_NAME)
SYN_SOURCES = $(sort $(foreach list,$(SYN_FILELIST),$(shell grep -v "^+" $(list))))

.PHONY: synth-block
synth-block:
	@test -n "$(SYN_TOP)" -a -n "$(SYN_FILELIST)" || (echo "set SYN_TOP and SYN_FILELIST"; exit 1)
	mkdir -p $(SYN_WORK)
	TMPDIR=/tmp SYN_TOP=$(SYN_TOP) SYN_DIR=$(CURDIR)/syn \
		SYN_FILES="$(abspath $(SYN_SOURCES))" SYN_INCLUDE=$(CURDIR)/rtl/include \
		SYN_PARAMS="$(SYN_PARAMS)" SYN_HIERARCHICAL=$(SYN_HIERARCHICAL) \
		SYN_MEMORY_MAX_BITS=$(SYN_MEMORY_MAX_BITS) \
		$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		WORK_HOME=$(SYN_WORK) synth > $(SYN_WORK)/flow.log 2>&1 \
		|| (tail -n 40 $(SYN_WORK)/flow.log; exit 1)
	SYN_TOP=$(SYN_TOP) SYN_DIR=$(CURDIR)/syn \
		SYN_NETLIST=$(SYN_WORK)/results/asap7/$(SYN_TOP)/base/1_2_yosys.v \
		SYN_LIBS="$(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/*_RVT_SS_*.lib*) $(SYN_MACRO_LIBS)" \
		sta -no_splash -exit syn/$(SYN_REPORT) > $(SYN_WORK)/timing.rpt 2>&1 \
		|| (tail -n 40 $(SYN_WORK)/timing.rpt; exit 1)
	@grep -E "^unit|^reset paths|^worst slack|^tns|^cells" $(SYN_WORK)/timing.rpt

$(eval $(call syn_block,mont,dbf_mont_mul,rtl/common/common.f))
$(eval $(call syn_block,barrett,dbf_barrett_mul_add,rtl/common/common.f))
$(eval $(call syn_block,butterfly,dbf_ntt_butterfly,rtl/common/common.f rtl/ntt/ntt.f))
$(eval $(call syn_block,ram,dbf_ram_1r1w,rtl/common/common.f,WIDTH 32 DEPTH 256))
$(eval $(call syn_block,ewu_lane,dbf_ewu_lane,rtl/common/common.f rtl/ewu/ewu.f))

# whole-cluster synthesis, one Yosys run per module and parameter set
# (syn/split.tcl, syn/synth_module.tcl), at most two at a time
SYN_LIB_DIR = $(SYN_BUILD)/lib
SYN_LIB_NAMES = asap7sc7p5t_AO_RVT_SS_nldm_211120 asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
	asap7sc7p5t_OA_RVT_SS_nldm_211120 asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120 \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123 fakeregfile_128x64
SYN_SPLIT_LIBS = $(SYN_LIB_NAMES:%=$(SYN_LIB_DIR)/%.lib)
SYN_JOBS ?= 2
SYN_SPLIT_MAKE = $(MAKE) --no-print-directory -f syn/split.mk -j $(SYN_JOBS) \
	FLOW_HOME=$(FLOW_HOME) SYN_LIBS="$(SYN_SPLIT_LIBS)" \
	SYN_DFF_LIB=$(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

$(SYN_LIB_DIR)/%.lib: $(FLOW_HOME)/platforms/asap7/lib/NLDM/%.lib.gz
	@mkdir -p $(@D)
	zcat $< > $@

$(SYN_LIB_DIR)/%.lib: $(FLOW_HOME)/platforms/asap7/lib/NLDM/%.lib
	@mkdir -p $(@D)
	cp $< $@

# split-<size> writes one RTLIL file per module into $(SYN_BUILD)/<size>
SYN_PARAMS_reduced = LANES 16 BANK_DEPTH 256 ARRAY_ROWS 4 ARRAY_COLS 16 ROWREG_DEPTH 512 \
	NUM_MODULI 16 WINDOW_DEPTH 16
SYN_PARAMS_full =

# the split is redone only when an RTL file or the split script changes,
# because the full size takes about ten minutes
SYN_RTL = $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.v rtl/include/*)

.PHONY: synth-split-reduced synth-split-full
synth-split-reduced synth-split-full: synth-split-%: $(SYN_BUILD)/%/modules.mk

$(SYN_BUILD)/%/modules.mk: $(SYN_RTL) syn/split.tcl | $(SYN_SPLIT_LIBS)
	@mkdir -p $(@D)
	SYN_MACRO_LIBS=$(SYN_LIB_DIR)/fakeregfile_128x64.lib $(YOSYS) -q -l $(@D)/split.log \
		-c syn/split.tcl -- $(@D) $(SYN_PARAMS_$*) > /dev/null

# synth-netlists-<size> synthesizes every module of the split and prints
# the leaf cells under each instance of the top level
.PHONY: synth-netlists-reduced synth-netlists-full
synth-netlists-reduced synth-netlists-full: synth-netlists-%: synth-split-%
	$(SYN_SPLIT_MAKE) SYN_SPLIT=$(SYN_BUILD)/$* netlists
	SYN_SPLIT=$(SYN_BUILD)/$* SYN_SUMMARY=cells $(STA) -no_splash -exit syn/summary.tcl

# the reduced cluster is linked whole, with the fan-out buffer trees of
# every module, and every register-to-register path is timed in one run
.PHONY: synth-cluster-reduced
synth-cluster-reduced: synth-netlists-reduced
	$(SYN_SPLIT_MAKE) SYN_SPLIT=$(SYN_BUILD)/reduced buffered
	$(SYN_SPLIT_MAKE) SYN_SPLIT=$(SYN_BUILD)/reduced fanout
	SYN_TOP=dbf_cluster SYN_DIR=$(CURDIR)/syn \
		SYN_NETLIST="$(CURDIR)/syn/dbf_clock_gate.v $$(ls $(SYN_BUILD)/reduced/buf/*.v)" \
		SYN_LIBS="$(SYN_SPLIT_LIBS)" \
		$(STA) -no_splash -exit syn/report_units.tcl > $(SYN_BUILD)/reduced/timing.rpt 2>&1 \
		|| (tail -n 40 $(SYN_BUILD)/reduced/timing.rpt; exit 1)
	@sed -n '/^unit/p;/^Endpoint/,/^$$/p;/^reset paths/p;/^worst slack/p;/^tns/p;/^cells/p' \
		$(SYN_BUILD)/reduced/timing.rpt

# One unit of the reduced cluster linked whole, with the port constraints
# of a block, for a look at its own paths without the memory of the whole
# run. Only the modules of the unit are synthesized and buffered.
SYN_UNIT_NETS = $$(awk -v top=$(SYN_UNIT) -v net=$(SYN_BUILD)/reduced/buf -f syn/subtree.awk \
	$(SYN_BUILD)/reduced/modules.txt)

.PHONY: synth-unit-reduced
synth-unit-reduced: synth-split-reduced
	@test -n "$(SYN_UNIT)" || (echo "set SYN_UNIT to a module of build/syn/reduced/modules.txt"; exit 1)
	$(SYN_SPLIT_MAKE) SYN_SPLIT=$(SYN_BUILD)/reduced $(SYN_UNIT_NETS)
	SYN_TOP=$(SYN_UNIT) SYN_DIR=$(CURDIR)/syn \
		SYN_NETLIST="$(CURDIR)/syn/dbf_clock_gate.v $(SYN_UNIT_NETS)" \
		SYN_LIBS="$(SYN_SPLIT_LIBS)" \
		$(STA) -no_splash -exit syn/report_slack.tcl > $(SYN_BUILD)/reduced/$(SYN_UNIT).rpt 2>&1 \
		|| (tail -n 40 $(SYN_BUILD)/reduced/$(SYN_UNIT).rpt; exit 1)
	@sed -n '/^Startpoint/p;/^Endpoint/p;/^reset paths/p;/^worst slack/p;/^tns/p' $(SYN_BUILD)/reduced/$(SYN_UNIT).rpt

# the full size is timed bottom-up, each module once with its children
# replaced by the timing models extracted from their own runs, or linked
# where a child has no registers or too many port bits for a model
.PHONY: synth
synth: synth-netlists-full
	$(SYN_SPLIT_MAKE) SYN_SPLIT=$(SYN_BUILD)/full models
	$(SYN_SPLIT_MAKE) SYN_SPLIT=$(SYN_BUILD)/full fanout
	SYN_SPLIT=$(SYN_BUILD)/full $(STA) -no_splash -exit syn/summary.tcl

# the full-size subtrees of the units in SYN_UNIT, synthesized and timed
# bottom-up up to the units' own runs
.PHONY: synth-unit-full
synth-unit-full: synth-split-full
	@test -n "$(SYN_UNIT)" || (echo "set SYN_UNIT to modules of build/syn/full/modules.txt"; exit 1)
	$(SYN_SPLIT_MAKE) SYN_SPLIT=$(SYN_BUILD)/full $(SYN_UNIT:%=$(SYN_BUILD)/full/model/%.lib)
	@for unit in $(SYN_UNIT); do \
		echo "== $$unit"; \
		SYN_SPLIT=$(SYN_BUILD)/full SYN_TOP=$$unit $(STA) -no_splash -exit syn/summary.tcl \
			> $(SYN_BUILD)/full/$$unit.summary || exit 1; \
		grep -v "^unit " $(SYN_BUILD)/full/$$unit.summary; \
	done

$(eval $(call syn_block,msa_pe,dbf_msa_pe,rtl/common/common.f rtl/msa/msa_array.f))
$(eval $(call syn_block,msa_reducer,dbf_msa_reducer,rtl/common/common.f rtl/msa/msa_array.f))
# the array sequencer with its 1,024 row register file macros at full size,
# and beside it at the reduced size
MSA_SEQ_SYN_PARAMS := LANES 256 BANK_DEPTH 32768 ARRAY_ROWS 16 ARRAY_COLS 128 ROWREG_DEPTH 8192
MSA_SEQ_REDUCED_SYN_PARAMS := LANES 16 BANK_DEPTH 256 ARRAY_ROWS 4 ARRAY_COLS 16 ROWREG_DEPTH 512
$(eval $(call syn_block,msa_seq,dbf_msa_seq,rtl/common/common.f rtl/msa/msa.f,$(MSA_SEQ_SYN_PARAMS)))
$(eval $(call syn_block,msa_seq_reduced,dbf_msa_seq,rtl/common/common.f rtl/msa/msa.f,$(MSA_SEQ_REDUCED_SYN_PARAMS)))
$(eval $(call syn_block,keccak_round,dbf_kxu_stage,rtl/kxu/kxu.f,ROUNDS 4))
$(eval $(call syn_block,kxu_sampler,dbf_kxu_sampler,rtl/kxu/kxu.f,LANES 256))
$(eval $(call syn_block,aut,dbf_aut,rtl/common/common.f rtl/aut/aut.f,LANES 16 BANK_DEPTH 256))

$(eval $(call syn_block,p2u_lane,dbf_p2u_lane,rtl/common/common.f rtl/p2u/p2u.f))
$(eval $(call syn_block,xch,dbf_xch,rtl/common/common.f rtl/xch/xch.f))

# the full-size array core, flattened except for the PE and the edge
# reducer, which are synthesized alone and timed in it through their
# extracted models
MSA_ARRAY_SYN = $(SYN_BUILD)/msa_array
MSA_ARRAY_SOURCES = $(shell grep -hv '^+' rtl/common/common.f rtl/msa/msa_array.f)
MSA_ARRAY_LEAVES = dbf_msa_pe dbf_msa_reducer
MSA_ARRAY_PREP = read_liberty -lib $(SYN_LIB_DIR)/fakeregfile_128x64.lib; \
	verilog_defaults -add -D SYNTHESIS -D DBF_RAM_MACROS -I rtl/include; \
	read_verilog -defer $(MSA_ARRAY_SOURCES); \
	hierarchy -check -top dbf_msa_array; \
	$(foreach leaf,$(MSA_ARRAY_LEAVES),select $(leaf); \
		write_rtlil -selected $(MSA_ARRAY_SYN)/rtlil/$(leaf).il; select -clear;) \
	blackbox $(MSA_ARRAY_LEAVES); \
	$(foreach leaf,$(MSA_ARRAY_LEAVES),select =$(leaf); \
		write_rtlil -selected $(MSA_ARRAY_SYN)/rtlil/$(leaf).stub.il; select -clear;) \
	proc; flatten; opt_clean -purge; \
	select dbf_msa_array; write_rtlil -selected $(MSA_ARRAY_SYN)/rtlil/dbf_msa_array.il; \
	design -reset; read_verilog rtl/common/dbf_clock_gate.v; blackbox dbf_clock_gate; \
	write_rtlil $(MSA_ARRAY_SYN)/rtlil/dbf_clock_gate.stub.il
MSA_ARRAY_SYNTH = $(YOSYS) -q -l $(MSA_ARRAY_SYN)/net/$(1).log -c syn/synth_module.tcl -- \
	$(1) $(MSA_ARRAY_SYN)/rtlil $(MSA_ARRAY_SYN)/net $(2) > /dev/null \
	|| (tail -n 20 $(MSA_ARRAY_SYN)/net/$(1).log; exit 1)
MSA_ARRAY_TIME = SYN_MODULE=$(1) SYN_OUT=$(MSA_ARRAY_SYN)/model/$(1) \
	SYN_NETLIST=$(MSA_ARRAY_SYN)/net/$(1).v SYN_MODELS="$(2)" SYN_DIR=syn \
	$(STA) -no_splash -exit syn/time_block.tcl > $(MSA_ARRAY_SYN)/model/$(1).rpt 2>&1 \
	|| (tail -n 20 $(MSA_ARRAY_SYN)/model/$(1).rpt; exit 1)
MSA_ARRAY_MODELS = $(MSA_ARRAY_LEAVES:%=$(MSA_ARRAY_SYN)/model/%.lib)

.PHONY: synth-msa_array
synth-msa_array: export FLOW_HOME := $(FLOW_HOME)
synth-msa_array: export SYN_LIBS = $(SYN_SPLIT_LIBS)
synth-msa_array: export SYN_DFF_LIB = $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
synth-msa_array: $(SYN_SPLIT_LIBS)
	rm -rf $(MSA_ARRAY_SYN)
	mkdir -p $(MSA_ARRAY_SYN)/rtlil $(MSA_ARRAY_SYN)/net $(MSA_ARRAY_SYN)/model
	$(YOSYS) -q -l $(MSA_ARRAY_SYN)/prep.log -p "$(MSA_ARRAY_PREP)" > /dev/null
	$(call MSA_ARRAY_SYNTH,dbf_msa_pe)
	$(call MSA_ARRAY_TIME,dbf_msa_pe)
	$(call MSA_ARRAY_SYNTH,dbf_msa_reducer)
	$(call MSA_ARRAY_TIME,dbf_msa_reducer)
	$(call MSA_ARRAY_SYNTH,dbf_msa_array,$(MSA_ARRAY_LEAVES))
	$(call MSA_ARRAY_TIME,dbf_msa_array,$(MSA_ARRAY_MODELS))
	$(foreach module,$(MSA_ARRAY_LEAVES) dbf_msa_array,SYN_TOP=$(module) \
		SYN_NETLIST=$(MSA_ARRAY_SYN)/net/$(module).v \
		SYN_MODELS="$(if $(filter dbf_msa_array,$(module)),$(MSA_ARRAY_MODELS))" \
		$(STA) -no_splash -exit syn/report_fanout.tcl > $(MSA_ARRAY_SYN)/fanout_$(module).rpt 2>&1 \
		|| { tail -n 20 $(MSA_ARRAY_SYN)/fanout_$(module).rpt; exit 1; };)
	@for module in $(MSA_ARRAY_LEAVES) dbf_msa_array; do \
		printf "%-16s cells %s, " $$module \
			"$$(sed -nE 's/^ +([0-9]+) +[^ ]+ +cells$$/\1/p' $(MSA_ARRAY_SYN)/net/$$module.stat)"; \
		grep -E "^worst slack" $(MSA_ARRAY_SYN)/model/$$module.rpt; \
		grep -E "^largest" $(MSA_ARRAY_SYN)/fanout_$$module.rpt | sed "s/^/$$module /"; done
	@grep -E "^(fanout|excluded)" $(MSA_ARRAY_SYN)/fanout_dbf_msa_array.rpt

# synth-<name> for a fan-out check: one module at full size, flattened except
# for the listed leaves, which stay black boxes whose input ports count as one
# load each, then synthesized and its nets counted (doc/synthesis.rst)
define syn_fanout
.PHONY: synth-$(1)
synth-$(1): export FLOW_HOME := $(FLOW_HOME)
synth-$(1): export SYN_LIBS = $(SYN_SPLIT_LIBS)
synth-$(1): export SYN_DFF_LIB = $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
synth-$(1): $(SYN_SPLIT_LIBS)
	rm -rf $(SYN_BUILD)/$(1)
	mkdir -p $(SYN_BUILD)/$(1)/net
	SYN_LEAVES="$(5)" SYN_MACRO_LIBS=$(SYN_LIB_DIR)/fakeregfile_128x64.lib \
		SYN_SOURCES="$$(shell grep -hv '^+' $(3))" \
		$(YOSYS) -q -l $(SYN_BUILD)/$(1)/prep.log -c syn/flatten_block.tcl -- \
		$(SYN_BUILD)/$(1) $(2) $(4) > /dev/null
	$(YOSYS) -q -l $(SYN_BUILD)/$(1)/net/$(2).log -c syn/synth_module.tcl -- $(2) \
		$(SYN_BUILD)/$(1)/rtlil $(SYN_BUILD)/$(1)/net $$$$(cat $(SYN_BUILD)/$(1)/children.txt) \
		> /dev/null || (tail -n 20 $(SYN_BUILD)/$(1)/net/$(2).log; exit 1)
	SYN_TOP=$(2) SYN_NETLIST=$(SYN_BUILD)/$(1)/net/$(2).v SYN_MODELS= \
		SYN_LEAF_INPUTS=$(SYN_BUILD)/$(1)/leaf_inputs.txt \
		$(STA) -no_splash -exit syn/report_fanout.tcl > $(SYN_BUILD)/$(1)/fanout.rpt 2>&1 \
		|| (tail -n 20 $(SYN_BUILD)/$(1)/fanout.rpt; exit 1)
	@printf "%s cells %s\n" $(2) \
		"$$$$(sed -nE 's/^ +([0-9]+) +[^ ]+ +cells$$$$/\1/p' $(SYN_BUILD)/$(1)/net/$(2).stat)"
	@grep -E "^(largest|fanout|excluded|register|FIGURE)" $(SYN_BUILD)/$(1)/fanout.rpt
	@grep -q "^FIGURE" $(SYN_BUILD)/$(1)/fanout.rpt \
		|| (echo "error: no register fan-out in $(SYN_BUILD)/$(1)/fanout.rpt"; exit 1)
endef

# the worst path into each pipeline stage of the full-size scratchpad, on
# the netlists and models of make synth-unit-full SYN_UNIT=dbf_spm_p0
.PHONY: synth-spm_stages
synth-spm_stages: $(SYN_SPLIT_LIBS)
	$(MAKE) --no-print-directory synth-unit-full SYN_UNIT=dbf_spm_p0
	mkdir -p $(SYN_BUILD)/spm_stages
	SYN_MODULE=dbf_spm_p0 SYN_OUT=$(SYN_BUILD)/spm_stages/dbf_spm_p0 \
		SYN_NETLIST=$(SYN_BUILD)/full/buf/dbf_spm_p0.v SYN_LIBS="$(SYN_SPLIT_LIBS)" \
		SYN_MODELS="$$(sed -n 's/^dbf_spm_p0.CHILDREN := //p' $(SYN_BUILD)/full/modules.mk \
			| tr ' ' '\n' | sed 's|^.|$(SYN_BUILD)/full/model/&|; s|.$$|&.lib|')" SYN_DIR=syn \
		$(STA) -no_splash -exit syn/report_spm_stages.tcl > $(SYN_BUILD)/spm_stages/stages.rpt 2>&1 \
		|| (tail -n 20 $(SYN_BUILD)/spm_stages/stages.rpt; exit 1)
	@grep "^stage" $(SYN_BUILD)/spm_stages/stages.rpt

SPM_FANOUT_LEAVES := dbf_ram_1r1w dbf_spm_butterfly dbf_spm_rd_arb dbf_spm_wr_arb dbf_spm_sleep
NTT_FANOUT_LEAVES := dbf_ntt_tables dbf_ntt_sched dbf_ntt_layer dbf_ntt_frames dbf_ntt_input \
	dbf_ntt_output dbf_ntt_queue dbf_skid
$(eval $(call syn_fanout,spm,dbf_spm,rtl/common/common.f rtl/spm/spm.f,,$(SPM_FANOUT_LEAVES)))
$(eval $(call syn_fanout,ntt_frames,dbf_ntt_frames,rtl/common/common.f rtl/ntt/ntt.f,,))
$(eval $(call syn_fanout,ntt,dbf_ntt,rtl/common/common.f rtl/ntt/ntt.f,,$(NTT_FANOUT_LEAVES)))

# a unit at full size, flattened with its lanes as black boxes, and the
# loads of every net counted with each lane input as one load
FANOUT_SYN = $(SYN_BUILD)/fanout_$(1)
FANOUT_PREP = read_liberty -lib $(SYN_LIB_DIR)/fakeregfile_128x64.lib; \
	verilog_defaults -add -D SYNTHESIS -D DBF_RAM_MACROS -I rtl/include; \
	read_verilog -defer $(3); \
	hierarchy -check -top $(1); \
	blackbox $(2); \
	select =$(2); write_rtlil -selected $(4)/rtlil/$(2).stub.il; \
	write_verilog -noattr -blackboxes -selected $(4)/net/$(2).shell.v; select -clear; \
	proc; flatten; opt_clean -purge; \
	select $(1); write_rtlil -selected $(4)/rtlil/$(1).il; \
	design -reset; read_verilog rtl/common/dbf_clock_gate.v; blackbox dbf_clock_gate; \
	write_rtlil $(4)/rtlil/dbf_clock_gate.stub.il

define syn_lane_fanout
.PHONY: synth-$(1)_fanout
synth-$(1)_fanout: export FLOW_HOME := $$(FLOW_HOME)
synth-$(1)_fanout: export SYN_LIBS = $$(SYN_SPLIT_LIBS)
synth-$(1)_fanout: export SYN_DFF_LIB = $$(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
synth-$(1)_fanout: $$(SYN_SPLIT_LIBS)
	rm -rf $$(call FANOUT_SYN,$(1))
	mkdir -p $$(call FANOUT_SYN,$(1))/rtlil $$(call FANOUT_SYN,$(1))/net
	TMPDIR=/tmp $$(YOSYS) -q -l $$(call FANOUT_SYN,$(1))/prep.log \
		-p "$$(call FANOUT_PREP,$(2),$(3),$$(shell grep -hv '^+' $(4)),$$(call FANOUT_SYN,$(1)))" \
		> /dev/null
	TMPDIR=/tmp $$(YOSYS) -q -l $$(call FANOUT_SYN,$(1))/net/$(2).log -c syn/synth_module.tcl -- \
		$(2) $$(call FANOUT_SYN,$(1))/rtlil $$(call FANOUT_SYN,$(1))/net $(3) > /dev/null \
		|| (tail -n 20 $$(call FANOUT_SYN,$(1))/net/$(2).log; exit 1)
	cat $$(call FANOUT_SYN,$(1))/net/$(3).shell.v $$(call FANOUT_SYN,$(1))/net/$(2).v \
		> $$(call FANOUT_SYN,$(1))/net/linked.v
	SYN_TOP=$(2) SYN_NETLIST=$$(call FANOUT_SYN,$(1))/net/linked.v SYN_MODELS= SYN_LANE=$(3) \
		$$(STA) -no_splash -exit syn/report_fanout.tcl > $$(call FANOUT_SYN,$(1))/fanout.rpt 2>&1 \
		|| (tail -n 20 $$(call FANOUT_SYN,$(1))/fanout.rpt; exit 1)
	@printf "%s cells %s\n" $(2) \
		"$$$$(sed -nE 's/^ +([0-9]+) +[^ ]+ +cells$$$$/\1/p' $$(call FANOUT_SYN,$(1))/net/$(2).stat)"
	@grep -E "^(fanout|excluded|largest)" $$(call FANOUT_SYN,$(1))/fanout.rpt
endef

$(eval $(call syn_lane_fanout,ewu,dbf_ewu,dbf_ewu_lane,rtl/common/common.f rtl/ewu/ewu.f))
$(eval $(call syn_lane_fanout,p2u,dbf_p2u,dbf_p2u_lane,rtl/common/common.f rtl/p2u/p2u.f))
$(eval $(call syn_lane_fanout,aut,dbf_aut,dbf_aut_lane,rtl/common/common.f rtl/aut/aut.f))

# the issue stage of the command processor at full size, flattened with its
# queues and timed with the port constraints of a block, because its choice
# reads the window's registers through its ports
CP_ISSUE_SYN = $(SYN_BUILD)/cp_issue
CP_ISSUE_SOURCES = $(shell grep -hv '^+' rtl/common/common.f rtl/cp/cp.f)
CP_ISSUE_PREP = read_liberty -lib $(SYN_LIB_DIR)/fakeregfile_128x64.lib; \
	verilog_defaults -add -D SYNTHESIS -D DBF_RAM_MACROS -I rtl/include; \
	read_verilog -defer $(CP_ISSUE_SOURCES); \
	hierarchy -check -top dbf_cp_issue; proc; flatten; opt_clean -purge; \
	select dbf_cp_issue; write_rtlil -selected $(CP_ISSUE_SYN)/rtlil/dbf_cp_issue.il; select -clear; \
	design -reset; read_verilog rtl/common/dbf_clock_gate.v; blackbox dbf_clock_gate; \
	write_rtlil $(CP_ISSUE_SYN)/rtlil/dbf_clock_gate.stub.il

.PHONY: synth-cp_issue
synth-cp_issue: export FLOW_HOME := $(FLOW_HOME)
synth-cp_issue: export SYN_LIBS = $(SYN_SPLIT_LIBS)
synth-cp_issue: export SYN_DFF_LIB = $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
synth-cp_issue: $(SYN_SPLIT_LIBS)
	rm -rf $(CP_ISSUE_SYN)
	mkdir -p $(CP_ISSUE_SYN)/rtlil $(CP_ISSUE_SYN)/net
	$(YOSYS) -q -l $(CP_ISSUE_SYN)/prep.log -p "$(CP_ISSUE_PREP)" > /dev/null
	$(YOSYS) -q -l $(CP_ISSUE_SYN)/net/dbf_cp_issue.log -c syn/synth_module.tcl -- \
		dbf_cp_issue $(CP_ISSUE_SYN)/rtlil $(CP_ISSUE_SYN)/net > /dev/null \
		|| (tail -n 20 $(CP_ISSUE_SYN)/net/dbf_cp_issue.log; exit 1)
	SYN_TOP=dbf_cp_issue SYN_DIR=$(CURDIR)/syn \
		SYN_NETLIST="$(CURDIR)/syn/dbf_clock_gate.v $(CP_ISSUE_SYN)/net/dbf_cp_issue.v" \
		$(STA) -no_splash -exit syn/report_paths.tcl > $(CP_ISSUE_SYN)/timing.rpt 2>&1 \
		|| (tail -n 40 $(CP_ISSUE_SYN)/timing.rpt; exit 1)
	@grep -E "^(register|input) to |^reset paths|^worst slack|^tns" $(CP_ISSUE_SYN)/timing.rpt
	@printf "cells %s\n" "$$(sed -nE 's/^ +([0-9]+) +[^ ]+ +cells$$/\1/p' $(CP_ISSUE_SYN)/net/dbf_cp_issue.stat)"

# the whole command processor at full size, split at its own module
# boundaries like the cluster, every module synthesized in its own run and
# the netlists linked and timed with the port constraints of a block
CP_SYN = $(SYN_BUILD)/cp

.PHONY: synth-cp
synth-cp: $(SYN_SPLIT_LIBS)
	mkdir -p $(CP_SYN)
	SYN_SPLIT_TOP=dbf_cp SYN_SPLIT_LISTS="rtl/common/common.f rtl/cp/cp.f" \
		SYN_MACRO_LIBS=$(SYN_LIB_DIR)/fakeregfile_128x64.lib \
		$(YOSYS) -q -l $(CP_SYN)/split.log -c syn/split.tcl -- $(CP_SYN) > /dev/null
	$(SYN_SPLIT_MAKE) SYN_SPLIT=$(CP_SYN) netlists
	SYN_TOP=dbf_cp SYN_DIR=$(CURDIR)/syn SYN_FOCUS=u_issue \
		SYN_NETLIST="$(CURDIR)/syn/dbf_clock_gate.v $$(ls $(CP_SYN)/net/*.v)" \
		SYN_LIBS="$(SYN_SPLIT_LIBS)" \
		$(STA) -no_splash -exit syn/report_paths.tcl > $(CP_SYN)/timing.rpt 2>&1 \
		|| (tail -n 40 $(CP_SYN)/timing.rpt; exit 1)
	@grep -E "^(register|input) to |^(into|out of) |^reset paths|^worst slack|^tns" $(CP_SYN)/timing.rpt
	SYN_SPLIT=$(CP_SYN) SYN_TOP=dbf_cp SYN_SUMMARY=cells $(STA) -no_splash -exit syn/summary.tcl
