Synthesis and timing
====================

The cluster is synthesized for ASAP7 one module at a time and timed with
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
parameter set, so a repeated block is one module however many instances it
has. At the full size the 1,024 butterflies of the NTT unit are two modules,
the 2,048 PEs one module and the 256 lanes of the element-wise, automorphism
and power-of-two units one module each.
``read_slang`` is not used for this step, because with ``--keep-hierarchy``
it writes one module per instance. Derived modules get short names
(``dbf_fifo_p3``), and each is written as its own RTLIL file with a stub that
gives its ports to its parents. ``modules.txt`` in the build folder lists
every module with its children and their instance counts.

.. list-table::
   :header-rows: 1

   * - Size
     - Modules
     - Split time
   * - reduced (16 lanes, 256-row banks, 4 by 16 array, 16-entry window and
       modulus table)
     - 147
     - 9 s
   * - full
     - 236
     - 10 min 32 s

Both sizes are read with ``SYNTHESIS`` and ``DBF_RAM_MACROS`` defined, so
every array of more than 4,096 bits behind ``dbf_ram_1r1w`` is tiled from
``fakeregfile_128x64`` macros. The clock-gate wrapper is replaced by the
integrated clock-gate cell ``ICGx1_ASAP7_75t_R`` (``syn/dbf_clock_gate.v``).
The split is redone only when an RTL file or ``syn/split.tcl`` has changed
since the last one.

Module synthesis
----------------

``syn/synth_module.tcl`` synthesizes one module in its own Yosys process,
with its children as black boxes. It follows the steps of the OpenROAD flow's
synthesis script: coarse synthesis, the Kogge-Stone adder map, latch and
flip-flop mapping, then ``abc`` with the platform's libraries and
``dont_use`` cells, a 2,500 ps target, and tie and buffer cells. Memories of
up to 4,096 bits become flip-flops.

``abc`` runs the flow's speed script, five rounds of ``&syn2``, ``&if``,
``&synch2`` and ``&nf`` after one ``&dch``. A module of more than 100,000
gates before mapping gets one round (``&dch`` and ``&nf``, then the same
buffering and sizing) instead, because even one round took an hour on the
largest of them. These modules are large because of repeated
logic, such as the lanes of the key-expansion sampler or the dependency
compares of the 64-entry window, and they keep the same libraries, cells and
target as every other module.

``syn/split.mk`` runs these jobs ``SYN_JOBS`` at a time (2 unless given on
the make command line), each under a virtual-memory limit of
``SYN_MEMORY_LIMIT`` kilobytes (10 GB unless given). A module whose RTLIL and
script match an earlier run at either size is taken from a cache in the
build folder, so the leaf blocks that do not depend on the size (Montgomery
multiplier, PE, edge reducer, lanes, Keccak round) are synthesized once for
both sizes.

Timing
------

At the reduced size, ``syn/report_units.tcl`` links every module netlist
under ``dbf_cluster`` and times the whole design with the port constraints of
``syn/constraint.sdc``. Every register-to-register path is timed, including
those between units. ``make synth-unit-reduced SYN_UNIT=<module>`` synthesizes
the modules of one unit's subtree, links them alone and times them with the
same port constraints as a block target, which needs a fraction of the
memory of the whole run but does not time the paths between units.

At the full size, ``syn/time_block.tcl`` times one module at a time, children
first. A module below the top gets a clock on ``clk`` and no port delays, so
only paths that start and end at its own registers, or at registers inside
the models of its children, are timed in its run. The run then writes a
Liberty model of the module (``write_timing_model``) with its port-to-register,
register-to-port and port-to-port arcs, which the parent reads in place of
the module's netlist. A path is therefore timed once, in the lowest module
that holds both of its ends, and the top level is timed with the port
constraints of ``syn/constraint.sdc``.

