Synthesis and timing
====================

The cluster is synthesized for ASAP7 one module at a time and timed with
OpenSTA at the slow corner (RVT cells, SS libraries) against one 2,500 ps
clock. Every module netlist then gets the buffer trees that placement would
build for its high-fanout nets. The reduced size is linked whole and timed in
one run. The full size is too large for one timing run and is timed
bottom-up, with every module timed once and replaced in its parent by a
timing model extracted from its own run, or linked into its parent where a
model cannot be extracted.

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
     - 145
     - 14 s
   * - full
     - 233
     - 13 min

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

Fan-out buffering
-----------------

``abc`` buffers the nets of the logic it maps, but a net that runs from a
flip-flop or an input port straight to child instances, macro pins or other
flip-flops never passes through it. Such a net reaches every lane, bank or
macro tile of a unit from one driver. Before any timing run,
``syn/buffer_fanout.tcl`` gives every module netlist the buffer trees that
placement would build. It reads the module into OpenSTA with each child as
an empty module of the child's own ports. A net with more than
``SYN_MAX_FANOUT`` loads (16 unless given) or more than ``SYN_MAX_LOAD_CAP``
of pin capacitance (16 fF unless given) is split into groups within both
limits, each driven by a ``BUFx4_ASAP7_75t_R``, and the buffers are grouped
again, level by level, until the original driver is within both limits.
The capacitance limit matters for macros, whose pins load 5 fF each, so a
bank address that reaches six register-file macros is split although it has
only six loads. A child input pin counts as one load of 1 fF, because the
net behind it gets its own tree in the child's netlist. An output port stays
on the driving net. The buffered netlists are written to ``buf/`` in the
build folder, and every timing target of the split reads them.

Clock nets and the nets of tie cells are left as they are, because the
clock is ideal and layout places one tie cell per group of loads anyway. A
net counts as a clock net when one of its loads is a clock pin (``clk``,
``clk_in``, ``CLK``, ``rclk`` or ``wclk``). Reset nets get trees like any
other net, because every reset behind the reset synchronizer is synchronous
and is timed as data (see "Exceptions").

The trees stand in for placement and are not a placed design. Loads are
grouped in the order of their names, which keeps the bits and lanes of one
register together but knows nothing of distance. No wire load is modeled,
no driver is resized and every buffer has the same size, so a tree adds the
delay of its buffer stages and pin loads alone. The load behind a child pin
is not known when its parent is buffered, so a parent net into many wide
child inputs can still be slow. The buffered netlists of two modules, the
element-wise unit at the reduced size and a full-size NTT frame bank
(``dbf_ram_1r1w_p7``, split for capacitance), were compared with their
unbuffered netlists by Yosys ``equiv_simple`` outside the make targets, and
every output and register input was proved equal.

Register fan-out check
----------------------

Before it builds any tree, ``syn/buffer_fanout.tcl`` counts the loads of
every net that a flip-flop of the module drives and writes the largest to
``buf/<module>.fanout`` in the build folder. Loads are counted through the
buffers and inverters that synthesis placed after the flip-flop (an ASAP7
flip-flop has an inverted output), a child or macro input counts as one
load and an output port as one. An output of a child ``dbf_copy_reg``
counts as a register of the parent, because each copy block is a module of
its own in the split. Nets whose names contain ``rst`` or
``reset`` are counted apart, because a reset reaches every controlled
register of its domain from a copy in the reset synchronizer, so
its timing is checked through its buffer trees rather than against the goal
below. ``syn/fanout_summary.tcl`` then reads the file of every module of the
split, writes all of them, largest first, to ``fanout.rpt``, and prints
one line per module, largest first, then the number of modules above 64
and the largest over all::

    FIGURE register fan-out of <module> before buffering (loads): measured <n> (<net>), target 64
    FIGURE largest register fan-out before buffering (loads): measured <n> (<module> <net>), target 64

A module without its file or with a line that does not parse fails the
target. ``make synth-cluster-reduced``
and ``make synth`` run the summary after the buffering step, and ``make
synth-spm``, ``make synth-ntt`` and ``make synth-ntt_frames`` print the same
line for their one module through ``syn/report_fanout.tcl``, which fails if
the line is missing. The goal of 64 loads is a figure of the check, not a
limit that stops the flow. The summary was run on the buffered netlists of
the reduced frames module and its copy and RAM children only (largest 27
loads), and it failed as intended with one module's file removed and with
one line made unreadable. The line per module was added later and has been
run only on two hand-written module files, where it printed both lines and
again failed on a missing and on an unreadable file. Neither ``make synth``
nor ``make synth-cluster-reduced`` has been run with the summary. The command processor split
of ``make synth-cp`` cannot be buffered, because it writes an empty stub for
the clock-gate wrapper, which the buffering step cannot read.

Timing
------

At the reduced size, ``syn/report_units.tcl`` links every buffered module
netlist under ``dbf_cluster`` and times the whole design with the port
constraints of ``syn/constraint.sdc``. Every register-to-register path is
timed, including those between units. ``make synth-unit-reduced
SYN_UNIT=<module>`` synthesizes and buffers the modules of one unit's
subtree, links them alone and times them with the same port constraints as
a block target, which needs a fraction of the memory of the whole run but
does not time the paths between units.

At the full size, ``syn/time_block.tcl`` times one module at a time, children
first. A module below the top gets a clock on ``clk`` and no port delays, so
only paths that start and end at its own registers, or at registers inside
the models of its children, are timed in its run. The run then writes a
Liberty model of the module (``write_timing_model``) with its port-to-register,
register-to-port and port-to-port arcs, which the parent reads in place of
the module's netlist. The top level is timed with the port constraints of
``syn/constraint.sdc`` and writes no model.

``write_timing_model`` times each input bit of a module separately against
every endpoint of the module, so its run time grows with the number of input
bits times the size of the module. Two kinds of module therefore get no model
and are linked into their parent's run as netlists, together with the models
below them:

- a module without registers of its own, which has no path to time alone
  and would get an arc from nearly every input to every output;
- a module of more than ``SYN_MODEL_MAX_PORT_BITS`` port bits (32,768 unless
  given). At the full size these are the scratchpad (133,947 port bits) and
  the NTT, element-wise and power-of-two units (about 33,500 each). Each is
  still timed alone first, so its own run reports its internal paths.

Every register-to-register path is therefore timed in the run of the lowest
modeled module (or the top level) whose netlist, linked netlists and child
models hold both of its ends. A path with both ends inside one module or its
linked children is timed against cells alone. A path that crosses into a
modeled child is timed against the model of the far side. A model gives each
input its pin load and a scalar setup time, and each output a delay from the
clock, all found with an ideal transition at the module's inputs. The delay
of the driving cell in the parent is therefore exact, but the slower
transition that the driver gives to the cells behind the pin is not seen,
so such a path is timed slightly optimistically. After fan-out buffering a
model input drives at most 16 loads or 16 fF, which bounds the error. The
linked reduced-size run has no such error. A path inside a module that is
linked for its port count is timed twice, in the module's own run and in
its parent's.

``make synth-unit-full SYN_UNIT="<module> ..."`` synthesizes and times the
full-size subtrees of the given modules bottom-up, up to and including their
own runs, and prints the summary of each. It serves for units that a
whole ``make synth`` cannot reach in the time at hand.

Exceptions
----------

No path is excluded from timing, and no script or constraint file sets a
false path, multicycle path or disabled arc.

Every reset inside the cluster is synchronous, so each reset net is an
ordinary data input of the registers it clears and is timed as such, through
the buffer trees of every module it crosses. Every reset comes from a flop
of the reset synchronizer, whose second stage is repeated once for each block
that takes a reset (25 copies). A copy of the compute-domain or retained
reset also loads the next state of the power manager's soft and power-up
reset registers, so it changes in the same cycles as those registers. Each
block's reset therefore starts at a flop of its own and crosses the module
ports into that block's buffer tree alone. The copies clear the always-on
slice and the compute domain, gate the handshakes at the cluster ports, and
act as data in the clock-gate ready logic, in the exchange forwarder's local
side, in the port shims, where they reach ``rready`` and ``bready`` at the
ports, and in the scratchpad's write arbitration, which masks grants during
reset. Every change of a reset
that follows a clock edge is timed from the copy that drives it, and the
next-state terms into the copies are timed from the power manager's
registers, which covers the release of every reset and the assertion of the
compute-domain reset by SOFT_RESET and at power-up.

