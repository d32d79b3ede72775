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