The bottom-up run times every register-to-register path of the design, but a
path that crosses a module boundary is timed against the models and not
against the cells on its far side. A model gives each input its pin load
and a scalar setup time, and each output a delay from the clock, all found
with an ideal transition at the module's inputs. The delay of the
driving cell in the parent is therefore exact, but the slower transition
that the driver gives to the cells behind the pin is not seen, and a path
that enters a child through a large fan-out is timed optimistically. The
linked reduced-size run has no such error.

``write_timing_model`` times each input bit of a module separately against
every endpoint of the module, so its run time grows with the number of input
bits times the size of the module, and a model holds an arc for every input
and output that a path joins. A module without registers of its own has no
path to time alone and would get an arc from nearly every input to every
output, so its netlist is linked into its parent's run instead of being
modeled, together with the models below it.

Exceptions
----------

The only exception is a false path through the reset nets: the ``rst`` port,
the output of the reset synchronizer and the compute-domain and retained
resets of the power manager (``u_reset_sync/rst_out``, ``u_pmr/compute_rst``,
``u_pmr/retained_rst``), and in the bottom-up runs every reset pin of a child
instance. These nets reach tens of thousands of flip-flops and have no
buffer tree before placement, so their delay is not meaningful at this
stage. Every other pin of every flip-flop, macro and clock gate is timed.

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
     - reduced
     - leaf cells per top-level instance, the ten worst endpoints and the
       worst path in full
   * - ``make synth-unit-reduced SYN_UNIT=<module>``
     - reduced, one unit
     - the worst path of the unit, its worst slack and total negative slack
   * - ``make synth``
     - full
     - leaf cells per top-level instance once every module is synthesized,
       then the ten worst paths over all modules, each with its module and
       the number of instances of that module, and the worst slack of every
       level of the bottom-up order (leaf modules at level 0, ``dbf_cluster``
       at the highest)
   * - ``make synth-msa_array``
     - full array core (16 x 128)
     - cells and worst slack of the PE, the edge reducer and the core, and
       the 20 nets of the core with the most loads
   * - ``make synth-cp_issue``
     - full command-processor issue stage (64-entry window, all units)
     - worst slack of each kind of path (register to register, input to
       register, register to output, input to output), worst slack, total
       negative slack and cells
   * - ``make synth-cp``
     - full command processor
     - the same kinds of path over the linked command processor, the worst
       paths into and out of the issue stage's registers, and the leaf cells
       of each of its modules

Reports are written under ``build/syn/reduced`` and ``build/syn/full``
(``timing.rpt`` for the whole reduced run, ``<module>.rpt`` for one reduced
unit, and ``model/<module>.rpt`` per module for the full run).

Reports of ``make synth-msa_array``, ``make synth-cp_issue`` and ``make
synth-cp`` are written under ``build/syn/msa_array``, ``build/syn/cp_issue``
and ``build/syn/cp``.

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

Command processor
-----------------

``make synth-cp_issue`` builds the issue stage of the command processor at
the full size without the cluster split. Yosys reads the command
processor's file list and flattens ``dbf_cp_issue`` with its unit queues,
FIFOs and RAM wrappers, leaving the ``fakeregfile_128x64`` macros as black
boxes, and ``syn/synth_module.tcl`` synthesizes it like a module of the
split. ``syn/report_paths.tcl`` then times it with the port constraints of
``syn/constraint.sdc`` and gives the worst path of each kind apart. The
issue choice starts at the window's registers, which reach the stage through
its ports, so the paths from its inputs are part of the figure. A path from
an input to an output carries both port budgets (500 ps each) and is the
most pessimistic of the four.

``make synth-cp`` splits the command processor alone at the full size with
``syn/split.tcl`` (``SYN_SPLIT_TOP`` and ``SYN_SPLIT_LISTS`` name the top
and its file lists), synthesizes each of its modules in its own run as
``make synth-netlists-full`` does, and links them in one OpenSTA run with
the same report. The paths between the window and the issue stage, which
the bottom-up run of ``make synth`` times only against timing models, are
timed here through the cells on both sides.

The issue stage was synthesized by the same steps before and after its unit
queues got registered heads (doc/cp.rst). Before, the choice looked up the
head's partner slot and the partner's unit in the window one after the
other, then compared the pair, chose round robin and popped the queues.

