Synthesis and timing
====================

The cluster is synthesized for ASAP7 module by module and timed with
OpenSTA at the slow corner (RVT cells, SS libraries) against one 2,500 ps
clock. The reduced size is linked whole and timed in one run. The full size
is too large for one timing run and is timed bottom-up, with every module
timed once and replaced in its parent by a timing model extracted from its
own run.

Split
-----

``syn/split.tcl`` reads the RTL of ``rtl/dbf_cluster.f`` with the Yosys
Verilog frontend, sets the top-level parameters of the chosen size and
elaborates the hierarchy. The frontend derives one module per module and
parameter set, so the 128 butterflies of an NTT layer or the 2,048 PEs of the
array are one module each. ``read_slang`` is not used for this step, because
with ``--keep-hierarchy`` it writes one module per instance. Derived modules
get short names (``dbf_fifo_p3``), and each is written as its own RTLIL file
with a stub that gives its ports to its parents. ``modules.txt`` in the build
folder lists every module with its children and their instance counts.

Both sizes are read with ``SYNTHESIS`` and ``DBF_RAM_MACROS`` defined, so
every array of more than 4,096 bits behind ``dbf_ram_1r1w`` is tiled from
``fakeregfile_128x64`` macros. The clock-gate wrapper is replaced by the
integrated clock-gate cell ``ICGx1_ASAP7_75t_R`` (``syn/dbf_clock_gate.v``).

Module synthesis
----------------

``syn/synth_module.tcl`` synthesizes one module in its own Yosys process,
with its children as black boxes. It follows the steps of the OpenROAD flow's
synthesis script: coarse synthesis, the Kogge-Stone adder map, latch and
flip-flop mapping, then ``abc`` with the flow's speed script, the platform's
libraries and ``dont_use`` cells, a 2,500 ps target, and tie and buffer
cells. Memories of up to 4,096 bits become flip-flops.

``syn/split.mk`` runs these jobs, two at a time, under a 10 GB memory limit
each. A module whose RTLIL and script match an earlier run at either size is
taken from a cache in the build folder, so the leaf blocks that do not
depend on the size (Montgomery multiplier, PE, edge reducer, lanes, Keccak
round) are synthesized once for both sizes.

Timing
------

At the reduced size, ``syn/report_units.tcl`` links every module netlist
under ``dbf_cluster`` and times the whole design with the port constraints of
``syn/constraint.sdc``. Every register-to-register path is timed, including
those between units.

At the full size, ``syn/time_block.tcl`` times one module at a time, children
first. A module below the top gets a clock on ``clk`` and no port delays, so
only paths that start and end at its own registers, or at registers inside
the models of its children, are timed in its run. The run then writes a
Liberty model of the module (``write_timing_model``) with its port-to-register,
register-to-port and port-to-port arcs, which the parent reads in place of
the module's netlist. A path is therefore timed once, in the lowest module
that holds both of its ends, and the top level is timed with the port
constraints of ``syn/constraint.sdc``. A path that leaves a child is
reported from the child's output pin, and a path that enters a child ends at
the child's input pin, where the model holds the setup time of the register
behind it. A model is extracted for the input slews and output loads seen in
the module's own run, so a path that crosses a module boundary is timed less
exactly than in the linked reduced run.

Exceptions
----------

The only exception is a false path through the reset nets: the ``rst`` port,
the output of the reset synchronizer and the compute-domain and retained
resets of the power manager (``u_reset_sync/rst_out``, ``u_pmr/compute_rst``,
``u_pmr/retained_rst``), and in the bottom-up runs every reset pin of a child
instance. These nets reach tens of thousands of
flip-flops and have no buffer tree before placement, so their delay is not
meaningful at this stage. Every other pin of every flip-flop, macro and clock
gate is timed.

Limits
------

Timing is done without placement, wires or clock tree. The clock is ideal, a
net has only its pin loads, and ``abc`` buffers nets only inside a module, so
a net that fans out across module boundaries is timed without buffers.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Size
     - Result
   * - ``make synth-cluster-reduced``
     - reduced, with the window and modulus table of the layout build (16
       entries each)
     - leaf cells per top-level instance, the ten worst endpoints and the
       worst path in full
   * - ``make synth``
     - full
     - leaf cells per top-level instance and the ten worst paths over all
       modules, each with its module and the number of instances of that
       module
   * - ``make synth-msa_array``
     - full array core (16 x 128)
     - cells and worst slack of the PE, the edge reducer and the core, and
       the 20 nets of the core with the most loads

