EQY ?= eqy
EQY_WORK = $(abspath $(BUILD))/eqy

# mutant row 4 against the real write arbiter
# the mutated copy is made here and never kept in the tree
EQY_ROW4_OLD := grant_aged = {CLIENTS{1'b0}};
EQY_ROW4_NEW := grant_aged = {CLIENTS{1'b1}};

.PHONY: eqy-spm-row4
eqy-spm-row4:
	rm -rf $(EQY_WORK)/spm_row4
	mkdir -p $(EQY_WORK)/spm_row4/gold $(EQY_WORK)/spm_row4/gate
	cp rtl/spm/dbf_spm_age.v rtl/spm/dbf_spm_wr_arb.v $(EQY_WORK)/spm_row4/gold/
	sed "61s/$(EQY_ROW4_OLD)/$(EQY_ROW4_NEW)/" rtl/spm/dbf_spm_wr_arb.v \
		> $(EQY_WORK)/spm_row4/gate/dbf_spm_wr_arb.v
	@test "$$(diff rtl/spm/dbf_spm_wr_arb.v $(EQY_WORK)/spm_row4/gate/dbf_spm_wr_arb.v | grep -c '^>')" = 1 \
		|| (echo "row 4 text not found on line 61"; exit 1)
	cd $(EQY_WORK)/spm_row4 && $(EQY) -d run $(CURDIR)/syn/eqy/spm_row4.eqy

# mutant row 35, both skew directions with a pair that has no delay line
EQY_ROW35_OLD := assign shared_line = 1'b0;
EQY_ROW35_NEW := assign shared_line = 1'b1;

.PHONY: eqy-msa-row35
eqy-msa-row35:
	rm -rf $(EQY_WORK)/msa_row35
	mkdir -p $(EQY_WORK)/msa_row35/gold $(EQY_WORK)/msa_row35/gate $(EQY_WORK)/msa_row35/rtl
	cp -r rtl/include $(EQY_WORK)/msa_row35/rtl/
	cp rtl/common/dbf_ram_1r1w.v rtl/msa/dbf_msa_delay.v rtl/msa/dbf_msa_skew.v \
		$(EQY_WORK)/msa_row35/gold/
	sed "60s/$(EQY_ROW35_OLD)/$(EQY_ROW35_NEW)/" rtl/msa/dbf_msa_skew.v \
		> $(EQY_WORK)/msa_row35/gate/dbf_msa_skew.v
	@test "$$(diff rtl/msa/dbf_msa_skew.v $(EQY_WORK)/msa_row35/gate/dbf_msa_skew.v | grep -c '^>')" = 1 \
		|| (echo "row 35 text not found on line 60"; exit 1)
	cd $(EQY_WORK)/msa_row35 && $(EQY) -d run $(CURDIR)/syn/eqy/msa_row35.eqy
