SBY ?= sby

FORMAL_PROOFS := fifo_depth1 fifo_depth3 fifo_depth4 skid spm_wr_arb spm_rd_arb stream_switch \
	cp_window pmr_power xch
FORMAL_PROOFS += cp_issue xch_recv_lanes16 xch_recv_lanes32
FORMAL_PROOFS += mem_own_read_full mem_own_read_reduced mem_own_write_reduced

.PHONY: formal
formal: $(addprefix formal-,$(FORMAL_PROOFS))

# one line per proof with its verdict and wall time, the full log beside it
define formal_run
	@mkdir -p $(BUILD)/formal
	@start=$$(date +%s); \
	$(SBY) -f -d $(BUILD)/formal/$(1) dv/formal/$(2).sby $(3) >$(BUILD)/formal/$(1).log 2>&1; \
	rc=$$?; \
	verdict=$$(cut -d' ' -f1 $(BUILD)/formal/$(1)/status 2>/dev/null); \
	echo "formal $(1): $${verdict:-ERROR} in $$(( $$(date +%s) - start )) s"; \
	[ $$rc -eq 0 ] || $(call proof_failure,$(BUILD)/formal/$(1).log); \
	exit $$rc
endef

.PHONY: formal-fifo_depth1 formal-fifo_depth3 formal-fifo_depth4
formal-fifo_depth1 formal-fifo_depth3 formal-fifo_depth4: formal-fifo_%:
	$(call formal_run,fifo_$*,fifo,$*)

.PHONY: formal-skid formal-spm_wr_arb formal-spm_rd_arb formal-stream_switch
.PHONY: formal-cp_window formal-pmr_power formal-xch
formal-skid formal-spm_wr_arb formal-spm_rd_arb formal-stream_switch formal-cp_window formal-pmr_power \
formal-xch: formal-%:
	$(call formal_run,$*,$*,)

.PHONY: formal-cp_issue formal-cp_issue_units3 formal-xch_recv_lanes16 formal-xch_recv_lanes32
formal-cp_issue:
	$(call formal_run,cp_issue,cp_issue,units2)

# the issue proof with three units, outside make formal for its run time
formal-cp_issue_units3:
	$(call formal_run,cp_issue_units3,cp_issue,units3)

formal-xch_recv_lanes16 formal-xch_recv_lanes32: formal-xch_recv_%:
	$(call formal_run,xch_recv_$*,xch_recv,$*)

# slot, ID and report ownership of the memory engines
# The full-size write engine differs from the reduced one only in its row walker, so its proof
# stays outside make formal to keep the run short.
MEM_OWN_PROOFS := read_full read_reduced write_full write_reduced

.PHONY: $(addprefix formal-mem_own_,$(MEM_OWN_PROOFS))
$(addprefix formal-mem_own_,$(MEM_OWN_PROOFS)): formal-mem_own_%:
	$(call formal_run,mem_own_$*,mem_own,$*)

# mutant row 9 against the real NTT table builder
# the mutated line only sets the next position-row write enable, so both forms
# of it are taken from the table and bound into one builder
SBY_ROW9_WORK = $(abspath $(BUILD))/formal/ntt_tables_row9
SBY_ROW9_ROW = awk -F'\t' '$$1 == "9" && $$4 == "rtl/ntt/dbf_ntt_tables.v" {print $$$(1)}' dv/mutants.tsv