.. list-table:: ``make synth-cp_issue``
   :header-rows: 1

   * - Issue stage
     - Cells
     - Register to register
     - Input to register
     - Register to output
     - Input to output
     - Total negative slack
   * - with the head read from each queue's storage
     - 186,702
     - -35.6 ps
     - -148.7 ps
     - -516.7 ps
     - -628.7 ps
     - -58,415.7 ps
   * - with registered heads
     - 178,866
     - 1,254.1 ps
     - 936.3 ps
     - 769.3 ps
     - 444.9 ps
     - 0

With registered heads the worst path between registers runs from the stage
valid of I1 through the issue-queue credit, the choice and the pop to the
occupancy count of a unit queue, and arrives at 1,226 ps. The worst path
through the ports runs from a slot's ready bit through the choice to
``queue_pop``. The stage has 140 more flip-flops (the head registers and the
wider round-robin pointer) and 4.2% fewer cells. Each synthesis run needed 7
to 9 minutes of processor time and at most 0.7 GB.

``make synth-cp`` meets 2.5 ns over the whole full-size command processor
with no negative slack. Its worst path lies in the window and not in the
issue stage: the leave choice reads each slot's partner field, the
partner's finished bit and the leave round robin, and reaches the leave
pointer with 30.3 ps to spare. With the modules other than the window, the
issue stage and the top level taken from the cache, the run took 26 minutes
on the shared machine with three module jobs at a time, most of it in the
window's synthesis, and no process used more than 2.4 GB.

.. list-table:: ``make synth-cp``
   :header-rows: 1

   * - Path
     - Worst slack
     - Start and end
   * - register to register
     - 30.3 ps
     - window partner field to the leave pointer
   * - input to register
     - 370.0 ps
     - ``cfg_ring_size`` to the fetch stage's total of reserved slots
   * - register to output
     - 1,130.2 ps
     - done arbiter pointer to ``s_done_ready``
   * - input to output
     - 735.7 ps
     - ``s_done_valid`` to ``s_done_ready``
   * - into the issue stage's registers
     - 122.5 ps
     - window partner field to the storage of a unit queue
   * - out of the issue stage's registers
     - 861.5 ps
     - read ranges of I2 to the window's ready bits

The issue stage's own choice does not set the least margin of the issue
stage in the linked run. The worst path into its registers is the window's
push decision, which settles 2,078 ps into the cycle, after the leave
stage's status and cancellation checks, and then enables the write of a
unit queue's storage. That decision fed the same write enables before the
queue heads were registered.

.. list-table::
   :header-rows: 1

   * - Instance
     - Leaf cells
   * - ``u_window``
     - 192,139
   * - ``u_issue``
     - 170,588
   * - ``u_fetch``
     - 58,397
   * - ``u_poison``
     - 34,043
   * - ``u_decode``
     - 20,083
   * - ``u_cpl``
     - 10,368
   * - ``u_pair``
     - 5,789
   * - top level
     - 18
   * - whole command processor
     - 491,425

Results
-------

The figures below come from one run of each target on a shared machine of
eight cores, which other builds kept at a load of 15 to 30 throughout, with
every synthesis job at a lower scheduling priority. Run times are therefore
several times those of an idle machine.

Reduced size
~~~~~~~~~~~~

``make synth-netlists-reduced`` synthesized the 147 modules in about 35
minutes, three at a time, with 92 minutes of job time. Only the
key-expansion sampler (163,540 gates) passed the 100,000-gate limit. The
longest jobs were the sampler (656 s), the edge reducer (491 s) and the
Montgomery multiplier (275 s), and no job used more than 700 MB.