The cluster reset input ``rst`` is asynchronous. Its only loads are the
asynchronous set pins of the first stage and the copies of the reset
synchronizer, and their recovery and removal checks are timed against the
input budgets of the port constraints like any input, which asks more than
the synchronizer needs. OpenSTA does not time through an asynchronous set
arc, so the immediate assertion of the copies, which is asynchronous by
design, is not a timed path.

The timing scripts of the targets above also report the worst path that
starts at the reset input or passes a reset pin of a child instance (``rst``,
``rst_in``, ``rst_out``, ``compute_rst`` or ``retained_rst``, or a bit of one
of them), as one line that the targets print::

    reset paths: worst slack <slack> ps from <startpoint> to <endpoint>

The bottom-up runs of the full size write the line to ``model/<module>.rpt``.
In a module below the top the ports have no delays, so the line covers only
the resets that the module drives from its own registers.

Limits
------

Timing is done without placement, wires or clock tree. The clock is ideal,
a net has only its pin loads, and high-fanout nets have the buffer trees of
the fan-out buffering above in place of those of placement. The timing model
of a module is written without its clock tree arcs, which would otherwise
carry the delay of an unbuffered gated clock net inside the module (3.75 ns
in each NTT butterfly) onto the capture side of its parent's paths while the
launching registers stay on the ideal clock.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Size
     - Result
   * - ``make synth-cluster-reduced``
     - reduced
     - the register fan-out summary, then leaf cells per top-level instance,
       the ten worst endpoints and the worst path in full
   * - ``make synth-unit-reduced SYN_UNIT=<module>``
     - reduced, one unit
     - the worst path of the unit, its worst slack and total negative slack
   * - ``make synth``
     - full
     - the register fan-out summary, and leaf cells per top-level instance
       once every module is synthesized,
       then the ten worst paths over all modules, each with its module and
       the number of instances of that module, and the worst slack of every
       level of the bottom-up order (leaf modules at level 0, ``dbf_cluster``
       at the highest)
   * - ``make synth-unit-full SYN_UNIT="<module> ..."``
     - full, the subtrees of the given modules
     - leaf cells of each module with its subtree, the ten worst paths of
       the subtree and the worst slack of every level in it
   * - ``make synth-msa_array``
     - full array core (16 x 128)
     - cells and worst slack of the PE, the edge reducer and the core, and
       the 20 nets of the core with the most loads
   * - ``make synth-spm``, ``make synth-ntt``, ``make synth-ntt_frames``
     - full, one module
     - cells of the module and its 20 nets with the most loads, without
       timing, and the register fan-out line
   * - ``make synth-ewu_fanout``, ``make synth-p2u_fanout``,
       ``make synth-aut_fanout``
     - full unit (256 lanes)
     - cells of the unit without its lanes, the 20 nets with the most loads,
       and the largest number of lane inputs on one net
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
unit, ``model/<module>.rpt`` per module for the full run, and
``buf/<module>.log`` with the buffers added to each module).

Reports of ``make synth-msa_array``, ``make synth-cp_issue`` and ``make
synth-cp`` are written under ``build/syn/msa_array``, ``build/syn/cp_issue``
and ``build/syn/cp``, those of ``make synth-<unit>_fanout`` under
``build/syn/fanout_<unit>``, and those of ``make synth-spm``, ``make
synth-ntt`` and ``make synth-ntt_frames`` under ``build/syn/spm``,
``build/syn/ntt`` and ``build/syn/ntt_frames``.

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
with no negative slack. Before the window's leave choice was split over two
cycles (doc/cp.rst, "Finish and leave"), its worst path lay there: the
choice read each slot's partner field, the partner's finished bit and the
leave round robin, and reached the leave pointer with 30.3 ps to spare. A
first split, which still masked the leaving slot in the choice, missed by
147.0 ps, on a path from ``leave_valid_reg`` through the leave mask, which
has no buffer tree in this run, and a priority chain of about 60 gates. The
present choice reads registered ready bits, forms its pick in one-hot form
and encodes it with OR trees, and the least margin between registers is now
438.8 ps, into the storage of a unit queue. The run took 31 minutes on the
shared machine, most of it in the window's synthesis.

.. list-table:: ``make synth-cp``
   :header-rows: 1

   * - Path
     - Worst slack
     - Start and end
   * - register to register
     - 421.0 ps
     - window register to the storage of a unit queue
   * - input to register
     - 243.5 ps
     - ``cfg_ring_size`` to the fetch stage's total of reserved slots
   * - register to output
     - 1,058.4 ps
     - done arbiter pointer to ``s_done_ready``
   * - input to output
     - 774.6 ps
     - ``s_done_valid`` to ``s_done_ready``
   * - into the issue stage's registers
     - 421.0 ps
     - window register to the storage of a unit queue
   * - out of the issue stage's registers
     - 945.9 ps
     - read ranges of I2 to the window's ready bits
   * - reset
     - 993.8 ps
     - ``rst`` to the fetch stage's sequence number

The issue stage's own choice does not set the least margin of the issue
stage in the linked run. The worst path into its registers is the window's
push decision, which settles after the leave stage's status and
cancellation checks and then enables the write of a unit queue's storage.
That decision fed the same write enables before the queue heads were
registered.

The figures above come from a run on the tree with the reset timed and
the poison check over five ranges a half. It took 13 minutes at a peak of
2.4 GB. The run before the five-range check and with the reset input a
false path gave 438.8 ps between registers and 370.0 ps from an input, on
492,172 cells.

.. list-table::
   :header-rows: 1

   * - Instance
     - Leaf cells
   * - ``u_issue``
     - 276,611
   * - ``u_window``
     - 187,809
   * - ``u_fetch``
     - 58,688
   * - ``u_poison``
     - 51,624
   * - ``u_decode``
     - 20,083
   * - ``u_cpl``
     - 10,364
   * - ``u_pair``
     - 5,789
   * - top level
     - 18
   * - whole command processor
     - 610,986

Scratchpad and NTT fan-out
--------------------------

``make synth-spm``, ``make synth-ntt`` and ``make synth-ntt_frames`` count
the loads of the control nets of three full-size modules without the
cluster split and without timing. ``syn/flatten_block.tcl`` reads the
unit's file lists, keeps the named leaves as black boxes and flattens
everything else into the module, which ``syn/synth_module.tcl`` then
synthesizes. ``syn/report_fanout.tcl`` counts the cell inputs of every net
through the buffers that synthesis inserted, as for the array core, and
counts each input port of a black-box leaf as one load. It takes the
leaves' input ports from a list that the flattening step writes, because
the netlist gives their pins no direction.

.. list-table::
   :header-rows: 1

   * - Target
     - Module
     - Black-box leaves
   * - ``make synth-spm``
     - ``dbf_spm``
     - RAM wrapper, the four network halves, both arbiters, sleep controller
   * - ``make synth-ntt``
     - ``dbf_ntt``
     - tables, scheduler, layers, frames, input and output order, join and
       result queues, skid buffer
   * - ``make synth-ntt_frames``
     - ``dbf_ntt_frames``
     - none, the RAM wrappers are flattened and their macros are cells

The first figures of each row below come from the same target run on the
tree before the copies described in doc/spm.rst and doc/ntt.rst were added.
For ``make synth-spm`` that tree already held the read row and enable copies,
and the figures after are those of the registered write grants, sleep inputs,
network maps and switch settings.

.. list-table::
   :header-rows: 1

   * - Target
     - Cells before
     - Largest register net before
     - Cells after
     - Largest register net after
     - Largest net after
   * - ``make synth-spm``
     - 290,623
     - 33 (``forward_hit_reg[0]``)
     - 317,261
     - 64 (a group copy of a write mode)
     - 94 (a bit of the write map in the grant cycle)
   * - ``make synth-ntt``
     - 140,683
     - 8,196 (``tag_reg[89][3]``, the pass flag at the output)
     - 140,512
     - 36 (a lane copy of the output pass flag)
     - 29,613 (``advance``)
   * - ``make synth-ntt_frames``
     - 52,748
     - 6 (a tile register of a RAM wrapper)
     - 101,884
     - 37 (a group copy of the beat index)
     - 1,927 (the inverted ``advance`` port)

