TB_TOP_RTL_LISTS := rtl/common/common.f \
	$(filter-out rtl/common/common.f rtl/msa/msa_array.f rtl/top/top.f,$(sort $(wildcard rtl/*/*.f))) \
	rtl/top/top.f
TB_TOP_MODEL_SRCS := dv/model/dbf_model.c dv/model/dbf_keccak.c dv/top/dbf_tb_dpi.c
TB_TOP_SRCS := dv/top/dbf_tb_pkg.sv dv/top/dbf_tb_probe_pkg.sv dv/top/dbf_tb_axil_if.sv dv/top/dbf_tb_host.sv \
	dv/top/dbf_tb_hbm_port.sv dv/top/dbf_tb_xch_node.sv dv/top/dbf_tb_power.sv \
	dv/top/dbf_tb_spm_peek.sv dv/top/dbf_tb_unit_monitor.sv dv/top/dbf_tb_gate_probe.sv dv/top/dbf_tb_sleep_probe.sv \
	dv/top/dbf_tb_route_probe.sv dv/top/dbf_tb_cp_monitor.sv \
	dv/checkers/dbf_axi4_sva.sv dv/checkers/dbf_axil_sva.sv dv/checkers/dbf_axis_sva.sv \
	dv/checkers/dbf_qchannel_sva.sv dv/checkers/dbf_invariants_sva.sv dv/checkers/dbf_msa_sva.sv dv/checkers/dbf_aut_sva.sv \
	dv/checkers/dbf_kxu_sva.sv dv/checkers/dbf_p2u_sva.sv dv/checkers/dbf_xch_sva.sv dv/checkers/dbf_cluster_sva.sv \
	dv/checkers/dbf_chain_route_sva.sv dv/checkers/dbf_spm_sva.sv dv/checkers/dbf_mem_sva.sv \
	dv/checkers/dbf_cp_sva.sv dv/checkers/dbf_ntt_sva.sv dv/checkers/dbf_ewu_sva.sv dv/checkers/dbf_pmr_sva.sv \
	dv/top/dbf_tb_binds.sv dv/top/dbf_tb_unit_binds.sv dv/top/dbf_tb_probe_binds.sv dv/top/dbf_tb_top.sv
TB_TOP_SRCS += dv/checkers/dbf_lib_sva.sv
TB_TOP_DEPS := $(TB_TOP_RTL_LISTS) $(shell cat $(TB_TOP_RTL_LISTS) 2>/dev/null | grep -v '^[+-]') \
	rtl/dbf_cluster.f $(TB_TOP_SRCS) $(wildcard dv/top/dbf_tb_tests*.svh) dv/top/dbf_tb.vlt $(TB_TOP_MODEL_SRCS) $(wildcard dv/model/*.h) \
	dv/top/sim_compile.mk
TB_TOP_RUN := +verilator+rand+reset+2

# One simulator per size, shared by every test of that size. The reference
# model is C, which the simulator build would compile as C++, so it is archived
# first. It is archived in the simulator's own recipe rather than as a
# prerequisite, because make starts the build of a target with a pending
# prerequisite only after it has started a job for every later test.
#
# Verilator only converts here, and the generated C++ is compiled by a make of
# its own afterwards. Verilator's own build would keep the whole conversion in
# memory (5.8 GB at the full size) until the link. Under a calling make the
# compile takes its job slots from the caller.
define tb_top_build
$(BUILD)/top_$(1)/sim: $(TB_TOP_DEPS)
	@mkdir -p $(BUILD)/top_$(1) $(BUILD)/top_$(1)_model
	cd $(BUILD)/top_$(1)_model && for source in $(TB_TOP_MODEL_SRCS); do \
		$(CC) -O2 -I$(CURDIR)/dv/model -c $(CURDIR)/$$$$source || exit 1; done
	rm -f $(BUILD)/top_$(1)_model/libdbf_tb_model.a
	ar rcs $(BUILD)/top_$(1)_model/libdbf_tb_model.a $(BUILD)/top_$(1)_model/*.o
	$$(subst --binary,--cc --exe --main --timing,$$($(4))) $(3) --top-module dbf_tb_top $(2) \
		-Idv/top --timescale 1ps/1ps -Wno-lint -Wno-style \
		dv/top/dbf_tb.vlt $(addprefix -f ,$(TB_TOP_RTL_LISTS)) $(TB_TOP_SRCS) \
		$(abspath $(BUILD)/top_$(1)_model/libdbf_tb_model.a) \
		--Mdir $(BUILD)/top_$(1) -o sim >$(BUILD)/top_$(1).build.log 2>&1 \
		|| (tail -n 40 $(BUILD)/top_$(1).build.log; exit 1)
	begin=$$$$(date +%s); \
	case " $$$$MAKEFLAGS " in *jobserver-auth=*) jobs= ;; *) jobs="-j $(JOBS)" ;; esac; \
	$(MAKE) -C $(BUILD)/top_$(1) -f Vdbf_tb_top.mk -f $(CURDIR)/dv/top/sim_compile.mk $$$$jobs \
		$$(filter OPT_FAST=%,$$($(4))) sim >>$(BUILD)/top_$(1).build.log 2>&1 \
		|| { tail -n 40 $(BUILD)/top_$(1).build.log; exit 1; }; \
	echo "- C++ build: Walltime $$$$(( $$$$(date +%s) - begin )) s" >>$(BUILD)/top_$(1).build.log
endef

# The full-size conversion skips Verilator's gate pass, which takes most of
# the conversion time on this design. Verilator warns that this can upset its
# ordering, and the reduced-size top-level tests pass with the same setting.
TB_TOP_FULL_CONVERT := -fno-gate --output-groups 0

# Both top-level simulators are compiled file by file, with their hot code at
# -O1 like the unit simulators. Verilator would otherwise group the files into
# one compile unit per job, and the testbench coroutines that
# dv/top/sim_compile.mk keeps unoptimized would be compiled at -O1 in a group.
TB_TOP_REDUCED_CONVERT := --output-groups 0

$(eval $(call tb_top_build,reduced,$(RTL_REDUCED_PARAMS),-j $(JOBS) $(TB_TOP_REDUCED_CONVERT),VERILATOR_SIM))
$(eval $(call tb_top_build,full,$(RTL_FULL_PARAMS),-O1 $(TB_TOP_FULL_CONVERT) -j $(JOBS),VERILATOR_SIM_PLAIN))

# test name, size, test argument, seed, extra arguments
define tb_top_test
TESTS += $(1)
$(call tb_top_rule,$(1),$(2),$(3),$(4),$(5))
endef

# full-size measurements too long for CI, run by make long and recorded in the README
define tb_top_long
LONG_TESTS += $(1)
$(call tb_top_rule,$(1),$(2),$(3),$(4),$(5))
endef

# the runner builds each simulator once, as a job of its own, before the tests that share it
define tb_top_rule
result-$(1): $(BUILD)/top_$(2)/sim

.PHONY: test-$(1)
test-$(1):
	@mkdir -p $(BUILD)
	flock $(BUILD)/top_$(2).lock $(MAKE) -s $(BUILD)/top_$(2)/sim
	$(BUILD)/top_$(2)/sim $(if $(filter reduced,$(2)),$$(COVERAGE_RUN)) +test=$(3) +verilator+seed+$(4) \
		$(TB_TOP_RUN) $(5)
endef

$(eval $(call tb_top_test,top_registers,reduced,registers,1))
$(eval $(call tb_top_test,top_smoke_reduced,reduced,smoke,1))
$(eval $(call tb_top_test,top_ewise,reduced,ewise,2))
$(eval $(call tb_top_test,top_ntt,reduced,ntt,3))
$(eval $(call tb_top_test,top_chain,reduced,chain,4))
$(eval $(call tb_top_test,top_chain_backlog,reduced,chain_backlog,17))
$(eval $(call tb_top_test,top_random1,reduced,random1,11))
$(eval $(call tb_top_test,top_random2,reduced,random2,12))
$(eval $(call tb_top_test,top_random3,reduced,random3,13))
$(eval $(call tb_top_test,top_decode_errors,reduced,decode_errors,5))
$(eval $(call tb_top_test,top_axi_errors,reduced,axi_errors,6))
$(eval $(call tb_top_test,top_memory_order,reduced,memory_order,7))
$(eval $(call tb_top_test,top_full_rings,reduced,full_rings,8))
$(eval $(call tb_top_test,top_reset,reduced,reset,9))
$(eval $(call tb_top_test,top_soft_reset,reduced,soft_reset,10))
$(eval $(call tb_top_test,top_qchannel,reduced,qchannel,14))
$(eval $(call tb_top_test,top_exchange,reduced,exchange,15))
$(eval $(call tb_top_test,top_outstanding_reduced,reduced,outstanding_reduced,16))
$(eval $(call tb_top_test,top_smoke,full,smoke,21))
$(eval $(call tb_top_test,top_corner_moduli,full,corner_moduli,22))
$(eval $(call tb_top_test,top_ntt_throughput,full,ntt_throughput,23))
$(eval $(call tb_top_test,top_size_change,full,size_change,24))
$(eval $(call tb_top_test,top_outstanding,full,outstanding,25))
$(eval $(call tb_top_test,top_keyexp,reduced,keyexp,31,+shake=$(BUILD)/top_keyexp_shake.txt))
$(eval $(call tb_top_test,top_auto,reduced,auto,32))
$(eval $(call tb_top_test,top_xch_transfer,reduced,xch_transfer,33))
$(eval $(call tb_top_test,top_xch_transfer_late_reset,reduced,xch_transfer_late_reset,33))
$(eval $(call tb_top_test,top_gate_share_reduced,reduced,gate_share,34))
$(eval $(call tb_top_test,top_qchannel_drain,reduced,qchannel_drain,35))
$(eval $(call tb_top_test,top_qchannel_reset,reduced,qchannel_reset,37))
$(eval $(call tb_top_test,top_bank_sleep,reduced,bank_sleep,36))
$(eval $(call tb_top_test,top_power_retain,reduced,power_retain,38))
$(eval $(call tb_top_test,top_power_size,reduced,power_size,39))
$(eval $(call tb_top_long,top_gate_share,full,gate_share,26))

# expected SHAKE128 words come from hashlib, not from the reference model
.PHONY: keyexp-shake
keyexp-shake:
	@mkdir -p $(BUILD)
	$(PYTHON) dv/top/keyexp_shake.py --lanes 16 $(BUILD)/top_keyexp_shake.txt
test-top_keyexp: keyexp-shake

$(eval $(call tb_top_test,top_array,reduced,array,31))
$(eval $(call tb_top_test,top_array_errors,reduced,array_errors,32))
$(eval $(call tb_top_test,top_array_order,reduced,array_order,33))
$(eval $(call tb_top_test,top_p2u,reduced,p2u,34))
$(eval $(call tb_top_long,top_p2u_in_place,full,p2u_in_place,27))
$(eval $(call tb_top_test,top_random_chains1,reduced,random_chains1,51))
$(eval $(call tb_top_test,top_random_chains2,reduced,random_chains2,52))
$(eval $(call tb_top_test,top_chain_contention,reduced,chain_contention,53))
$(eval $(call tb_top_test,top_keyswitch,reduced,keyswitch,54))
$(eval $(call tb_top_test,top_rescale,reduced,rescale,55))
$(eval $(call tb_top_test,top_chain_rescale,reduced,chain_rescale,56))
$(eval $(call tb_top_test,top_chain_inplace_ksip,reduced,chain_inplace_ksip,58))
$(eval $(call tb_top_test,top_ksip_busy,reduced,ksip_busy,71))
$(eval $(call tb_top_test,top_chain_gated,reduced,chain_gated,72))
$(eval $(call tb_top_test,top_mem_failed_store,reduced,mem_failed_store,61))
$(eval $(call tb_top_test,top_mem_overtake,reduced,mem_overtake,62))
$(eval $(call tb_top_test,top_mem_reset_drain,reduced,mem_reset_drain,63))
$(eval $(call tb_top_test,top_ksip_poison,reduced,ksip_poison,64))
$(eval $(call tb_top_test,top_mem_load_overtakes,reduced,mem_load_overtakes,64))
$(eval $(call tb_top_test,top_mem_load_overtakes_full,full,mem_load_overtakes,64))
$(eval $(call tb_top_test,top_mem_poisoned_load,reduced,mem_poisoned_load,65))
$(eval $(call tb_top_test,top_mem_poisoned_load_full,full,mem_poisoned_load,65))
$(eval $(call tb_top_test,top_mem_failed_store_queued,reduced,mem_failed_store_queued,66))
$(eval $(call tb_top_test,top_mem_failed_store_queued_full,full,mem_failed_store_queued,66))
$(eval $(call tb_top_test,top_mem_late_entry,reduced,mem_late_entry,68))
$(eval $(call tb_top_test,top_mem_late_entry_full,full,mem_late_entry,68))
$(eval $(call tb_top_test,top_p2u_overlap,reduced,p2u_overlap,67))
$(eval $(call tb_top_test,top_p2u_overlap_full,full,p2u_overlap,67))
$(eval $(call tb_top_test,top_matmul_util_reduced,reduced,matmul_util,35))
$(eval $(call tb_top_test,top_bconv_util_reduced,reduced,bconv_util,36))
$(eval $(call tb_top_long,top_array_errors_full,full,array_errors,41))
$(eval $(call tb_top_long,top_matmul_util,full_opt,matmul_util,42,+progress=20000))
$(eval $(call tb_top_long,top_bconv_util,full_opt,bconv_util,43,+progress=20000))

# The whole 128 x 256 by 256 x 65,536 product, too long for the test target.
# It runs on a simulator of its own whose model is split over UTIL_THREADS
# threads, because one thread takes several hours for its two million cycles.
UTIL_THREADS ?= 4

.PHONY: util-matmul-full
util-matmul-full:
	@mkdir -p $(BUILD)
	flock $(BUILD)/top_full_mt.lock $(MAKE) -s $(BUILD)/top_full_mt/sim
	$(BUILD)/top_full_mt/sim +test=matmul_util +blocks=256 +verilator+seed+44 +progress=100000 $(TB_TOP_RUN)

# The long array and key-expansion runs use a second full-size simulator whose
# C++ is optimized like the reduced one, because the CI simulator's unoptimized
# code is too slow for them. It takes longer to build and only make long needs it.
$(eval $(call tb_top_build,full_opt,$(RTL_FULL_PARAMS),-j $(JOBS),VERILATOR_SIM_PLAIN))
$(eval $(call tb_top_build,full_mt,$(RTL_FULL_PARAMS),--threads $(UTIL_THREADS) -j $(JOBS),VERILATOR_SIM_PLAIN))

.PHONY: sim-full-opt
sim-full-opt: $(BUILD)/top_full_opt/sim

# key-expansion rate at the top level
$(eval $(call tb_top_test,top_kxu_rate_reduced,reduced,kxu_rate,47))
$(eval $(call tb_top_test,top_kxu_rate,full,kxu_rate,45,+keyexps=2))
$(eval $(call tb_top_long,top_kxu_rate_long,full_opt,kxu_rate,46,+keyexps=8 +progress=20000))
