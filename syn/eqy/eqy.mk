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
	sed "66s/$(EQY_ROW4_OLD)/$(EQY_ROW4_NEW)/" rtl/spm/dbf_spm_wr_arb.v \
		> $(EQY_WORK)/spm_row4/gate/dbf_spm_wr_arb.v
	@test "$$(diff rtl/spm/dbf_spm_wr_arb.v $(EQY_WORK)/spm_row4/gate/dbf_spm_wr_arb.v | grep -c '^>')" = 1 \
		|| (echo "row 4 text not found on line 66"; exit 1)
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

# mutant row 39, with every register of the set-up engine matched by name
EQY_ROW39_OLD := issue_b = {WORD_W{1'b0}};
EQY_ROW39_NEW := issue_b = {WORD_W{1'b1}};

.PHONY: eqy-p2u-row39
eqy-p2u-row39:
	rm -rf $(EQY_WORK)/p2u_row39
	mkdir -p $(EQY_WORK)/p2u_row39/gold $(EQY_WORK)/p2u_row39/gate $(EQY_WORK)/p2u_row39/rtl
	cp -r rtl/include $(EQY_WORK)/p2u_row39/rtl/
	cp rtl/common/dbf_mont_mul.v rtl/p2u/dbf_p2u_mul_lo.v rtl/p2u/dbf_p2u_setup.v \
		$(EQY_WORK)/p2u_row39/gold/
	sed "206s/$(EQY_ROW39_OLD)/$(EQY_ROW39_NEW)/" rtl/p2u/dbf_p2u_setup.v \
		> $(EQY_WORK)/p2u_row39/gate/dbf_p2u_setup.v
	@test "$$(diff rtl/p2u/dbf_p2u_setup.v $(EQY_WORK)/p2u_row39/gate/dbf_p2u_setup.v | grep -c '^>')" = 1 \
		|| (echo "row 39 text not found on line 206"; exit 1)
	cd $(EQY_WORK)/p2u_row39 && $(EQY) -d run $(CURDIR)/syn/eqy/p2u_row39.eqy