Before the change the frame banks had no register of their own on the
address path. Their row address came from the tag register through the
``advance`` select in ``dbf_ntt``, and inside the frames one address bit
reached 768 macro pins and the read enable port 1,704 cell inputs. After
it, every net driven by a register in the two NTT modules has at most 37
loads. The large net that remains there is ``advance`` of the NTT pipe, a
combinational net of the cycle in which it is decided, which enables every
stage register. In ``dbf_ntt`` the largest ``advance`` net grew from 21,207
to 29,613 gate inputs, because the layer input and output registers now load
on ``advance`` alone instead of on ``advance`` and a stage valid, whose own
net reached 8,193 inputs. doc/known_issues.rst lists it.

In ``dbf_spm`` the write grant reached the merge and load enables of every
lane it could claim, 10,183 gate inputs for one grant bit. Registered and
copied per group of 32 lanes, the grants and every other control net of the
module stay under 100 loads. The largest is the write map of the grant
cycle, which is selected by the grant and sets the first write stages. The
first write settings are now summed for every client before the grant and
picked by it, and this target has not been run on that tree. The
flip-flops grew from 74,265 to 133,470, mostly the write fields of the eight
clients, which are now registered in every cycle, and the other cells fell
from 216,358 to 183,791. The network halves, the arbiters, the sleep controller and the
RAM wrappers stay black boxes here, so each setting register counts one load
for the switch it drives, and the nets inside the sleep controller and a RAM
wrapper are not counted.

The NTT stall is now decided two cycles ahead and reaches the stage
registers through root and leaf copies (doc/ntt.rst), the frames read and
write only as their beat moves, and the butterflies and twiddle multipliers
run on their own clock gates. The same two targets, run on that tree with
the RAM enables of the unit gated by ``rst`` (doc/ntt.rst, "Resets"), give
the figures below. The register line counts through buffers and inverters,
the other columns through buffers alone. Each run took about three minutes
and at most 1.2 GB.

.. list-table::
   :header-rows: 1

   * - Target
     - Cells
     - Largest net
     - Register fan-out line
   * - ``make synth-ntt``
     - 149,601
     - 64 (a lane copy of ``advance`` for the output register)
     - 64 (a lane copy of ``advance`` for the layer input register)
   * - ``make synth-ntt_frames``
     - 76,101
     - 163 (a decode of the read size into the span bits of the 32 group
       copies of the read address)
     - 38 (a bit of a group copy of the read address)

Before ``keep`` was placed on the processes of ``dbf_copy_reg``, Yosys
merged equal copies into one flip-flop, and the first run of ``make
synth-ntt_frames`` on this tree found a frame address copy with 434 loads.
Each lane copy in ``dbf_ntt`` enables 32 bits, and each enabled bit becomes
two gates, so the copies reach the goal of 64 exactly. The nets inside the
butterflies and multipliers are not measured by these targets, because the
layers are black boxes in ``make synth-ntt``.

Lane fan-out
------------

``make synth-ewu_fanout``, ``make synth-p2u_fanout`` and
``make synth-aut_fanout`` build the element-wise, power-of-two and
automorphism units at full size without the cluster split. Yosys flattens the
unit with its reader, queues and set-up engine and keeps the lane module as a
black box, and ``syn/synth_module.tcl`` synthesizes the result as one
module. ``syn/report_fanout.tcl`` then links the netlist with an empty lane
module, so that every lane input counts as one load, and counts the loads of
every net through the buffers that synthesis inserted. It also counts the
lane inputs alone on every net. The units are not timed in these runs,
because the lanes have no timing model there.

In the three units every control that reaches the lanes comes from
registered copies that serve at most 32 lanes (doc/ewu.rst, doc/p2u.rst,
doc/aut.rst). The figures before that
change come from the same targets run on the tree before it. The reduced
unit runs and the full-size bottom-up run under Results were made before the
change and have not been repeated.

.. list-table:: Lane fan-out at full size
   :header-rows: 1

   * - Target
     - Cells without lanes, before and after
     - Most lane inputs on one net, before
     - Most lane inputs on one net, after
   * - ``make synth-ewu_fanout``
     - 571,608 and 627,386
     - 512 (``fire_offset_high``, which also forms ``drop_half``), and 256 on
       a register (``product_mu_reg``)
     - 32 (a constant copy)
   * - ``make synth-p2u_fanout``
     - 613,773 and 664,758
     - 512 on a register (``beat_full_reg``, which synthesis merged with
       bits of ``beat_half_reg``)
     - 32 (a constant copy)
   * - ``make synth-aut_fanout``
     - 462,527 and 469,657
     - 256 (``q`` selected by the response tag), and 257 loads on the port
       ``s_rd_rsp_valid``
     - 32 (an enable copy)

The Yosys runs took 7 to 15 minutes with a peak of 1.4 to 2.1 GB, and the
fan-out reports 10 to 20 minutes, on the shared machine. The added cells
are the copies, the operand word registers of the element-wise and
power-of-two lanes and the third row of their result queues. After the
change the largest net without counting through buffers has 33 loads in the
element-wise unit (a modulus copy, which also feeds its own hold
multiplexer) and 32 in the other two, against 512, 513 and 257 before.

The largest register fan-out of every run, before and after, is inside a
queue between the scratchpad and the lanes: 40,991 loads in the
element-wise unit, 41,041 in the power-of-two unit and 41,091 in the
automorphism unit, which by their counts are a read pointer bit of the 10-row
operand queues and of the 11-row write queue, whose rows are about 8,200 bits
wide. The write enables of these queues reach about 8,200 loads, and in the
power-of-two unit the port ``s_rd_rsp_valid`` enables its operand queue
directly (8,209 loads).

The queues have since been moved into ``dbf_ram_fifo``, whose rows are held
behind the RAM wrapper and are built from register-file macros in these
runs, and the lane copies into ``dbf_copy_reg``. The three targets were run
again on that tree. Each Yosys run then took about one minute.

.. list-table:: Lane fan-out at full size, queues behind the RAM wrapper
   :header-rows: 1

   * - Target
     - Cells without lanes
     - Most lane inputs on one net
     - Largest register fan-out
   * - ``make synth-ewu_fanout``
     - 112,867
     - 32 (a constant copy)
     - 16,387 (``skid_valid_reg`` of the chain skid buffer)
   * - ``make synth-p2u_fanout``
     - 162,962
     - 32 (a constant copy)
     - 16,387 (``skid_valid_reg`` of the chain skid buffer)
   * - ``make synth-aut_fanout``
     - 23,439
     - 32 (an enable copy)
     - 249 (a register whose name synthesis dropped)

Without counting through buffers no queue register drives more than 136
loads, a read or write address bit that reaches the 129 macros of a queue
row. The largest nets are now in the chain skid buffer (``dbf_skid``) of the
element-wise and power-of-two units, whose ``skid_valid_reg`` selects and
enables both 8,193-bit entries, and in the power-of-two unit the port
``s_rd_rsp_valid`` still selects the operand queue input on every data bit
(8,210 loads). These nets are left to the buffering of synthesis and
placement (doc/known_issues.rst).

Both units now send chained rows through ``dbf_wide_skid``, whose data
registers load and select in 32-bit groups on their own copies of the two
valid flags. The power-of-two operand queue selects read data on copies of
the early response flag of ``dbf_row_reader``, one per 64 data bits. The two
targets were run again after this change.

.. list-table:: Fan-out with the wide chain skid buffers
   :header-rows: 1

   * - Target
     - Cells without lanes
     - Largest register fan-out
     - Largest net
   * - ``make synth-ewu_fanout``
     - 113,373
     - 610 (a register whose name synthesis dropped)
     - 775 (a gate whose name synthesis dropped)
   * - ``make synth-p2u_fanout``
     - 163,078
     - 500 (``stage_tag_reg[8][11]``)
     - 1,216 (a gate whose name synthesis dropped)

