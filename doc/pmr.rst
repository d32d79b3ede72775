Power manager and registers
===========================

The power manager and register file (``dbf_pmr``) sits in the always-on slice.
It holds the AXI4-Lite slave and every register of the register map, drives
the command processor's configuration, raises the interrupt, and controls
quiescence, the power switch, the compute-domain resets and the clock-gate
enables. Its file list is ``rtl/pmr/pmr.f``.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``dbf_pmr``
     - register file, read multiplexer, ``qactive``
   * - ``dbf_pmr_axil``
     - AXI4-Lite handshakes and held writes
   * - ``dbf_pmr_irq``
     - IRQ_STATUS, coalescing, ERR_STATUS and ``irq``
   * - ``dbf_pmr_power``
     - soft reset, Q-channel, power switch, cluster gate and fetch stop
   * - ``dbf_pmr_gate``
     - per-unit clock enables

Ports
-----

The register port, interrupt, Q-channel and power-switch ports are those of
the cluster. The configuration and status ports follow the register-file port
table of the microarchitecture. The block adds the ports below.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``cluster_id``
     - in
     - 2
     - read back in CLUSTER
   * - ``cfg_xch_timeout``
     - out
     - 32
     - XCH_TIMEOUT, for the exchange unit
   * - ``unit_clock_enable``
     - out
     - 9
     - enable of the clock gate of unit ``u``
   * - ``cluster_clock_enable``
     - out
     - 1
     - enable of the cluster clock gate
   * - ``sleep_enable``
     - out
     - 1
     - CTRL.SLEEP_ENABLE, for the scratchpad
   * - ``compute_hold_next``
     - out
     - 1
     - next state of the soft and power-up resets of the compute domain
   * - ``retained_hold_next``
     - out
     - 1
     - next state of the soft reset and the power-up clear of retained state
   * - ``compute_rst``
     - in
     - 1
     - compute-domain reset, for the clock-gate block
   * - ``shim_clear``
     - in
     - 2
     - port shim ``m`` owes no response and has no write burst open
   * - ``axi_idle``
     - in
     - 2
     - master ``m`` has no transaction outstanding
   * - ``xch_pending``
     - in
     - 1
     - a beat for this cluster is held in the forwarder's input slice

The parameters ``LANES``, ``BANK_DEPTH``, ``NUM_MODULI`` and ``WINDOW_DEPTH``
give the CONFIG fields, and ``UNITS_PRESENT`` gives UNITS and the set of gates
that can open.

Register port
-------------

Write address and write data are taken independently, each into a one-entry
holding register, and the write is performed once both are held and no write
response is waiting. The response follows in the next cycle. A read is taken
when no read is in progress, the register is selected in the next cycle, and
the data is returned registered in the cycle after. Both responses are always
OKAY. ``awprot`` and ``arprot`` are ignored.

A write updates only the bytes enabled by ``wstrb``. For single-bit fields,
CTRL, PM_CTRL, RING_CTRL, CPL_SIZE and RING_SIZE the write takes effect only
when ``wstrb[0]`` is set. A RING_RESUME write takes effect when ``wstrb[1:0]``
is not zero, and bytes not enabled keep the value of the previous resume
write. W1C bits are cleared only where their byte is enabled. An event that
sets a W1C bit in the same cycle as a clear leaves the bit set.

ERR_STATUS.CPL_WRITE_ERROR and its BRESP field, together with ERR_ADDR, are
captured by the first failed record write after the bit was last clear.
Clearing CPL_WRITE_ERROR also clears BRESP. ERR_ADDR keeps its value until
the next capture.

Interrupt coalescing
--------------------

A counter holds the number of records written since IRQ_STATUS.COMPLETION was
last set, and a timer runs while that number is not zero. The timer is 1 in
the cycle after the first such record and counts up by one each cycle.
COMPLETION is set at the end of the cycle in which either condition holds:

* a record is written and the count including it reaches COUNT (0 counts as 1);
* TIME is not zero and the timer has reached TIME.

