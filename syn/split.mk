# per-module synthesis and bottom-up timing of one split design in SYN_SPLIT
include $(SYN_SPLIT)/modules.mk

YOSYS ?= yosys
STA ?= sta
SYN_MEMORY_LIMIT ?= 10000000
SYN_CACHE ?= $(SYN_SPLIT)/../cache

.PHONY: netlists models
# the largest modules are started first, so that none of the jobs of an
# hour or more is left to run alone at the end
netlists: $(filter $(MODULES:%=$(SYN_SPLIT)/net/%.v), \
	$(patsubst $(SYN_SPLIT)/rtlil/%.il,$(SYN_SPLIT)/net/%.v,$(shell ls -S $(SYN_SPLIT)/rtlil/*.il)))
models: $(SYN_SPLIT)/model/dbf_cluster.lib

# a module whose RTLIL and synthesis script match an earlier run, at either
# size, takes that run's netlist from the cache (the serial numbers that
# Yosys gives to internal names are left out of the comparison)
$(SYN_SPLIT)/net/%.v: $(SYN_SPLIT)/rtlil/%.il
	@mkdir -p $(@D) $(SYN_CACHE)
	@key=$$(grep -hv '^autoidx' $< syn/synth_module.tcl | sed -E 's/\$$[0-9]+/$$/g' \
		| sha1sum | cut -c1-40); \
	if [ -f $(SYN_CACHE)/$$key.v ]; then \
		echo "cached $*"; \
	else \
		echo "synthesizing $*"; \
		(ulimit -v $(SYN_MEMORY_LIMIT); $(YOSYS) -q -l $(@D)/$*.log -c syn/synth_module.tcl -- \
			$* $(SYN_SPLIT)/rtlil $(@D) $($*.CHILDREN) > /dev/null) \
			|| (tail -n 20 $(@D)/$*.log; exit 1) || exit 1; \
		cp $(@D)/$*.stat $(SYN_CACHE)/$$key.stat; \
		cp $@ $(SYN_CACHE)/$$key.v.tmp; \
		mv $(SYN_CACHE)/$$key.v.tmp $(SYN_CACHE)/$$key.v; \
	fi; \
	cp $(SYN_CACHE)/$$key.stat $(@D)/$*.stat; \
	cp $(SYN_CACHE)/$$key.v $@

# a module is timed once every child has its extracted model
$(foreach module,$(MODULES),$(eval \
	$(SYN_SPLIT)/model/$(module).lib: $($(module).CHILDREN:%=$(SYN_SPLIT)/model/%.lib)))

# a module without registers of its own has no path to time alone, and its
# model would hold an arc from nearly every input to every output (the NTT
# rotators grew past 3 GB), so its netlist is linked into its parent's run
# instead, and the empty .lib only marks it done
$(SYN_SPLIT)/model/%.lib: $(SYN_SPLIT)/net/%.v
	@mkdir -p $(@D)
	@if grep -qE "DFF|DHL|DLL|ICG|fakeregfile|dbf_clock_gate" $(SYN_SPLIT)/net/$*.stat; then \
		echo "timing $*"; \
		rm -f $(@D)/$*.link; \
		(ulimit -v $(SYN_MEMORY_LIMIT); SYN_MODULE=$* SYN_OUT=$(@D)/$* SYN_NETLIST=$< \
			SYN_MODELS="$(filter %.lib,$^)" SYN_DIR=syn \
			$(STA) -no_splash -exit syn/time_block.tcl > $(@D)/$*.rpt 2>&1) \
			|| (tail -n 20 $(@D)/$*.rpt; exit 1) || exit 1; \
	else \
		echo "linking $*"; \
		(echo $<; for model in $(filter %.lib,$^); do \
			if [ -f $${model%.lib}.link ]; then cat $${model%.lib}.link; else echo $$model; fi; \
		done) > $(@D)/$*.link; \
		: > $(@D)/$*.paths; \
		: > $@; \
	fi