The loads of the copy registers were counted on the same netlists in
OpenSTA, through the buffers of synthesis, with the load count of
``syn/report_fanout.tcl`` applied to the nets of the copies. No flag copy of
either skid buffer drives more than 67 loads, and no copy of the operand
select more than 65. A flag copy reaches each bit of its group twice, because
synthesis folds the load enable into the logic of every bit, which is why the
groups are 32 bits wide. In earlier runs of this change, groups of 64 bits
gave 129 to 131 loads a copy, and separate copies for the select and the
enable, or ``keep`` on the enable nets, did not lower that.

The largest register nets now select entries of the instruction table, by
the instruction number of the row that fires or of a lane stage, and they
moved between 338 and 500 loads in the power-of-two unit over these runs.
By its count, the largest net of the element-wise unit is the input valid of
the skid buffer, which reaches three gates in each of its 257 groups. Without
counting through buffers the largest net has 258 loads in both units.

A first run of ``make synth-aut_fanout`` on that tree found every lane copy
merged back into one register of 256 lane inputs, because the library copy
marked only its register net ``keep``. ``dbf_copy_reg`` now marks its
processes ``keep`` as well, and the figures above come from the run after
that change.

Results
-------

The figures below come from one run of each target on a shared machine of
eight cores, which other builds kept at a load of 15 to 30 throughout, with
every synthesis job at a lower scheduling priority. Run times are therefore
several times those of an idle machine.

Reset paths
~~~~~~~~~~~

The targets below were run after the reset nets became timed paths, on a
machine that other builds kept at a load of 15 to 50. Every other figure of
this chapter was measured while the reset nets were a false path.

.. list-table::
   :header-rows: 1

   * - Target
     - Worst slack
     - Worst reset path
   * - ``make synth-unit-reduced SYN_UNIT=dbf_cluster_aon_p0``
     - 737.1 ps, ``clk`` through the cluster clock gate to ``clk_compute``
     - 1,485.6 ps, from the cluster reset copy of the port handshakes to
       ``m0_axi_rready``
   * - ``make synth-unit-reduced SYN_UNIT=dbf_pmr_p0``
     - 1,280.1 ps, from ``pwr_down_ack`` to ``retained_hold_next``
     - 1,313.2 ps, from ``rst`` to ``compute_hold_next``
   * - ``make synth-unit-reduced SYN_UNIT=dbf_cp_p0``
     - 330.3 ps, from ``cfg_ring_size`` to the fetch stage's total of
       reserved slots
     - 1,294.5 ps, from ``rst`` to ``s_done_ready``
   * - ``make synth-unit-reduced SYN_UNIT=dbf_tcu_p0``
     - 1,261.3 ps, in the constant engine's multiplier
     - 1,400.2 ps, from ``rst`` to ``s_mod_ready``
   * - ``make synth-unit-reduced SYN_UNIT=dbf_xch_p0``
     - 1,221.1 ps, from ``s_issue_instr`` to ``recv_number_step``
     - 1,452.6 ps, from ``rst`` to ``s_local_tready``
   * - ``make synth-unit-reduced SYN_UNIT=dbf_aut_p0``
     - 1,341.4 ps, from a read response input to a lane result register
     - 1,700.3 ps, from ``rst`` to the read enable of a write queue macro
   * - ``make synth-unit-reduced SYN_UNIT=dbf_spm_p0``
     - 473.9 ps, from ``s_wr_req_mask`` to ``s_wr_req_ready``
     - 576.1 ps, from ``rst`` to ``s_wr_req_ready``
   * - ``make synth-unit-reduced SYN_UNIT=dbf_mem_p0``
     - 1,088.3 ps, from the store path's head to a load entry's status
     - 1,095.3 ps, from ``rst`` to the same load entry's status
   * - ``make synth-unit-reduced SYN_UNIT=dbf_mem_ctrl_p0``
     - 1,059.2 ps, from the store stream's head to a load entry's status, with the slot table of the reduced split (16 slots)
     - 1,061.0 ps, from ``rst`` to a load entry's status
   * - ``make synth-unit-reduced SYN_UNIT=dbf_kxu_p0``
     - 1,027.3 ps, through the four rounds of a Keccak stage
     - 1,815.2 ps, from ``rst`` to a pair-complete flag
   * - ``make synth-unit-reduced SYN_UNIT=dbf_ewu_p0``
     - 963.5 ps, inside a lane's product
     - 1,587.9 ps, from ``rst`` to the result queue
   * - ``make synth-unit-reduced SYN_UNIT=dbf_p2u_p0``
     - 825.5 ps, from the setup stage's round register to its Montgomery
       multiplier
     - 1,587.9 ps, from ``rst`` to the result queue
   * - ``make synth-unit-reduced SYN_UNIT=dbf_msa_p0``
     - 1,005.0 ps, from a column chain register to an edge reducer
     - 1,741.4 ps, from ``rst`` to a stream load register of the array
   * - ``make synth-unit-reduced SYN_UNIT=dbf_ntt_p0``
     - 708.8 ps, from the twiddle tables' state to their multiplier
     - 1,431.6 ps, from ``rst`` to a word of the twiddle tables
   * - ``make synth-unit-reduced SYN_UNIT=dbf_stream_switch_p0``
     - 1,266.9 ps, from ``chain_route_producer`` to ``route_overflow``
     - 1,834.4 ps, from ``rst`` to a route queue count
   * - ``make synth-unit-reduced SYN_UNIT=dbf_cp_decode_p0``
     - 747.3 ps, from ``in_instr`` (the K field) into the bound multiplier,
       5,985 cells
     - 1,927.7 ps, from ``rst`` to a stage valid
   * - ``make synth-unit-full SYN_UNIT=dbf_cluster_aon_p0`` (full size,
       bottom-up)
     - 1,469.3 ps in the always-on slice, 1,690.6 ps in the power manager,
       1,702.6 ps in a port shim, 1,784.7 ps in the forwarder and 2,361.3 ps
       in the reset synchronizer
     - 1,469.3 ps, from the synchronizer output through the power manager to
       the compute-domain reset of a port shim, and 2,161.9 ps in the power
       manager, from its power controller's compute-domain reset to the
       clock-gate block
   * - ``make synth-cp_issue`` (full size)
     - 444.9 ps through the port budgets, 1,254.1 ps between registers,
       178,866 cells, as before
     - 1,349.9 ps, from ``rst`` to ``s_done_ready``
   * - ``make synth-msa_seq`` (full size)
     - 1,338.4 ps, 117,167 cells
     - 1,697.4 ps, from ``rst`` to a step copy
   * - ``make synth-kxu_sampler`` (256 lanes)
     - 1,095.7 ps, 225,855 cells, as before
     - 1,904.8 ps, from ``rst`` to a stage valid
   * - ``make synth-xch`` (full size)
     - 1,247.2 ps, 123,997 cells
     - 1,280.9 ps, from ``rst`` to ``s_local_tready``
   * - ``make synth-msa_pe``
     - 1,057.0 ps, 9,278 cells
     - 1,889.4 ps, from ``rst`` to a stage valid
   * - ``make synth-msa_reducer``
     - 686.6 ps, 21,044 cells
     - 1,897.0 ps, from ``rst`` to a stage valid
   * - ``make synth-msa_seq_reduced``
     - 1,328.7 ps, 10,247 cells
     - 1,738.2 ps, from ``rst`` to a step copy
   * - ``make synth-aut``
     - 1,126.3 ps, 9,523 cells, from a read response input to a lane
       result register
     - 1,447.1 ps, from ``rst`` to the write queue's count

The worst path of the scratchpad and its worst reset path both run from an
input to an output and so carry both 500 ps port budgets. Every unit of the
reduced compute domain has been run alone. A unit run takes its ``rst`` input
at the 500 ps budget of the port constraints, so it times the reset tree
inside the unit from that budget, and the always-on slice's run times the
same resets out to its ports.

