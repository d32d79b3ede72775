SBY ?= sby

FORMAL_PROOFS := fifo_depth1 fifo_depth3 fifo_depth4 skid spm_wr_arb spm_rd_arb stream_switch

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
	exit $$rc
endef

.PHONY: formal-fifo_depth1 formal-fifo_depth3 formal-fifo_depth4
formal-fifo_depth1 formal-fifo_depth3 formal-fifo_depth4: formal-fifo_%:
	$(call formal_run,fifo_$*,fifo,$*)

.PHONY: formal-skid formal-spm_wr_arb formal-spm_rd_arb formal-stream_switch
formal-skid formal-spm_wr_arb formal-spm_rd_arb formal-stream_switch: formal-%:
	$(call formal_run,$*,$*,)