Setting COMPLETION clears the counter and stops the timer, and every record
written up to and including that cycle counts as signalled. With a record in
cycle ``t`` reaching COUNT, COMPLETION reads as 1 from cycle ``t + 1``. With
the first unsignalled record in cycle ``t`` and no count hit, it reads as 1
from cycle ``t + TIME + 1``. ``irq`` follows IRQ_STATUS and IRQ_ENABLE one
cycle later.

Soft reset
----------

Writing 1 to CTRL.SOFT_RESET while the cluster is running, draining or denied
starts a soft reset. ``compute_rst`` and ``retained_rst`` rise at the clock
edge that performs the write and stay high for 16 cycles. The same edge
clears every RING_TAIL, every RING_CTRL.ENABLE and CPL_HEAD. After the 16
cycles the block waits for both ``shim_clear`` bits, and STATUS.COMPUTE_RESET
and CTRL.SOFT_RESET fall in the cycle after the first cycle, counted from the
end of the reset, in which both are set. A write of SOFT_RESET during a soft
reset, or while the cluster is quiesced, is ignored.

While STATUS.COMPUTE_RESET is 1 (soft reset or power-up reset), a write to a
RING_TAIL or RING_RESUME offset gets no ``awready``, and it is taken in the
first cycle in which COMPUTE_RESET reads 0. Every other access goes through.
The other registers of the block keep their values.

RING_SIZE, CPL_SIZE and RING_RESUME writes change ring positions that the
command processor keeps in the compute domain. Each such write sets a request
bit in the block, and the request reaches the command processor as a pulse on
``cfg_ring_size_write``, ``cfg_cpl_size_write`` or ``ring_resume_valid`` in a
cycle in which the domain runs: its clock gate is open, no compute-domain
reset is applied and the power state is run, draining or denied. The clock
edge at the end of that cycle therefore reaches the command processor, and
the request bit clears at the same edge. A write while the domain runs is
sent in the next cycle. One written while the domain is off, in its power-up
reset or in a soft reset waits until the domain runs again.

While a RING_SIZE request waits, RING_HEAD of that ring reads 0 and ``qactive``
compares 0 with RING_TAIL, and while a CPL_SIZE request waits, CPL_TAIL reads
0, as the register map states for the write.

Resets
------

``rst`` resets every register of the block, and both domain resets are high
with it, so the whole cluster leaves reset in the same cycle. The cluster
gate is open from the second cycle of ``rst``. While ``rst`` is high
``awready``, ``wready`` and ``arready`` are low and no response is valid. An
access offered in the first cycle after ``rst`` falls is taken in that cycle.

The compute-domain reset ``compute_rst`` is high while ``rst``, the soft
reset register or the power-up reset register is set, and the retained-state
reset ``retained_rst`` while ``rst``, the soft reset register or the power-up
clear register is set. Neither is formed in the block. The reset synchronizer
of the always-on slice drives each block that takes one of them from a flop
of its own. A copy is set with the cluster reset and loads the
synchronizer's first stage or its hold term at every edge. The block gives
the hold terms as the next state of its registers, cleared while ``rst`` is
high, so every copy carries its reset in exactly the cycles named above and
no copy adds a cycle. The clock-gate block takes ``compute_rst`` from one of
these copies.

The cluster reset may come in any power state. ``pwr_down_req`` falls at the
first clock edge of the reset, and at every edge of the reset
``pwr_iso_req`` and ``pwr_ret_req`` take the value of ``pwr_down_ack``. When
``pwr_down_ack`` is still high in the last cycle of the reset, the block
leaves reset in the waking state with ``qacceptn`` low, and the cluster gate
is closed from the second cycle after the reset. Once ``pwr_down_ack`` falls,
the wake-up runs as described under "Quiescence and power", except that
``retained_rst`` is raised with ``compute_rst`` for the 16 cycles, because
the cluster reset did not reach the retained state of a domain without
power. When ``pwr_down_ack`` falls during the reset, the domain is reset in
the cycles that remain and the cluster leaves reset running. Isolation and
retention then fall together at the last edge of the reset, which is
harmless because the retained state has just been reset.