The always-on slice and the power manager rows were measured with every
block on a reset copy of its own, the slice's row also with the clock gates
of its register slices. In the slice's run before those gates every copy
output had at least 1,432.8 ps of slack, the copies into the compute domain 1,882.5 ps
to the output ports, the copy of the clock-gate block 2,184.1 ps and that of
the forwarder's local side 1,616.4 ps, and the worst path into a copy, from
``pwr_down_ack`` through the power controller's next state, 1,695.2 ps. These
per-copy figures come from an OpenSTA query on the netlists of that run, not
from a make target. The other rows were measured before the copies, while
the compute-domain reset left the power manager as one gate, and their runs
do not depend on it because each unit takes its reset at the port budget.

``make synth-cluster-reduced`` was run twice with the reset timed. Before
the copies it missed 2.5 ns by 959.4 ps (total negative slack
-12,188,366 ps, 5,476,184 cells). Its worst path ran from the synchronizer
through the gate that formed the compute-domain reset, which drove the first
buffer level of about twenty units (1,292.8 ps in that gate), into the
scratchpad's write arbitration, which masks its grants with the reset, and
on into a row register of the key-expansion unit. With every block on a
copy of its own, the whole reduced cluster meets 2.5 ns by 707.3 ps with no
negative slack (5,476,305 cells). Its worst path runs from a ring TAIL
register of the power manager through the fetch stage's sum of reserved
slots, and its worst reset path, from copy 13 of the synchronizer to a load
entry's status in the memory unit, has 998.1 ps of slack. A second run,
with the clock gates of the always-on slice's register slices added, gave
the same worst paths and slacks. Each run took 10 to 11 minutes at a peak
of 17.6 GB. The full-size ``make synth`` with the reset timed is in "Full
size with the reset copies".

The blocks of ``make synth-mont``, ``make synth-butterfly``, ``make
synth-barrett``, ``make synth-ewu_lane``, ``make synth-keccak_round`` and
``make synth-p2u_lane`` have no reset input, so nothing that they time
changed, and they were not run again. In the bottom-up runs below the top
(``make synth-msa_array`` and the module runs of ``make synth-unit-full``
and ``make synth``) a child's reset pin is driven from a register only in
the always-on slice and in the power manager. Every other module passes its
own ``rst`` port to its children, and that port has no delay in its run, so
by the scripts and the RTL the figures of those runs would not change. This
was reasoned, not run. The full-size runs of the always-on slice and the
power manager, which do change, were run again (table above). ``make
synth-cp`` was not run again for lack of time.

Reduced size
~~~~~~~~~~~~

``make synth-netlists-reduced`` synthesized the 145 modules from an empty
cache in 22 minutes, three at a time, with 62 minutes of job time. Only the
key-expansion sampler passed the 100,000-gate limit. The longest jobs were
the edge reducer (272 s), the exchange sender (234 s) and the Montgomery
multiplier (226 s), and no job used more than 1.3 GB. The figures of this
section were measured before the cluster was split into its two power
domains, when every unit was an instance of ``dbf_cluster`` itself. The
reports now list each unit under ``u_aon`` or ``u_core``, and time the top
level although it holds no cells of its own.

.. list-table::
   :header-rows: 1

   * - Unit
     - Leaf cells
   * - ``u_ntt``
     - 1,663,085
   * - ``u_msa``
     - 1,378,833
   * - ``u_p2u``
     - 1,210,433
   * - ``u_ewu``
     - 396,377
   * - ``u_kxu``
     - 347,831
   * - ``u_cp``
     - 253,658
   * - ``u_mem``
     - 148,347
   * - ``u_tcu``
     - 58,591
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
     - 5,652,512

``make synth-cluster-reduced`` was run twice on this tree, first as it
stood before the fan-out buffering was added and then with the buffer trees
of every module, reset nets included, which added 1,884 cells. Each run took
8 minutes in OpenSTA and 18.0 GB at its peak.

.. list-table::
   :header-rows: 1

   * - Run
     - Worst slack
     - Total negative slack
     - Worst path
   * - without buffer trees
     - -205.0 ps
     - -2,436.5 ps
     - ``u_pmr/u_power/wake_rst_reg`` to ``u_pmr/u_gate/ready_reg[1]``
   * - with buffer trees
     - 171.8 ps
     - 0
     - head of the unit 6 issue queue (``u_cp/u_issue``) to
       ``u_cp/u_window/ready_reg[7]``

The failure of the first run is an unbuffered fan-out, not logic. The
compute-domain reset is the output of one ``OR3x1`` in the power manager's
power controller, which drives the reset pins of every unit in the compute
domain and took 1,790 ps. The path then runs through the clock-gate ready
logic of the power manager, which uses the same reset as data, so the false
path that then lay on ``u_pmr/compute_rst`` did not cover it. Its ten worst endpoints
are all ready and enable registers of that clock-gate block.

With the buffer trees the reduced cluster meets 2,500 ps with no negative
slack, and the power manager path of the first run is no longer among the
ten worst. These ten endpoints are all ready bits of the command window
(171.8 to 270.4 ps), at the end of a logic path of about 50 cells from the
head of an issue queue through the issue stage's select into the window.
The issue stage is also where the full size fails (see below), with a
window of 64 entries instead of 16.

``make synth-unit-reduced`` was first run on the command processor
(``SYN_UNIT=dbf_cp_p0``) after its issue stage got registered queue heads,
and it met 2.5 ns by 281.8 ps with the reset input as a false path. Its run
with the reset timed is listed under "Reset paths". The whole-cluster runs
above were made before the registered queue heads.

Full size
~~~~~~~~~

``make synth`` was run to its end at the full size, with three module jobs
at a time, on the tree before the register copies of the scratchpad, the
queues of the lane units behind the RAM wrapper and the split of the cluster
into its two power domains. It synthesized all 233 modules in about two
hours and then timed the cluster bottom-up in about one hour, three hours in
all on a machine shared with other builds. The whole cluster has 91,305,007
cells, and every level of the hierarchy meets 2,500 ps with no negative
slack.

.. list-table:: ``make synth``, cells per unit
   :header-rows: 1

   * - Unit
     - Cells
   * - ``u_ntt``
     - 34,591,389
   * - ``u_msa``
     - 24,928,865
   * - ``u_p2u``
     - 18,670,078
   * - ``u_ewu``
     - 6,193,723
   * - ``u_spm``
     - 2,803,615
   * - ``u_kxu``
     - 2,089,578
   * - ``u_aut``
     - 577,293
   * - ``u_cp``
     - 491,241
   * - ``u_mem``
     - 398,053
   * - ``u_switch``
     - 386,562
   * - ``u_xch``
     - 116,802
   * - ``u_xch_fwd``
     - 16,364
   * - ``u_shim0``, ``u_shim1``
     - 13,861 each
   * - ``u_tcu``
     - 7,462
   * - ``u_pmr``
     - 6,161
   * - ``u_reset_sync`` and the top level
     - 7 and 92

.. list-table:: ``make synth``, worst slack at each level of the hierarchy
   :header-rows: 1

   * - Level
     - Worst slack
     - Module
   * - 0 (leaves)
     - 998.7 ps
     - ``dbf_barrett_mul_add``
   * - 1
     - 32.2 ps
     - ``dbf_cp_window_p0``
   * - 2
     - 149.0 ps
     - ``dbf_cp_p0``
   * - 3
     - 894.3 ps
     - ``dbf_ntt_p0``
   * - 4
     - 1,345.8 ps
     - ``dbf_msa_p0``
   * - 5 (cluster)
     - 50.4 ps
     - ``dbf_cluster``

The ten worst paths are three in the command window's leave choice, from a
partner field (``partner_reg[63][0]``) to the round-robin pointer and the
leave slot (32.2 to 35.3 ps), and seven between units at the top level, from
the write mode of the automorphism unit's scratchpad request to the bank
claims of the scratchpad's sleep controller (50.4 to 60.0 ps). The second
kind no longer exists in this form, because the sleep controller now
registers every input (see "Scratchpad and NTT fan-out"), and the first is
the leave choice that doc/known_issues.rst lists. Neither has been timed
again on the present tree.

