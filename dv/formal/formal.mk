# model: exchange protocol, outside CI
RUMUR ?= rumur
MODEL_CC ?= cc

.PHONY: model model-xch
model: model-xch

# VARIANT selects a rejected alternative of the protocol, 0 is the design
VARIANT ?= 0

$(BUILD)/formal/xch_$(VARIANT): dv/formal/xch.m
	mkdir -p $(BUILD)/formal
	sed 's/^  VARIANT: 0;/  VARIANT: $(VARIANT);/' dv/formal/xch.m >$(BUILD)/formal/xch_$(VARIANT).m
	$(RUMUR) --deadlock-detection stuck --threads 2 --output $(BUILD)/formal/xch_$(VARIANT).c \
		$(BUILD)/formal/xch_$(VARIANT).m
	$(MODEL_CC) -std=c11 -O2 -mcx16 -o $@ $(BUILD)/formal/xch_$(VARIANT).c -lpthread

model-xch: $(BUILD)/formal/xch_$(VARIANT)
	timeout 300 $(BUILD)/formal/xch_$(VARIANT)

# memory order of the load and store streams, and the cases it reaches
.PHONY: formal-mem_order formal-mem_order_cover
formal: formal-mem_order formal-mem_order_cover

formal-mem_order:
	$(call formal_run,mem_order,mem_order,prove)

formal-mem_order_cover:
	$(call formal_run,mem_order_cover,mem_order,cover)