``qacceptn`` rises at the end of a wake-up only while ``qreqn`` is high. A
wake-up after a cluster reset that ends with ``qreqn`` still low closes the
gate and powers the domain down again as after an accept, and the cluster
stays quiesced.

The Q-channel controller is not reset with the cluster, so the Q-channel
outputs follow its ``qreqn`` through the reset. At every edge of the reset
``qdeny`` is cleared and ``qacceptn`` takes the value of ``qreqn``. It is
held low instead while ``pwr_down_ack`` is high, and at the edge after a
cycle with ``pwr_down_req`` high, because the switch may still acknowledge
the power-off request that the reset withdraws. A request that is low at the
last edge of the reset is thereby accepted, and one raised during the reset
sees ``qacceptn`` rise in the next cycle while the switch reports power.

When the reset ends with both ``qreqn`` and ``pwr_down_ack`` low, the block
leaves reset in the accepted state. The cluster gate stays open in the first
cycle after the reset and closes in the next, when ``pwr_iso_req`` rises.
``pwr_ret_req`` and ``pwr_down_req`` follow one cycle apart, as after a
drain. The wake-up that a later ``qreqn`` rise starts does not raise
``retained_rst``, because the cluster reset has already reached the retained
state.

The reset clears ``qdeny`` at its first edge, which the Q-channel allows only
while ``qreqn`` is high. The controller must therefore withdraw a denied
request before it applies a cluster reset (cluster interface specification,
section "Resets").

``rst`` reaches the block through the reset synchronizer of the always-on
slice, which holds it for at least two cycles. When the reset withdraws
``pwr_down_req`` before it is acknowledged, an acknowledge that rises in the
next cycle, the second of the reset, is therefore seen before the reset
ends. The switch must not raise ``pwr_down_ack`` later than that (cluster
interface specification, section "Resets").

Quiescence and power
--------------------

The power state is read in PM_STATUS and follows the Q-channel.

.. list-table::
   :header-rows: 1

   * - State
     - Value
     - ``qacceptn``
     - ``qdeny``
     - Cluster gate
     - Fetch
   * - run
     - 0
     - 1
     - 0
     - open
     - CTRL.FETCH_ENABLE
   * - draining
     - 1
     - 1
     - 0
     - open
     - stopped
   * - accepted
     - 2
     - 0
     - 0
     - closed
     - stopped
   * - off
     - 3
     - 0
     - 0
     - closed
     - stopped
   * - waking
     - 4
     - 0
     - 0
     - closed, then open
     - stopped
   * - denied
     - 5
     - 1
     - 1
     - open
     - CTRL.FETCH_ENABLE

``cfg_fetch_enable`` is registered and changes in the same cycle as the state.

When ``qreqn`` is low in the run state and PM_CTRL.Q_ENABLE is 0, ``qdeny``
rises in the next cycle. When Q_ENABLE is 1, the drain starts in the next
cycle. The drain is complete in the first cycle, at least 4 cycles after the
drain started, in which ``cp_idle`` and both ``axi_idle`` bits are set. The
wait of 4 cycles covers a fetch that the command processor started before it
saw fetch stop. In the next cycle ``qacceptn`` falls and the cluster gate
closes. ``pwr_iso_req``, ``pwr_ret_req`` and ``pwr_down_req`` then rise one
cycle apart, and the state becomes off once ``pwr_down_ack`` is seen. A drain
that has not completed when its cycle count reaches ``max(Q_TIMEOUT, 4)`` ends
with ``qdeny`` in the next cycle, which is ``max(Q_TIMEOUT, 4) + 2`` cycles
after ``qreqn`` fell, and fetching resumes with it. ``qdeny`` falls in the
cycle after ``qreqn`` rises.