Full size on the split cluster
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``make synth`` was run to its end a second time, two module jobs at a time,
on the tree with the registered scratchpad control, the lane queues behind
the RAM wrapper and the two power domains, but before the scratchpad's tile
groups, the NTT stall decided ahead, the two-cycle leave choice of the
window and the wide chain skid buffers. The module synthesis took 90
minutes and the bottom-up timing 73 minutes, at a peak of 6.0 GB. Its cell
summary first stopped on the top level, which now holds only the two domain
instances and so has no area column in its statistics; the summary script
was corrected and the run resumed from its netlists. The cluster has
89,844,332 cells. It misses 2,500 ps by 37.6 ps, between units in the
compute domain.

.. list-table:: ``make synth`` on the split cluster, worst slack at each level
   :header-rows: 1

   * - Level
     - Worst slack
     - Module
   * - 0 (leaves)
     - 998.7 ps
     - ``dbf_barrett_mul_add``
   * - 1
     - 32.2 ps
     - ``dbf_cp_window_p0``
   * - 2
     - 38.6 ps
     - ``dbf_spm_p0``
   * - 3
     - 885.2 ps
     - ``dbf_ntt_p0``
   * - 4
     - 1,327.1 ps
     - ``dbf_msa_p0``
   * - 5 (compute domain)
     - -37.6 ps
     - ``dbf_cluster_core_p0``
   * - 6 (cluster)
     - 1,262.6 ps
     - ``dbf_cluster``

The ten worst paths all start at one bit of the array's write mask
(``u_msa/m_wr_req_mask[182]``) and end at a setting copy of the first stage
of the scratchpad's high write network (``u_spm/u_wr_high_swap``), from
-37.6 ps to 1.1 ps, eight of them negative. The path runs through the
scratchpad's write arbitration and map select in the cycle the mask
arrives. The units changed since this run, and the path has not been timed
again (doc/known_issues.rst). The scratchpad now sums the settings of its
first write stage for every client before the grant and picks them with an
AND-OR, and its arbiters read ``bank_ready`` from a register (doc/spm.rst,
"Pipelines"), so only the arbitration and the pick remain on this path.
With that change the full-size scratchpad meets 2.5 ns by 985.7 ps in its
own run (``make synth-unit-full SYN_UNIT=dbf_spm_p0``), against 38.6 ps in
this run and 45.4 ps in the last unit run before it, and its worst path now
starts at ``bank_ready`` (doc/spm.rst, "Timing"). The whole-cluster path from
the array's write mask has not been timed again.

Full size with the registered scratchpad settings
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``make synth`` was run to its end a third time, two module jobs at a time,
on the tree with the scratchpad's registered ``bank_ready``, the write
settings picked per client and the memory unit's RAM queues. It took 91
minutes at a peak of 6.0 GB. The cluster has 88,590,481 cells. The compute
domain meets 2,500 ps by 256.5 ps, so the path from the array's write mask
into the write settings no longer fails, and the command window meets it
by 509.0 ps.

The report's worst slack is -2,556.1 ps, in ``dbf_ntt_layer_p1``, from a
twiddle multiplier to the twiddle inputs of the butterflies. The path
itself arrives at 280.0 ps. The butterfly's timing model carries 3,545.5
ps of clock tree delay, which is the unbuffered net of the clock gate
inside each butterfly, and a setup time of 1,230.6 ps. The gated clock was
not treated as ideal when the model was written, which points to an
artifact of the flow before clock tree synthesis rather than a path of the
design. The run below, with the models written without their clock tree
arcs, shows that reading to be right. The largest register fan-out before
buffering is 16,387 loads (``out_row_reg[0]`` of ``dbf_kxu_p0``), against
64 aimed at.

Full size with the slot table
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``make synth`` was run to its end on the RTL of this release, with the
memory unit's 64-slot table of loads and the placement check of decode,
three module jobs at a time from an empty cache. Module synthesis and the
bottom-up timing took 75 minutes together, with at most 6.0 GB resident.
The cluster has 88,775,645 cells and meets 2,500 ps with no negative slack
at any level. The timing models are written without their clock tree arcs.

.. list-table:: ``make synth`` of this release, worst slack at each level
   :header-rows: 1

   * - Level
     - Worst slack
     - Module
   * - 0 (leaves)
     - 998.7 ps
     - ``dbf_barrett_mul_add``
   * - 1
     - 436.0 ps
     - ``dbf_cp_window_p0``
   * - 2
     - 424.7 ps
     - ``dbf_cp_p0``
   * - 3
     - 883.9 ps
     - ``dbf_ntt_p0``
   * - 4
     - 1,344.0 ps
     - ``dbf_msa_p0``
   * - 5 (compute domain)
     - 256.5 ps
     - ``dbf_cluster_core_p0``
   * - 6 (cluster)
     - 884.2 ps
     - ``dbf_cluster``

The worst path is the one of the run below, from the array's write mask
into the key-expansion unit's write ready, and the worst reset path again
has 884.2 ps of slack. Total negative slack is 0 in every report. The
changed blocks meet 2.5 ns with margin:

.. list-table:: Blocks changed since the run below
   :header-rows: 1

   * - Module
     - Cells
     - Worst slack
     - Worst path
   * - ``dbf_mem_pending_p0`` (64-slot table)
     - 58,708
     - 1,311.0 ps
     - instruction fields into the range stages
   * - ``dbf_mem_ctrl_p0``
     - 3,426
     - 1,081.6 ps
     - store table's finished status into the load table's retire mask
   * - ``dbf_cp_decode_p0``
     - 7,365
     - 1,313.3 ps
     - first decode register into the field pipeline

Before buffering, the largest register fan-out in the slot table is 67
loads, on a bit of the held failed-store status.

Full size with the reset copies
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``make synth`` was run to its end a fourth time, three module jobs at a
time, on the tree with a reset copy for every block, the clock gates of the
always-on slice and the reset timed as data. That tree came before the
memory unit's slot table of loads and the power-of-two placement check of
decode. The module synthesis started from an empty cache and, with the
bottom-up timing, took 94 minutes. The cluster has 88,709,124 cells. The
first pass timed the models with their clock tree arcs and reported the
same -2,556.1 ps into the butterflies of ``dbf_ntt_layer_p1``. The bottom-up
timing was then repeated from the same netlists with the arcs stripped (see
"Limits"), in 59 minutes, and the whole cluster meets 2,500 ps with no
negative slack at any level.

.. list-table:: ``make synth`` with the reset copies, worst slack at each level
   :header-rows: 1

   * - Level
     - Worst slack
     - Module
   * - 0 (leaves)
     - 998.7 ps
     - ``dbf_barrett_mul_add``
   * - 1
     - 436.0 ps
     - ``dbf_cp_window_p0``
   * - 2
     - 427.7 ps
     - ``dbf_cp_p0``
   * - 3
     - 883.9 ps
     - ``dbf_ntt_p0``
   * - 4
     - 1,344.0 ps
     - ``dbf_msa_p0``
   * - 5 (compute domain)
     - 256.5 ps
     - ``dbf_cluster_core_p0``
   * - 6 (cluster)
     - 884.2 ps
     - ``dbf_cluster``

The worst path of the cluster runs from the array's write mask
(``u_msa/m_wr_req_mask[182]``) into the key-expansion unit's write ready,
through the scratchpad's write arbitration. ``dbf_ntt_layer_p1`` now meets
2.5 ns by 989.4 ps, from a twiddle multiplier into the butterflies' twiddle
inputs. Total negative slack is 0 in every report. At the top level the
reset is timed from the synchronizer's copies, and its worst path, from
``u_aon/compute_rst[1]`` to ``u_aon/m_local_tready``, has 884.2 ps of
slack. Below the top a module's reset ports have no delay, so its reports
time only the resets that the module drives from its own registers.

Earlier unit runs
^^^^^^^^^^^^^^^^^

Before that run, ``make synth-netlists-full`` and ``make synth`` had not been
run whole, because the module synthesis was estimated at about eight hours
of job time. ``make synth-unit-full`` instead synthesized and timed the units whose
earlier reports were worst, three jobs at a time: the scratchpad, the NTT,
element-wise, automorphism and power-of-two units, the issue stage of the
command processor, and then the memory unit, the exchange unit and
forwarder, the port shims, the modulus table, the power manager, the reset
synchronizer and the stream switch. These are 119 of the 233 modules, 27 of
them taken from the cache of the reduced run, with 168 minutes of job time.
The longest jobs were a row FIFO of the automorphism unit
(``dbf_fifo_p5``, 988 s) and the scratchpad (773 s), and the exchange
sender used the most memory (2.7 GB).

