# make pnr BLOCK=name lays out one block of the reduced cluster with the stock
# flow, from syn/config.mk and syn/constraint.sdc; make pnr lays out the list
PNR_BUILD = $(abspath $(BUILD))/pnr
# the reduced sizes, with the buffer count and range width that the command
# processor derives from them, because its leaf modules take these as their own
PNR_PARAMS = LANES 16 BANK_DEPTH 256 ARRAY_ROWS 4 ARRAY_COLS 16 ROWREG_DEPTH 512 \
	NUM_MODULI 16 WINDOW_DEPTH 16 NUM_BUFFERS 128 RANGE_W 8
PNR_SOURCES = $(sort $(abspath $(foreach list,$(wildcard rtl/*/*.f),$(shell grep -v "^+" $(list)))))
PNR_JOBS ?= 1
# threads of each OpenROAD step
PNR_CORES ?= 2

# block name and top module
PNR_LIST := \
	mont:dbf_mont_mul \
	barrett:dbf_barrett_mul_add \
	butterfly:dbf_ntt_butterfly \
	msa_pe:dbf_msa_pe \
	msa_reducer:dbf_msa_reducer \
	ewu_lane:dbf_ewu_lane \
	p2u_lane:dbf_p2u_lane \
	aut_lane:dbf_aut_lane \
	keccak_stage:dbf_kxu_stage \
	cp_fetch:dbf_cp_fetch \
	cp_decode:dbf_cp_decode \
	cp_cpl:dbf_cp_cpl \
	cp_pair:dbf_cp_pair \
	cp_poison:dbf_cp_poison \
	mem_ctrl:dbf_mem_ctrl \
	mem_rd:dbf_mem_rd \
	mem_wr:dbf_mem_wr \
	mem_ring:dbf_mem_ring \
	mem_shim:dbf_mem_shim \
	pmr:dbf_pmr \
	tcu:dbf_tcu \
	xch_send:dbf_xch_send \
	xch_recv:dbf_xch_recv \
	xch_fwd:dbf_xch_fwd \
	stream_switch:dbf_stream_switch \
	spm_rd_arb:dbf_spm_rd_arb \
	spm_wr_arb:dbf_spm_wr_arb \
	spm_sleep:dbf_spm_sleep
PNR_NAMES := $(foreach entry,$(PNR_LIST),$(word 1,$(subst :, ,$(entry))))
pnr_top = $(word 2,$(subst :, ,$(filter $(1):%,$(PNR_LIST))))

# blocks whose pins need a sparser floorplan than the default
PNR_UTILIZATION_DEFAULT = 40
PNR_UTILIZATION_mem_rd = 15
PNR_UTILIZATION_mem_wr = 15
PNR_UTILIZATION_mem_shim = 15
PNR_UTILIZATION_xch_fwd = 15
PNR_UTILIZATION_stream_switch = 15

# the memory unit's beat FIFOs stay in flops until they get RAM macros, and
# the flow's memory check would otherwise stop their synthesis
PNR_MEMORY_MAX_BITS_DEFAULT = 4096
PNR_MEMORY_MAX_BITS_mem_ring = 8240
PNR_MEMORY_MAX_BITS_mem_wr = 4104

.PHONY: pnr
pnr:
	-$(MAKE) -k -j $(PNR_JOBS) $(addprefix pnr-,$(or $(BLOCK),$(PNR_NAMES)))
	$(PYTHON) scripts/pnr_report.py $(PNR_BUILD) \
		$(foreach name,$(or $(BLOCK),$(PNR_NAMES)),$(name):$(call pnr_top,$(name)))

# a block's layout is never kept in the tree, only its reports are read
PNR_FLOW = TMPDIR=/tmp SYN_TOP=$(call pnr_top,$*) SYN_DIR=$(CURDIR)/syn \
	SYN_FILES="$(PNR_SOURCES)" SYN_INCLUDE=$(CURDIR)/rtl/include SYN_PARAMS="$(PNR_PARAMS)" \
	SYN_MEMORY_MAX_BITS=$(or $(PNR_MEMORY_MAX_BITS_$*),$(PNR_MEMORY_MAX_BITS_DEFAULT)) \
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_BUILD)/$* \
	NUM_CORES=$(PNR_CORES) CORE_UTILIZATION=$(or $(PNR_UTILIZATION_$*),$(PNR_UTILIZATION_DEFAULT))

pnr-%:
	@test -n "$(call pnr_top,$*)" || (echo "no block $* in PNR_LIST"; exit 1)
	rm -rf $(PNR_BUILD)/$*
	mkdir -p $(PNR_BUILD)/$*
	$(PNR_FLOW) > $(PNR_BUILD)/$*/flow.log 2>&1 || (tail -n 40 $(PNR_BUILD)/$*/flow.log; exit 1)
	eval "$$($(PNR_FLOW) -s print-WC_LIB_FILES print-BC_LIB_FILES \
		| sed -n 's/^\([WB]C_LIB_FILES\): \(.*\)/export \1="\2"/p')"; \
		PNR_RESULTS=$(PNR_BUILD)/$*/results/asap7/$(call pnr_top,$*)/base \
		openroad -no_splash -exit syn/pnr_corners.tcl > $(PNR_BUILD)/$*/corners.rpt 2>&1 \
		|| (tail -n 20 $(PNR_BUILD)/$*/corners.rpt; exit 1)