Once ``pwr_down_req`` is raised it is held until ``pwr_down_ack`` rises, so
the switch always sees a full four-phase handshake. When ``qreqn`` rises in
the off state, ``pwr_down_req`` falls in the next cycle. Once ``pwr_down_ack``
is low the cluster gate opens and ``compute_rst`` is raised for 16 cycles
without ``retained_rst``. The gate opens for the reset because the compute
domain's reset is synchronous and needs its clock, and isolation and
retention are still requested throughout. ``pwr_ret_req`` falls one cycle
after the reset ends, ``pwr_iso_req`` one cycle later and ``qacceptn`` one
cycle after that, when the state returns to run.

``qactive`` is registered and is high while ``window_count`` is not zero, any
ring has RING_HEAD different from RING_TAIL, ``xch_pending`` is set or a ring
resume is waiting. A doorbell written while the cluster is off therefore
raises ``qactive``.

STATUS.QUIESCED reads as 1 while ``qacceptn`` is low.

Isolation
---------

``pwr_iso_req`` also drives the isolation clamps of the always-on slice
(``dbf_cluster_aon``), one ``dbf_iso_clamp`` per group of compute-domain
outputs, so the block's status inputs and the port shims and forwarder see
the clamped values of the cluster interface specification, section
"Isolation", for as long as isolation is requested. The clamps are
combinational and take effect in the cycle in which ``pwr_iso_req`` is high.

The register file and ``qactive`` still need the retained ring positions
while the domain is off. ``ring_head``, ``ring_halted``, ``ring_fail_status``,
``ring_fail_index`` and ``cpl_tail`` therefore reach the block through a
register in the always-on slice that follows them while isolation is not
requested and holds them while it is. In a cycle with ``pwr_iso_req`` high the
block sees the held copy, which is the value of the last cycle before
isolation. The domain was drained and its clock gate closed one cycle before
isolation is raised, so the copy equals the retained state. After power-up
the same values come from the retained registers themselves, and the change
from the copy back to the live nets cannot be seen.

.. list-table::
   :header-rows: 1

   * - Input
     - While isolated
   * - ``ring_head``, ``ring_halted``, ``ring_fail_status``, ``ring_fail_index``, ``cpl_tail``
     - held copy
   * - ``cp_idle``
     - 1
   * - ``ring_in_window``, ``evt_*``, ``window_count``, ``unit_lookahead``, ``unit_busy``
     - 0

Clock gates
-----------

Each present unit ``u`` from 1 to 8 has its own enable. With CTRL.GATE_ENABLE
set, ``unit_clock_enable[u]`` rises in the cycle after ``unit_lookahead[u]`` or
``unit_busy[u]`` is first seen, and stays high for 8 cycles after the last
cycle in which either was set. ``unit_clock_ready[u]`` rises one cycle after
the enable, so the unit has seen a clock edge before it is offered an
instruction, and falls with the enable. The command processor must keep
``unit_lookahead[u]`` or ``unit_busy[u]`` set in every cycle in which it
offers unit ``u`` an instruction, which keeps the gate from closing under an
issue. The look-ahead covers an instruction until it is selected and the
busy bit from then on.

The NTT gate also follows the memory unit's look-ahead and busy bits. The
modulus table pushes each new entry to the NTT unit during a MODLOAD, which
runs on the memory unit, and the NTT unit must be clocked to take it and to
build its own tables. The push comes at least 65 cycles after the MODLOAD
issues, when the gate has long been open. A table build that outlasts the
MODLOAD is frozen while the gate is closed and resumes when the next NTT
instruction opens it.

With GATE_ENABLE clear, and in every cycle after a compute-domain reset has
been seen, every present unit's enable is high. A unit absent from
``UNITS_PRESENT`` is never enabled. Bit 0 belongs to the command processor,
which runs on the cluster gate alone, and its enable and ready are always 1.
The cluster gate follows the power state only and is not affected by
GATE_ENABLE.

Power
-----