Not synthesized at the full size were the array unit (99 modules), the
command processor apart from its issue stage (the window, fetch, decode,
pairing, poison and completion stages) and the top level. The top level and
the paths between units were therefore not timed at the full size. The
key-expansion unit was synthesized, and its sampler (1,320.4 ps) and Keccak
stage (2,355.1 ps) were timed in their own runs, but its unit run was
stopped twice while the model of the Keccak stage (``dbf_kxu_stage_p0``,
3,207 port bits, with its rounds linked in) was being written, the second
time after 28 minutes.

.. list-table:: ``make synth-unit-full``, units with their subtrees
   :header-rows: 1

   * - Unit
     - Leaf cells
     - Worst slack of the subtree
     - Total negative slack
     - Worst path
     - Earlier run without buffer trees
   * - ``dbf_ntt_p0``
     - 34,544,245
     - 655.5 ps
     - 0
     - twiddle table counter to its multiplier (``dbf_ntt_tables_p0``);
       894.3 ps in the unit's own run, a tag register to layer 3
     - -28,815.7 ps
   * - ``dbf_spm_p0``
     - 2,896,096
     - 658.6 ps
     - 0
     - bank ready of the sleep controller through the write arbiter to a
       bank claim
     - -674,919.3 ps
   * - ``dbf_p2u_p0``
     - 18,603,267
     - 829.3 ps
     - 0
     - round register of the setup stage to its Montgomery multiplier
     - 5.1 ns on one net
   * - ``dbf_ewu_p0``
     - 6,121,700
     - 971.9 ps
     - 0
     - product register of a lane to its multiply-add
     - 10.1 ns on one net
   * - ``dbf_aut_p0``
     - 566,951
     - 1,296.4 ps
     - 0
     - tag register to the inputs of every lane
     - -2,029.1 ps
   * - ``dbf_cp_issue_p0``
     - 176,930
     - -165.9 ps
     - -1,179.5 ps
     - head of the unit 3 issue queue to the pop of the unit 7 queue
     - -165.9 ps

.. list-table:: ``make synth-unit-full``, the smaller units
   :header-rows: 1

   * - Unit
     - Worst slack of the subtree
     - Worst path
   * - ``dbf_mem_p0``
     - 1,158.4 ps
     - row compare to the high product register of the controller
       (``dbf_mem_ctrl_p0``)
   * - ``dbf_tcu_p0``
     - 1,275.8 ps
     - Newton phase register of the constant engine to its multiplier
   * - ``dbf_mem_shim``
     - 1,702.6 ps
     - drain register to the beat credit counter
   * - ``dbf_xch_fwd_p0``
     - 1,784.7 ps
     - input skid buffer to the output skid buffer
   * - ``dbf_xch_p0``
     - 1,812.0 ps
     - send-open register to the sender's packet ready
   * - ``dbf_pmr_p0``
     - 1,819.5 ps
     - compute-reset status of the power controller to the completion head
       register
   * - ``dbf_reset_sync``
     - 2,361.3 ps
     - first to second synchronizer stage

The stream switch has no registers of its own, so its netlist is linked
into the top level's run, which was not reached, and only its skid buffers
were timed (2,039.8 ps). None of these units has negative slack.

With the buffer trees in place, every unit above meets 2,500 ps except the
issue stage of the command processor, whose failure is logic. Its worst path
starts at the head entry of one unit's issue queue (``g_unit[3]``), runs
through the partner slot and partner unit lookups of the 64-entry window,
the pair compare and the round-robin select, about 45 cells, and ends at the
pop of another unit's queue (``g_unit[7]``). The issue stage has since been
restructured with registered queue heads, and ``make synth-cp_issue`` and
``make synth-cp`` time it (see "Command processor" above).

The unbuffered fan-outs of the earlier run were all closed by the trees.
The NTT unit first failed by 1,141.6 ps with the count limit alone, from
its input join FIFO into the read address of the frame banks, because a
frame bank's address input drove six register-file macros of 5 fF each with
no buffer. The capacitance limit split those nets, and the unit then met
timing. The largest trees were added to the power-of-two unit (12,001 buffers), the
scratchpad's bank wrapper (4,186 in each of its 256 instances) and the
element-wise unit (3,459).

``write_timing_model`` remains the slowest step. The model of the memory
unit (20,436 port bits) took about 15 minutes and that of a 16,000-bit row
FIFO several minutes, while a module timed without a model takes seconds
to minutes. The whole ``make synth`` is estimated at 8 hours of synthesis
job time, about 3 hours on three jobs, and an hour or more of bottom-up
timing, and it has not been run to its end.

The full-size unit runs and the buffered reduced whole-cluster run were made
on the tree before the scratchpad, NTT, element-wise, power-of-two and
automorphism units were given the register copies described under
"Scratchpad and NTT fan-out" and "Lane fan-out", and have not been repeated
since.

Layout
------

``make pnr`` takes blocks of the reduced cluster through the stock OpenROAD
flow, one at a time, from the same ``syn/config.mk`` and
``syn/constraint.sdc`` as the block synthesis targets. Each block gets the
reduced-size parameters and a floorplan with a core utilization of 40%, or
15% for the blocks whose pins would not fit around a denser core. Every
OpenROAD step runs on two threads (``PNR_CORES``). After routing,
``syn/pnr_corners.tcl`` reads the final database and parasitics with the
slow (WC) and fast (BC) libraries as two corners, counts the signal nets
that have no wire and reports the worst setup and hold slack at each corner.
``scripts/pnr_report.py`` prints one line per block and fails on a missing
report or metric, an unparsed or repeated result line, an unrouted net, a
DRC violation or a negative slack.

Port constraints
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Ports
     - Maximum delay
     - Minimum delay
     - Measured from
   * - inputs other than ``clk``
     - 500 ps
     - 30 ps
     - the clock pin of the reference flip-flop
   * - outputs
     - 500 ps
     - 0 ps
     - the ideal clock edge

A block sits between neighbours on the same clock tree, so the flip-flop
that drives one of its inputs launches after the tree's insertion delay and
not at the ideal edge. The input delays are therefore measured from the
clock pin of one of the block's own flip-flops (the first positive-edge
flip-flop of the flat netlist), which carries the insertion delay once the
tree is built. The 30 ps minimum stands for the neighbour's clock-to-output
time, which is about 34 ps for the fastest ASAP7 flip-flop at the fast
corner. With a minimum input delay of 0 at the ideal edge, every input that
feeds a flip-flop directly missed hold by about the insertion delay after
clock-tree synthesis (about -200 ps in the first runs of ``xch_fwd``,
``mem_shim`` and ``cp_pair``), and the resizer stopped at its buffer limit
(RSZ-0060) after 1,457 to 3,762 hold buffers.

OpenSTA keeps one reference pin per port and clock, so the maximum input
delay is measured from the same pin. This counts the neighbour's late launch
and makes every input path stricter than against the ideal edge by the
insertion delay. Outputs stay on the ideal edge, which is stricter than the
neighbour's delayed capture clock for the maximum delay. For the minimum
delay it is optimistic, because the neighbour's own hold at its delayed
clock is not checked. That hold is met as long as the skew between the two
blocks is below the clock-to-output time of the launching flip-flop less the
hold time of the capturing one.

The synthesis targets time an ideal clock, on which the reference pin adds
no delay, so their figures do not change. Where the top level of a
hierarchical netlist holds no flip-flop, the input delays are given against
the ideal edge.

The flow's memory check stops the synthesis of any inferred array of more
than 4,096 bits. The beat FIFOs of ``dbf_mem_ring`` (8,240 bits) and
``dbf_mem_wr`` (4,104 bits) are flops until they get RAM macros, so these two
blocks get a limit of their own size (``PNR_MEMORY_MAX_BITS_<block>``).

Results
~~~~~~~

The blocks below were laid out with these constraints, one at a time on a
machine shared with other builds. Every one has all its signal nets routed,
no DRC violation and positive setup and hold slack at both corners. None of
the listed blocks contains a clock gate, so every flip-flop, the reference
one included, hangs directly on the block's tree.