Reports are written under ``build/syn/reduced`` and ``build/syn/full``
(``timing.rpt`` for the reduced run, and ``model/<module>.rpt`` per module
for the full run), and under ``build/syn/msa_array`` for the array core.

Array core
----------

``make synth-msa_array`` builds the full-size array core without the
cluster split. Yosys reads the core's own file list, writes the PE and the
edge reducer as modules of their own and flattens everything else into
``dbf_msa_array`` (skew and deskew lines, RAM wrappers and the modulus and
tag registers), with the PE, the reducer and the ``fakeregfile_128x64``
macros as black boxes. Each of the three is then synthesized by
``syn/synth_module.tcl`` and timed by ``syn/time_block.tcl``, the PE and the
reducer first, so that the core is timed with their extracted models. The
core's run therefore times every path between its own registers, macros and
the registers inside the PE and reducer models, and not its ports, which
face the sequencer and the output writer. ``syn/report_fanout.tcl`` then
counts the cell inputs on every net of the flattened core, through the
buffers that synthesis inserted, and lists the clock, the reset with its
buffered copies and the tie-cell nets apart, because layout buffers or
splits them. It reports the PE and the reducer netlists the same way.

.. list-table:: ``make synth-msa_array``
   :header-rows: 1

   * - Module
     - Cells
     - Worst setup slack
     - Largest net, through buffers
   * - ``dbf_msa_pe``
     - 9,176
     - 1,037.3 ps
     - 133 gate inputs (an inverted stage valid)
   * - ``dbf_msa_reducer``
     - 21,107
     - 1,104.7 ps
     - 155 gate inputs (an inverted stage valid)
   * - ``dbf_msa_array`` (PE, reducer and macro instances count as one cell)
     - 172,643
     - 1,093.8 ps
     - 66 gate inputs (an enable copy of 32 bits)

The PE and the reducer are small blocks, so their stage valids are left to
the buffering of synthesis, which keeps every net at 10 loads or fewer. In
the core the same buffering leaves no net above 33 loads. The run took
about 25 minutes on a shared machine, most of it in the Yosys frontend, and
ran within a 3.5 GB memory limit.

Results
-------

The reduced cluster was synthesized once with this flow, two modules at a
time on a shared machine, in about 2 hours 10 minutes for 148 modules.
``make synth-cluster-reduced`` then linked and timed it in 9 minutes 53
seconds.

.. list-table::
   :header-rows: 1

   * - Unit
     - Leaf cells
   * - ``u_ntt``
     - 1,662,971
   * - ``u_msa``
     - 1,378,465
   * - ``u_p2u``
     - 1,208,573
   * - ``u_ewu``
     - 724,414
   * - ``u_kxu``
     - 294,894
   * - ``u_cp``
     - 253,499
   * - ``u_mem``
     - 148,388
   * - ``u_tcu``
     - 46,101
   * - ``u_aut``
     - 41,055
   * - ``u_spm``
     - 40,244
   * - ``u_xch``
     - 38,070
   * - ``u_switch``
     - 25,581
   * - ``u_xch_fwd``
     - 16,364
   * - ``u_shim0``, ``u_shim1``
     - 13,861 each
   * - ``u_pmr``
     - 6,169
   * - whole cluster
     - 5,912,601

The worst setup slack is -4.1 ps and the total negative slack -656.7 ps.
The worst path runs from the modulus register of the twiddle tables
(``u_ntt/u_tables/q_reg``) into the flip-flop step table of the first NTT
layer (``u_ntt/g_layer[0].u_layer/u_step_table/mem``), and its largest
stage is an unbuffered fan-out buffer inside the step table (363 ps). The
ten worst endpoints all lie in that table. Placement buffering would be
expected to close it, but this was not checked.

The seed and step table writes of the NTT table builder were then registered
one cycle later, to take the fan-out of the step table off the path from the
modulus register. The element-wise lane, the key-expansion unit, the array
sequencer and row register file, the power-of-two unit and the command
processor also changed after this run. The whole cluster has not been synthesized or timed again since these changes, so the figures above describe the design before them.

The full-size split (``make synth-split-full``) ran once and took about 22
minutes. Its 236 modules were not all synthesized, so ``make synth`` has not
produced a result.