``make power`` measures the power of the reduced cluster with OpenSTA
``report_power`` on the synthesized netlist, at the typical corner of the
platform's RVT libraries, with activity from the gate-level simulation of
``make gate-sim``. The simulator writes one activity file (SAIF) for its
whole run, so each window is taken from two runs of the same test and seed,
one stopped at the start of the window and one at its end, and
``dv/gate/saif_window.py`` subtracts the first file from the second. The
windows are those of cluster 0.

.. list-table::
   :header-rows: 1

   * - Window
     - Test and seed
     - Start
     - End
   * - NTT-busy
     - ``ntt_throughput``, seed 23, which posts 32 transforms of 2^8 over
       three moduli
     - first NTT issue
     - first cycle after it with the NTT clock gate closed
   * - quiesced
     - ``qchannel``, seed 14
     - ``pwr_down_ack`` rises
     - 400 cycles later, with the switch open throughout

Power is summed unit by unit, which keeps every OpenSTA run to the size of
one unit. A unit simulated as a netlist is linked whole, with its subtree,
and annotated with the activity of its own instance (``read_saif -scope``).
OpenSTA takes activity on the pins of leaf cells, and the simulator records
the pins of the flip-flops and clock gates and the ports of each
unit, because recording every combinational cell as well took more than
6 GB to build. OpenSTA propagates the activity from these through the
combinational logic, so the combinational power is estimated rather than
simulated. The activity file holds nothing for the outputs of tie cells,
which OpenSTA would otherwise drive at its default input activity of
1e11 transitions a second, more than a hundred times the clock's rate, so
``dv/gate/power.tcl`` holds each of them at its constant value.

A unit simulated as RTL is counted by its leakage alone, summed module by
module, each module linked alone with its children as black boxes and
multiplied by its instance count. For a unit whose clock gate stays closed
through the window this is its whole power. The run that ends the busy
window prints how many cycles each unit clock was enabled, and a unit
simulated as RTL whose clock was enabled is listed with its dynamic power
not counted. The NTT-busy figure is then a lower bound, and the ratio an
upper bound.

The quiesced figure counts the always-on slice alone, with its activity.
The compute domain is switched off by the power switch for the whole window,
so it draws no power in this model. Its leakage, as if it were left powered
with its clocks stopped, is printed as a second ratio. The register-file
macro library gives no leakage, so macros count only through their pins.
The retained state (the scratchpad macros, the modulus and twiddle tables,
the row register file, the poison bits and the ring positions) would keep
drawing retention power in silicon, which the model leaves out, because the
platform has neither retention cells nor a power switch cell.

The busy window held 13 NTT issues and 13 reports in 625 cycles, with the
NTT clock enabled in 624 of them, and the array, automorphism,
key-expansion, power-of-two, element-wise, exchange and memory unit clocks
enabled in none. The command processor and the scratchpad run on the
cluster clock and were clocked throughout. The figures below were printed
by ``make power``.

.. list-table::
   :header-rows: 1

   * - Window
     - Part
     - Counted
     - Power
   * - NTT-busy
     - always-on slice
     - activity
     - 0.917 mW
   * - NTT-busy
     - modulus table
     - activity
     - 5.622 mW
   * - NTT-busy
     - stream switch
     - activity
     - 1.698 mW
   * - NTT-busy
     - NTT unit, scratchpad, command processor
     - leakage only, clocked
     - 8.472 mW
   * - NTT-busy
     - array, power-of-two, element-wise, automorphism, key-expansion,
       exchange and memory units
     - leakage only, clock off
     - 12.493 mW
   * - NTT-busy
     - whole cluster, lower bound
     -
     - 29.202 mW
   * - quiesced
     - always-on slice
     - activity
     - 0.558 mW
   * - quiesced
     - compute domain, if left powered
     - leakage only
     - 20.981 mW

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
   * - quiesced over NTT-busy power, compute domain switched off
     - 1.91% (upper bound)
     - under 5%
   * - quiesced over NTT-busy power, with the compute domain's leakage
     - 73.8% (upper bound)
     - under 5%