.. list-table:: ``make pnr BLOCK=NAME``
   :header-rows: 1

   * - Block
     - Cells
     - Area (um2)
     - Utilization
     - Routed nets
     - DRC
     - Unrouted
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - ``cp_pair`` (``dbf_cp_pair``)
     - 6,786
     - 904.2
     - 46.1%
     - 6,725
     - 0
     - 0
     - 1,115.9 ps
     - 41.9 ps
     - 1,529.1 ps
     - 36.7 ps
   * - ``cp_poison`` (``dbf_cp_poison``)
     - 4,552
     - 466.7
     - 40.1%
     - 4,353
     - 0
     - 0
     - 716.4 ps
     - 79.7 ps
     - 1,124.0 ps
     - 53.5 ps
   * - ``pmr`` (``dbf_pmr``)
     - 6,794
     - 852.5
     - 43.3%
     - 6,700
     - 0
     - 0
     - 1,037.2 ps
     - 51.1 ps
     - 1,255.5 ps
     - 40.6 ps
   * - ``xch_recv`` (``dbf_xch_recv``)
     - 3,716
     - 478.6
     - 51.1%
     - 4,030
     - 0
     - 0
     - 1,046.8 ps
     - 39.6 ps
     - 1,277.5 ps
     - 36.7 ps
   * - ``spm_wr_arb`` (``dbf_spm_wr_arb``)
     - 1,346
     - 151.2
     - 44.6%
     - 1,369
     - 0
     - 0
     - 193.3 ps
     - 70.7 ps
     - 861.2 ps
     - 49.2 ps
   * - ``spm_sleep`` (``dbf_spm_sleep``)
     - 1,781
     - 218.9
     - 42.2%
     - 1,667
     - 0
     - 0
     - 1,087.0 ps
     - 78.1 ps
     - 1,297.6 ps
     - 49.7 ps
   * - ``aut_lane`` (``dbf_aut_lane``)
     - 625
     - 64.6
     - 47.7%
     - 603
     - 0
     - 0
     - 1,302.2 ps
     - 84.5 ps
     - 1,666.0 ps
     - 50.4 ps
   * - ``spm_rd_arb`` (``dbf_spm_rd_arb``)
     - 475
     - 57.7
     - 44.2%
     - 407
     - 0
     - 0
     - 884.9 ps
     - 62.6 ps
     - 1,201.2 ps
     - 46.8 ps

The figures of ``cp_poison`` and ``pmr`` predate the reset term on the poison
update and the requests held for the ring positions, and the cell counts of
``cp_fetch``, ``cp_cpl`` and ``tcu`` below predate the reset terms on their
writes of retained state. These blocks have not been synthesized or laid out
again since.

Each layout ran alone, because detailed routing takes most of the memory of
a run and other builds share the machine. On that machine a block of 5,000
to 7,000 cells took 20 to 30 minutes and the Montgomery multiplier about
three hours, so the larger blocks have not been reached. The earlier constraints
gave every input a minimum delay of 0 and both input delays against the
ideal edge.

The blocks below have not been laid out with the present constraints. The
first three are over the 60,000 cells that one layout run holds on this
machine, and the last column gives the state of the others. Cells are
counted after synthesis.

.. list-table:: Blocks not laid out with these constraints
   :header-rows: 1

   * - Block
     - Cells after synthesis
     - Counted by
     - State
   * - ``keccak_stage`` (``dbf_kxu_stage``)
     - 60,986
     - ``make synth-keccak_round``
     - Over the 60,000 cells of one layout run, not run.
   * - ``p2u_lane`` (``dbf_p2u_lane``)
     - 67,513
     - ``make synth-p2u_lane``
     - Over the 60,000 cells of one layout run, not run.
   * - ``cp_fetch`` (``dbf_cp_fetch``)
     - 60,423
     - synthesis step of ``make pnr BLOCK=cp_fetch``
     - Over the 60,000 cells of one layout run, not run.
   * - ``mem_ring`` (``dbf_mem_ring``)
     - 53,024
     - synthesis step of ``make pnr BLOCK=mem_ring``
     - Not run for lack of time.
   * - ``xch_send`` (``dbf_xch_send``)
     - 30,310
     - synthesis step of ``make pnr BLOCK=xch_send``
     - Not run for lack of time.
   * - ``tcu`` (``dbf_tcu``)
     - 28,182
     - synthesis step of ``make pnr BLOCK=tcu``
     - Not run for lack of time.
   * - ``mem_wr`` (``dbf_mem_wr``)
     - 25,381
     - synthesis step of ``make pnr BLOCK=mem_wr``
     - Not run for lack of time.
   * - ``stream_switch`` (``dbf_stream_switch``)
     - 25,187
     - earlier run of ``make pnr BLOCK=stream_switch``
     - Not run for lack of time. Its first run ended after placement without a result.
   * - ``butterfly`` (``dbf_ntt_butterfly``)
     - 23,231
     - ``make synth-butterfly``
     - Not run for lack of time.
   * - ``ewu_lane`` (``dbf_ewu_lane``)
     - 21,511
     - ``make synth-ewu_lane``
     - Not run for lack of time.
   * - ``msa_reducer`` (``dbf_msa_reducer``)
     - 21,044
     - ``make synth-msa_reducer``
     - Not run for lack of time.
   * - ``barrett`` (``dbf_barrett_mul_add``)
     - 19,368
     - ``make synth-barrett``
     - Not run for lack of time.
   * - ``cp_decode`` (``dbf_cp_decode``)
     - 18,264
     - synthesis step of ``make pnr BLOCK=cp_decode``
     - Not run for lack of time.
   * - ``mont`` (``dbf_mont_mul``)
     - 18,210
     - ``make synth-mont``
     - Laid out clean only with the earlier constraints (19,427 cells, worst setup 557.0 ps and worst hold 99.5 ps at the slow corner, 1,325.5 ps and 30.3 ps at the fast one). That run took about three hours, and it has not been run again.
   * - ``mem_shim`` (``dbf_mem_shim``)
     - 15,039
     - earlier run of ``make pnr BLOCK=mem_shim``
     - Not run again for lack of time. Its first run stopped at the resizer's buffer limit after 3,762 hold buffers.
   * - ``mem_rd`` (``dbf_mem_rd``)
     - 14,164
     - synthesis step of ``make pnr BLOCK=mem_rd``
     - Not run for lack of time.
   * - ``mem_ctrl`` (``dbf_mem_ctrl``)
     - 13,550
     - synthesis step of ``make pnr BLOCK=mem_ctrl``
     - Not run for lack of time.
   * - ``cp_cpl`` (``dbf_cp_cpl``)
     - 9,507
     - earlier run of ``make pnr BLOCK=cp_cpl``
     - Laid out clean only with the earlier constraints (11,574 cells, worst setup 864.0 ps and worst hold 60.6 ps at the slow corner, 1,197.4 ps and 17.5 ps at the fast one). Not run again for lack of time.
   * - ``msa_pe`` (``dbf_msa_pe``)
     - 9,278
     - ``make synth-msa_pe``
     - Not run for lack of time.
   * - ``xch_fwd`` (``dbf_xch_fwd``)
     - 11,195
     - ``make pnr BLOCK=xch_fwd``
     - Two runs with these constraints passed clock-tree synthesis and global routing with no setup or hold violation (worst setup 857.4 ps and worst hold 35.5 ps after global routing in the second run, from the flow's metrics). Both were killed by the kernel's out-of-memory handler in detailed routing, at 6.3 GB in its first iteration and at 7.0 GB at the start of its third, while other builds held the rest of the machine.

Gate level
----------

``make gate-netlists`` synthesizes every module of the reduced split, as
``make synth-netlists-reduced`` does, without its cell summary. On this tree
it synthesized the 194 modules from an empty cache in 30 minutes, two at a
time, at a peak of 1.27 GB, for 5,592,468 leaf cells in the cluster. The
summary step of ``make synth-netlists-reduced`` then failed, because the top
level no longer holds leaf cells (doc/known_issues.rst). The gate-level
simulation and the reset check from X are described in doc/verification.rst
and the power figures in doc/pmr.rst.
