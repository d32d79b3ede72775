EQY ?= eqy
EQY_WORK = $(abspath $(BUILD))/eqy

# the lines of a failed proof's log that say why, or else its last lines, and the free space
proof_failure = { grep -E 'No space left|Disk quota|Killed|Cannot allocate|ERROR|Error|FAIL|[Ff]ailed|Traceback' $(1) \
	| head -n 8 | grep . || tail -n 8 $(1); \
	df -Pm $(dir $(1)) | awk 'NR == 2 { print $$4 " MB free beside the log" }'; } 2>&1 | sed 's/^/    /'

# eqy in its work folder, with the log beside the folder and one verdict line
define eqy_run
	@cd $(EQY_WORK)/$(1) && $(EQY) -d run $(CURDIR)/syn/eqy/$(2).eqy >$(EQY_WORK)/$(1).log 2>&1; \
	rc=$$?; \
	if [ $$rc -eq 0 ]; then echo "eqy $(1): PASS"; else \
		echo "eqy $(1): FAIL, status $$rc, log in $(EQY_WORK)/$(1).log"; \
		$(call proof_failure,$(EQY_WORK)/$(1).log); \
	fi; \
	exit $$rc
endef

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
	$(call eqy_run,spm_row4,spm_row4)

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
	$(call eqy_run,msa_row35,msa_row35)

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
	$(call eqy_run,p2u_row39,p2u_row39)

# Rows 36 and 44 set the affine offset of a unit's row-mode read. The unit's
# read-request field lines, taken from the file with and without the row's
# fault, drive its client slot of a scratchpad of 4 lanes and 4 rows, and eqy
# compares every scratchpad output, register and bank input.
define eqy_client_row
.PHONY: eqy-$(1)-row$(2)
eqy-$(1)-row$(2):
	rm -rf $(EQY_WORK)/$(1)_row$(2)
	mkdir -p $(EQY_WORK)/$(1)_row$(2)/gold $(EQY_WORK)/$(1)_row$(2)/gate $(EQY_WORK)/$(1)_row$(2)/rtl
	cp -r rtl/include $(EQY_WORK)/$(1)_row$(2)/rtl/
	cp rtl/common/dbf_ram_1r1w.v rtl/common/dbf_copy_reg.v $$(shell grep -v '^+' rtl/spm/spm.f) \
		syn/eqy/dbf_spm_client_eqy.v $(EQY_WORK)/$(1)_row$(2)/gold/
	@field() { awk -F'\t' -v column=$$$$1 '$$$$1 == "$(2)" { print $$$$column }' dv/mutants.tsv; }; \
	file=$$$$(field 4); line=$$$$(field 5); old=$$$$(field 6); new=$$$$(field 7); \
	test "$$$$file" = "$(3)" && test "$$$$(sed -n "$$$${line}s/^ *//p" $(3))" = "$$$$old" \
		|| { echo "row $(2) text not found in $(3)"; exit 1; }; \
	awk -v line="$$$$line" -v text="$$$$new" \
		'NR == line { match($$$$0, /^ */); print substr($$$$0, 1, RLENGTH) text; next } { print }' \
		$(3) >$(EQY_WORK)/$(1)_row$(2)/mutated.v; \
	for side in gold gate; do \
		source=$(3); [ $$$$side = gold ] || source=$(EQY_WORK)/$(1)_row$(2)/mutated.v; \
		fields=$$$$(grep -E '^ *assign m_rd_req_(mode|k|c) = ' $$$$source); \
		test "$$$$(printf '%s\n' "$$$$fields" | wc -l)" = 3 || { echo "read-request fields not found in $(3)"; exit 1; }; \
		printf '`include "dbf_defs.vh"\n\nmodule dbf_spm_client_port #(\n    parameter LOG_L = 4\n) (\n    output wire             m_rd_req_mode,\n    output wire [LOG_L-1:0] m_rd_req_k,\n    output wire [LOG_L-1:0] m_rd_req_c\n);\n\n%s\n\nendmodule\n' \
			"$$$$fields" >$(EQY_WORK)/$(1)_row$(2)/$$$$side/dbf_spm_client_port.v; \
	done
	@test "$$$$(diff $(EQY_WORK)/$(1)_row$(2)/gold/dbf_spm_client_port.v $(EQY_WORK)/$(1)_row$(2)/gate/dbf_spm_client_port.v | grep -c '^>')" = 1 \
		|| { echo "row $(2) does not change one read-request field"; exit 1; }
	echo "chparam -set CLIENT $$$$(sed -n 's/^`define DBF_CLIENT_$(4) [0-9]*'"'"'d\([0-9]*\).*/\1/p' rtl/include/dbf_defs.vh) dbf_spm_client_eqy" \
		>$(EQY_WORK)/$(1)_row$(2)/client.ys
	$$(call eqy_run,$(1)_row$(2),spm_client_row)
endef

$(eval $(call eqy_client_row,kxu,36,rtl/kxu/dbf_kxu.v,KXU))
$(eval $(call eqy_client_row,xch,44,rtl/xch/dbf_xch.v,XCH))