The target is met with the compute domain switched off, as the Q-channel
sequence leaves it. The busy figure leaves out the dynamic power of the NTT
unit, the scratchpad and the command processor, which are RTL in the
gate-level build, so the ratio is an upper bound. A compute domain left
powered with its clocks stopped would miss the target on its leakage alone.

In the always-on slice, the register slices of both port shims and of the
exchange forwarder and the kept copy of the retained status run on gated
clocks (``dbf_mem_shim``, ``dbf_xch_fwd`` and ``dbf_cluster_aon``), so a
quiesced cluster clocks only the power manager, the shims' counters and the
forwarder's kept clear-to-send entries and control flags. Of the 0.558 mW of
the slice in the quiesced window, 0.548 mW is its sequential cells, and
0.423 mW of the whole is the power manager. Its combinational cells, among
them the isolation clamps that take the noise the testbench drives on the
compute domain's outputs while the switch is open, draw 0.009 mW.

Before the clock gates, ``make power`` measured 11.34 mW for the slice in
the quiesced window, about 5.0 mW of it in flip-flops and 6.3 mW in
combinational cells. Run on the tree before the gates with the tie cells
held still, ``make power`` prints 5.03 mW quiesced, 5.02 mW of it in
sequential cells, against an NTT-busy lower bound of 33.32 mW, a ratio of
at most 15.1%, so the target is met only with the gates. With the gates
and before the tie cells were held still, it printed 6.97 mW quiesced, of
which 6.41 mW was the tie cells and the buffers on the constant nets behind
them.

The NTT unit, the scratchpad and the command processor stay RTL in the
gate-level build. The NTT unit alone needed more than 4.4 GB in Verilator
as a netlist, and a build with the command processor ran out of a 4.7 GB
limit after 31 minutes of conversion. The scratchpad is 42,912 cells, but
the testbench's backdoor and the scratchpad's bound checker read memories
and nets inside its RTL, so a build with it as a netlist must leave both
out. Such a build was started for the busy window and stopped after
21 minutes of conversion at 3.9 GB, with no memory left on the machine, so
it gave no figure.

Operand isolation is measured on the modulus table, which runs on the
cluster clock and whose constant multiplier is idle through the NTT-busy
window. The multiplier's cells show no switching power there, and their
internal power (0.160 mW) is that of its clocked registers, so its inputs
are held. The multipliers of the NTT, element-wise, array and power-of-two
units are not measured, because those units are RTL in the gate-level
build.

Verification
------------

The unit testbench (``make test-pmr``) reads every register after reset and
compares it with the register map, including 60 random unlisted offsets. It
makes 600 random writes with random strobes and random byte offsets within
the word, with CTRL.FETCH_ENABLE and ``cp_idle`` varied so that writes to
CPL_BASE, CPL_SIZE, RING_BASE and RING_SIZE are sometimes ignored, and it
compares read-back values, the size clamps and their side effects and every
``cfg_*`` output with its own model. It checks read-only registers against
their inputs, W1C behaviour with strobes, error capture, coalescing by count
and by time to the exact cycle, RING_RESUME pulses, three soft resets with
different shim drain times and a held write accepted in the first cycle after
each, a cluster reset in the middle of a write with an access in the first
cycle after it, deny with Q_ENABLE 0, deny on time-out, three full power-down
and power-up sequences with a behavioral power switch (one with reads in
flight at the request), a SOFT_RESET written in the cycle in which a drain
completes, which must run with the clock on and hold the accept until it has
ended, a doorbell and a ring resume written while the cluster is off, a held
write across the power-up reset, ``qactive`` and the clock-gate enables. It
writes RING_SIZE and CPL_SIZE while the domain is off and RING_SIZE of another
ring during the power-up reset, with the ``ring_head`` and ``cpl_tail`` inputs
still at their old positions, and checks that RING_HEAD, RING_TAIL, CPL_HEAD
and CPL_TAIL read 0, that ``qactive`` stays low and that each request is sent
once after the wake. A monitor checks that every pulse of
``cfg_ring_size_write``, ``cfg_cpl_size_write`` and ``ring_resume_valid``
falls in a cycle with the cluster gate open and ``compute_rst`` low. A monitor checks that every present unit's enable is high
in each cycle that follows a clock edge at which ``compute_rst`` was asserted.
This covers the cluster reset, every soft reset and every power-up reset, and
the first cycle after each. The register header is compiled into the
testbench, and its offsets, reset values, fields and status codes are compared
with the register map and with the shared definitions.