.. list-table::
   :header-rows: 1

   * - Unit
     - Leaf cells
   * - ``u_ntt``
     - 1,663,023
   * - ``u_msa``
     - 1,379,648
   * - ``u_p2u``
     - 1,210,433
   * - ``u_ewu``
     - 396,377
   * - ``u_kxu``
     - 347,831
   * - ``u_cp``
     - 253,658
   * - ``u_mem``
     - 148,388
   * - ``u_tcu``
     - 59,003
   * - ``u_aut``
     - 41,092
   * - ``u_spm``
     - 40,244
   * - ``u_xch``
     - 38,070
   * - ``u_switch``
     - 25,597
   * - ``u_xch_fwd``
     - 16,364
   * - ``u_shim0``, ``u_shim1``
     - 13,861 each
   * - ``u_pmr``
     - 6,169
   * - ``u_reset_sync`` and the top level
     - 99
   * - whole cluster
     - 5,653,718

The whole-cluster timing of ``make synth-cluster-reduced`` was not run on
this tree. Its one OpenSTA process needs about 14 GB, and the machine's
memory was not free for it during this release. Its last run, on the tree
before the NTT table builder's writes were registered one cycle later and
before the last changes to the element-wise, key-expansion, array,
power-of-two and command-processor units, found a worst slack of -4.1 ps
(total -656.7 ps) from the modulus register of the twiddle tables
(``u_ntt/u_tables/q_reg``) into the flip-flop step table of NTT layer 0.
Whether the registered writes close that path has not been checked by a
timing run.

Every unit except the NTT unit, the array and the power-of-two unit, which
would need an estimated 4 to 6 GB each, was timed linked alone with ``make synth-unit-reduced``.
Every one of them meets 2,500 ps with no negative slack.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack
     - Worst path
   * - ``dbf_cp_p0``
     - 281.8 ps
     - ring size configuration port to the fetch stage's total of reserved
       slots
   * - ``dbf_spm_p0``
     - 475.7 ps
     - write mode port to a bank idle counter
   * - ``dbf_ewu_p0``
     - 534.9 ps
     - a unit register to the lane 0 product register, through one
       unbuffered cell that drives all 16 lanes (654 ps)
   * - ``dbf_kxu_p0``
     - 1,027.3 ps
     - Keccak state of stage 0 to stage 1
   * - ``dbf_mem_p0``
     - 1,158.8 ps
     - fetch request port to its ready output
   * - ``dbf_mem_shim``
     - 1,174.6 ps
     - compute-domain reset port to ``m_axi_rready``
   * - ``dbf_xch_fwd_p0``
     - 1,203.6 ps
     - port to port
   * - ``dbf_aut_p0``
     - 1,209.2 ps
     - tag register to the lane 0 result register
   * - ``dbf_xch_p0``
     - 1,236.3 ps
     - port to port
   * - ``dbf_tcu_p0``
     - 1,257.2 ps
     - Newton phase register of the constant engine to its multiplier
   * - ``dbf_stream_switch_p0``
     - 1,266.9 ps
     - port to port
   * - ``dbf_pmr_p0``
     - 1,290.0 ps
     - AXI4-Lite write address to ``s_axil_awready``

Full size
~~~~~~~~~

``make synth-netlists-full`` synthesized all 236 modules. They were run as
several makes over the same build folder, up to ten jobs at a time, over
about 2 hours, with 470 minutes of job time for the 213 modules that were
not taken from the cache. Ten modules passed the 100,000-gate limit: the
command window, the scratchpad, the key-expansion unit and its sampler, the
exchange sender, and five row FIFOs of about 8,200 bits by 10 or 11
entries.
The longest jobs and the largest memory were these.

.. list-table::
   :header-rows: 1

   * - Module
     - Gates before mapping
     - Run time
     - Peak memory
   * - ``dbf_cp_window_p0`` (64-entry window)
     - 302,049
     - 63 min
     - 2.3 GB
   * - ``dbf_cp_issue_p0``
     - 69,349
     - 30 min
     - 0.6 GB
   * - ``dbf_spm_butterfly_p0`` to ``p3`` (permutation network halves)
     - 32,852 to 38,791
     - 20 to 25 min each
     - 0.3 GB
   * - ``dbf_spm_p0``
     - 378,794
     - 21 min
     - 1.5 GB
   * - ``dbf_fifo_p5``, ``p20``, ``p23`` (row FIFOs)
     - 156,066 to 172,716
     - 15 to 19 min each
     - 1.2 to 1.3 GB
   * - ``dbf_xch_send_p0``
     - 115,109
     - 17 min
     - 2.7 GB

