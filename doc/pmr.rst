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
   * - ``compute_rst``
     - out
     - 1
     - compute-domain reset
   * - ``retained_rst``
     - out
     - 1
     - retained-state reset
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
     - an exchange packet is waiting for this cluster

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

RING_RESUME writes reach the command processor as a pulse on
``ring_resume_valid`` two cycles after the write. A resume written while the
compute domain is off or its clock gate is closed is held and sent in the
cycle after the domain runs again.

Resets
------

``rst`` resets every register of the block and is passed straight through to
``compute_rst`` and ``retained_rst``, so the whole cluster leaves reset in the
same cycle. While ``rst`` is high ``awready``, ``wready`` and ``arready`` are
low and no response is valid. An access offered in the first cycle after
``rst`` falls is taken in that cycle.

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
write across the power-up reset, ``qactive`` and the clock-gate enables. A monitor checks that every present unit's enable is high
in each cycle that follows a clock edge at which ``compute_rst`` was asserted.
This covers the cluster reset, every soft reset and every power-up reset, and
the first cycle after each. The register header is compiled into the
testbench, and its offsets, reset values, fields and status codes are compared
with the register map and with the shared definitions.

The bound checker ``dbf_pmr_sva`` asserts the AXI4-Lite handshake rules on
both sides, that every response answers a request, that no transfer is taken
in reset, the Q-channel rules (``qacceptn`` and ``qdeny`` never both active,
each transition only from its legal state), that the accept follows a cycle
with the drain complete, no AXI transaction outstanding and no soft reset open
or starting, that a request is answered within ``max(Q_TIMEOUT, 4) + 2``
cycles, the order of the power-switch requests and that ``retained_rst``
never comes without ``compute_rst``.