The same run applies four cluster resets that end with the switch reporting
power while ``qreqn`` is low at some edge of the reset: one while a request
drains, one after an accept with ``pwr_down_req`` high and not yet
acknowledged, one with ``qreqn`` dropped in the second cycle of the reset, and
one with ``qreqn`` dropped before the reset and raised in its last cycle. In
the first three it checks that ``qacceptn`` is low and stays low with
``qdeny`` until the switch reports the domain off, the gate and the order and
cycles of the three power requests, PM_STATUS and STATUS.QUIESCED, and that
the wake-up after a later ``qreqn`` rise resets the domain without
``retained_rst`` and raises ``qacceptn`` last. In the fourth it checks that the
cluster leaves reset running with no power request.

``make test-pmr_reset_off`` runs the same testbench with ``+reset_off``. It
powers the cluster down three times and applies the cluster reset while
``pwr_down_ack`` is high:

* a 2-cycle reset with ``qreqn`` raised, which ends before the switch reports
  power back;
* a 5-cycle reset with ``qreqn`` held low throughout, after which the domain
  must be taken down again without an accept and woken by a later ``qreqn``
  rise;
* a reset that ends one cycle after ``pwr_down_ack`` falls.

In each cycle in which the switch reports the domain off after a reset, it
checks isolation, retention, the power-up request, the closed gate (from the
second cycle) and a low ``qacceptn``. It checks the 16-cycle power-up reset
with ``retained_rst``, the clock and power during it, the order of the
falling requests and of the accept, and PM_STATUS. In the third case it
checks that the domain is clocked and powered in the last reset cycle and
that the cluster leaves reset running.

The bound checker ``dbf_pmr_sva`` asserts the AXI4-Lite handshake rules on
both sides, that every response answers a request, that no transfer is taken
in reset, the Q-channel rules (``qacceptn`` and ``qdeny`` never both active,
each transition only from its legal state), that the accept follows a cycle
with the drain complete, no AXI transaction outstanding and no soft reset open
or starting, that a request is answered within ``max(Q_TIMEOUT, 4) + 2``
cycles, the order of the power-switch requests and that ``retained_rst``
never comes without ``compute_rst``. Outside reset it also asserts that
isolation and retention are requested while ``pwr_down_ack`` is high and the
cluster gate is closed then, except in the first cycle after a reset, that
``pwr_iso_req`` falls only after a clocked ``compute_rst`` with the switch on
since ``pwr_down_ack`` was last high, that ``qacceptn`` is high only after
a clocked ``retained_rst`` with the switch on since the last cluster reset,
and that the requests to the ring positions are sent only in cycles with the
cluster gate open and ``compute_rst`` low. Because the Q-channel controller is not reset
with the cluster, the checker also asserts the Q-channel rules in every cycle
of a reset and in the first cycle after it, from the second cycle of the first
reset on. It asserts that each edge of the reset leaves ``qdeny`` low and
``qacceptn`` at the value given under "Resets", and, on the controller side,
that ``qreqn`` follows the handshake during the reset and is high in any
reset cycle in which ``qdeny`` is high.

``make formal-pmr_power`` proves these power properties, with the Q-channel
rules, the request order and the answer bound, on ``dbf_pmr_power`` alone, by
induction with a base case of 8 cycles. The Q-channel rules and the value of
``qacceptn`` after each reset edge are proved in reset and across its last
edge as well. It assumes that the controller and the switch follow their
four-phase handshakes, also during reset, that the controller withdraws a
denied request before a reset, that Q_TIMEOUT does not change while a request
waits, and that ``rst`` lasts at least two cycles.