Most of the time went to ``abc``. ``syn/split.mk`` starts the largest
modules first, so that a job of an hour does not begin when the others are
done.

.. list-table::
   :header-rows: 1

   * - Unit
     - Leaf cells
   * - ``u_ntt``
     - 34,544,222
   * - ``u_msa``
     - 24,931,607
   * - ``u_p2u``
     - 18,603,267
   * - ``u_ewu``
     - 6,121,700
   * - ``u_spm``
     - 2,896,096
   * - ``u_kxu``
     - 2,089,578
   * - ``u_aut``
     - 566,951
   * - ``u_cp``
     - 497,547
   * - ``u_mem``
     - 398,951
   * - ``u_switch``
     - 386,562
   * - ``u_xch``
     - 116,802
   * - ``u_xch_fwd``
     - 16,364
   * - ``u_shim0``, ``u_shim1``
     - 13,861 each
   * - ``u_tcu``
     - 7,874
   * - ``u_pmr``
     - 6,161
   * - ``u_reset_sync`` and the top level
     - 99
   * - whole cluster
     - 91,211,503

The modulus tables of ``u_tcu`` hold 64 entries at the full size and become
register-file macros, which count as one cell each, so the unit is smaller
than at the reduced size.

``make synth`` then timed the modules bottom-up, six at a time, until it
was stopped. The per-module reports below come from that run
(``model/<module>.rpt`` and ``.paths``). The model of the scratchpad
(``dbf_spm_p0``, 133,947 port bits) was still being extracted when the run
was stopped, and the command processor, key-expansion unit and top level
had not been reached, so the paths between units were not timed and ``make synth``
printed no summary. The models of the two NTT rotators, which have no
registers, had grown to 3.4 and 4.1 GB in five to seven minutes when they
were stopped, before such modules were linked into their parents' runs.

.. list-table::
   :header-rows: 1

   * - Level
     - Worst slack
     - Module and path
   * - 0 (leaf modules)
     - 998.7 ps
     - ``dbf_barrett_mul_add``, ``ab_high_reg`` to ``t1_reg``
   * - 1
     - -2,029.1 ps
     - ``dbf_aut_p0``, tag register to the inputs of all 256 lanes
   * - 2
     - -674,919.3 ps
     - ``dbf_spm_p0``, read row register to the forwarded read data, through
       the address pins of every bank's register-file macros
   * - 3
     - -28,815.7 ps
     - ``dbf_ntt_p0``, valid of the input join FIFO to the read address of
       the 256 frame banks
   * - 4
     - 1,345.8 ps
     - ``dbf_msa_p0``, feed identifier to the entry flags
   * - 5 (``dbf_cluster``)
     - not timed
     -

Every negative slack but one is set by a single cell that drives a net from
a unit into all its lanes, banks or macro tiles without buffers, taking
3.1 ns (array time counter), 3.6 ns (automorphism tags), 5.1 ns
(power-of-two result queue ready), 10.1 ns (element-wise operands), 18.3 ns
(NTT frame address) and 526 ns (scratchpad read row, which reaches every
one of the 65,536 macros). These nets need the buffer trees that a fan-out
limit or placement would build, and the figures say nothing about logic
depth until then. The one path limited by logic is in the issue stage of
the command processor (``dbf_cp_issue_p0``, -165.9 ps), from the head of
one unit's queue through the partner slot and partner unit lookups of the
64-entry window, the pair compare and the round-robin select, to the pop of
another unit's queue. These figures predate the registered queue heads of
the issue stage, which ``make synth-cp_issue`` and ``make synth-cp`` time
(see "Command processor" above), and the bottom-up run has not been repeated
since.
