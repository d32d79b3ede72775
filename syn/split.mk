# per-module synthesis and bottom-up timing of one split design in SYN_SPLIT
include $(SYN_SPLIT)/modules.mk

YOSYS ?= yosys
STA ?= sta
SYN_MEMORY_LIMIT ?= 10000000
SYN_CACHE ?= $(SYN_SPLIT)/../cache
SYN_MAX_FANOUT ?= 16
SYN_MAX_LOAD_CAP ?= 16
SYN_MODEL_MAX_PORT_BITS ?= 32768
SYN_TOP_MODULE ?= dbf_cluster

.PHONY: netlists buffered models fanout
# the largest modules are started first, so that none of the jobs of an
# hour or more is left to run alone at the end
netlists: $(filter $(MODULES:%=$(SYN_SPLIT)/net/%.v), \
	$(patsubst $(SYN_SPLIT)/rtlil/%.il,$(SYN_SPLIT)/net/%.v,$(shell ls -S $(SYN_SPLIT)/rtlil/*.il)))
buffered: $(MODULES:%=$(SYN_SPLIT)/buf/%.v)
models: $(SYN_SPLIT)/model/$(SYN_TOP_MODULE).lib

# the largest net that one register drives in each module, from the counts
# that the buffering step takes before it builds its trees
fanout: buffered
	SYN_SPLIT=$(SYN_SPLIT) $(STA) -no_splash -exit syn/fanout_summary.tcl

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

# every module gets the buffer trees that placement would build for its
# nets of more than SYN_MAX_FANOUT loads or SYN_MAX_LOAD_CAP femtofarads,
# before any timing run reads it
$(SYN_SPLIT)/buf/%.v: $(SYN_SPLIT)/net/%.v syn/buffer_fanout.tcl syn/register_loads.tcl
	@mkdir -p $(@D)
	@echo "buffering $*"
	@SYN_MODULE=$* SYN_OUT=$@ SYN_NETLIST=$< SYN_MAX_FANOUT=$(SYN_MAX_FANOUT) \
		SYN_MAX_LOAD_CAP=$(SYN_MAX_LOAD_CAP) \
		SYN_STUBS="$(patsubst %,$(SYN_SPLIT)/rtlil/%.stub.il,dbf_clock_gate $($*.CHILDREN))" \
		SYN_LIBS="$(SYN_LIBS)" $(STA) -no_splash -exit syn/buffer_fanout.tcl > $(@D)/$*.log 2>&1 \
		|| (tail -n 20 $(@D)/$*.log; exit 1)

# a module is timed once every child has its extracted model
$(foreach module,$(MODULES),$(eval \
	$(SYN_SPLIT)/model/$(module).lib: $($(module).CHILDREN:%=$(SYN_SPLIT)/model/%.lib)))

# a module without registers of its own has no path to time alone, and its
# model would hold an arc from nearly every input to every output (the NTT
# rotators grew past 3 GB), so its netlist is linked into its parent's run
# instead, and the empty .lib only marks it done.
# write_timing_model times every input bit against the whole module, which
# took hours on the scratchpad, so a module of more than
# SYN_MODEL_MAX_PORT_BITS port bits is timed alone without a model and then
# linked into its parent's run like a module without registers.
# the top level is timed with its port constraints and needs no model, and
# it is timed even though the cluster's own level holds only the two domains.
$(SYN_SPLIT)/model/%.lib: $(SYN_SPLIT)/buf/%.v
	@mkdir -p $(@D)
	@bits=$$(awk '$$1 == "wire" { width = ($$2 == "width") ? $$3 : 1; total += width } \
		END { print total + 0 }' $(SYN_SPLIT)/rtlil/$*.stub.il); \
	if [ "$*" = "$(SYN_TOP_MODULE)" ] || [ $$bits -gt $(SYN_MODEL_MAX_PORT_BITS) ]; then \
		model=0; else model=1; fi; \
	links() { echo $<; for lib in $(filter %.lib,$^); do \
		if [ -f $${lib%.lib}.link ]; then cat $${lib%.lib}.link; else echo $$lib; fi; \
	done; }; \
	if [ "$*" = "$(SYN_TOP_MODULE)" ] || \
		grep -qE "DFF|DHL|DLL|ICG|fakeregfile|dbf_clock_gate" $(SYN_SPLIT)/net/$*.stat; then \
		echo "timing $* ($$bits port bits$$([ $$model = 1 ] && echo ", modeled"))"; \
		rm -f $(@D)/$*.link; \
		(ulimit -v $(SYN_MEMORY_LIMIT); SYN_MODULE=$* SYN_OUT=$(@D)/$* SYN_NETLIST=$< \
			SYN_MODELS="$(filter %.lib,$^)" SYN_WRITE_MODEL=$$model SYN_DIR=syn \
			$(STA) -no_splash -exit syn/time_block.tcl > $(@D)/$*.rpt 2>&1) \
			|| (tail -n 20 $(@D)/$*.rpt; exit 1) || exit 1; \
		if [ $$model = 0 ]; then links > $(@D)/$*.link; : > $@; fi; \
	else \
		echo "linking $*"; \
		links > $(@D)/$*.link; \
		: > $(@D)/$*.paths; \
		: > $@; \
	fi