.PHONY: sby-ntt-row9
sby-ntt-row9:
	rm -rf $(SBY_ROW9_WORK)
	mkdir -p $(SBY_ROW9_WORK)
	cp rtl/include/dbf_defs.vh rtl/common/dbf_mont_mul.v rtl/common/dbf_ram_1r1w.v \
		rtl/ntt/dbf_ntt_tables.v dv/formal/dbf_ntt_tables_row9_formal.sv \
		dv/formal/ntt_tables_row9.sby $(SBY_ROW9_WORK)/
	@line=$$($(call SBY_ROW9_ROW,5)); old=$$($(call SBY_ROW9_ROW,6)); new=$$($(call SBY_ROW9_ROW,7)); \
	test -n "$$line" && test "$$(sed -n "$${line}s/^ *//p" rtl/ntt/dbf_ntt_tables.v)" = "$$old" \
		|| { echo "row 9 text not found in rtl/ntt/dbf_ntt_tables.v"; exit 1; }; \
	old=$${old#row_write_reg <= }; new=$${new#row_write_reg <= }; \
	printf 'bind dbf_ntt_tables dbf_ntt_tables_row9_shadow u_row9 (\n    .clk          (clk),\n    .rst          (rst),\n    .original_next(%s),\n    .mutant_next  (%s)\n);\n' \
		"$${old%;}" "$${new%;}" > $(SBY_ROW9_WORK)/row9_bind.sv
	@start=$$(date +%s); \
	(cd $(SBY_ROW9_WORK) && $(SBY) -f -d proof ntt_tables_row9.sby) >$(SBY_ROW9_WORK).log 2>&1; \
	rc=$$?; \
	verdict=$$(cut -d' ' -f1 $(SBY_ROW9_WORK)/proof/status 2>/dev/null); \
	echo "formal ntt_tables_row9: $${verdict:-ERROR} in $$(( $$(date +%s) - start )) s"; \
	[ $$rc -eq 0 ] || $(call proof_failure,$(SBY_ROW9_WORK).log); \
	exit $$rc

# mutant row 7 against the real sleep controller, both fed through the reset
# copy of the sleep enable that dbf_spm places in front of them
SBY_ROW7_WORK = $(abspath $(BUILD))/formal/spm_sleep_row7
SBY_ROW7_ROW = awk -F'\t' '$$1 == "7" && $$4 == "rtl/spm/dbf_spm_sleep.v" {print $$$(1)}' dv/mutants.tsv

.PHONY: sby-spm-row7
sby-spm-row7:
	rm -rf $(SBY_ROW7_WORK)
	mkdir -p $(SBY_ROW7_WORK)
	cp rtl/common/dbf_copy_reg.v rtl/spm/dbf_spm_sleep.v dv/formal/dbf_spm_sleep_row7_formal.sv \
		dv/formal/spm_sleep_row7.sby $(SBY_ROW7_WORK)/
	@line=$$($(call SBY_ROW7_ROW,5)); old=$$($(call SBY_ROW7_ROW,6)); new=$$($(call SBY_ROW7_ROW,7)); \
	test -n "$$line" && test "$$(sed -n "$${line}s/^ *//p" rtl/spm/dbf_spm_sleep.v)" = "$$old" \
		|| { echo "row 7 text not found in rtl/spm/dbf_spm_sleep.v"; exit 1; }; \
	awk -v line="$$line" -v old="$$old" -v new="$$new" \
		'NR == line { sub(/[^ ].*/, new) } { sub(/^module dbf_spm_sleep /, "module dbf_spm_sleep_row7 "); print }' \
		rtl/spm/dbf_spm_sleep.v > $(SBY_ROW7_WORK)/dbf_spm_sleep_row7.v
	@test "$$(diff rtl/spm/dbf_spm_sleep.v $(SBY_ROW7_WORK)/dbf_spm_sleep_row7.v | grep -c '^>')" = 2 \
		|| { echo "row 7 mutant copy differs in more than its line and name"; exit 1; }
	@start=$$(date +%s); \
	(cd $(SBY_ROW7_WORK) && $(SBY) -f -d proof spm_sleep_row7.sby) >$(SBY_ROW7_WORK).log 2>&1; \
	rc=$$?; \
	verdict=$$(cut -d' ' -f1 $(SBY_ROW7_WORK)/proof/status 2>/dev/null); \
	echo "formal spm_sleep_row7: $${verdict:-ERROR} in $$(( $$(date +%s) - start )) s"; \
	[ $$rc -eq 0 ] || $(call proof_failure,$(SBY_ROW7_WORK).log); \
	exit $$rc
