Common library
==============

The common library holds the arithmetic and stream primitives shared by every
unit, and the wrappers behind which RAMs, clock gates and reset synchronizers
are placed. Its file list is ``rtl/common/common.f``. Datapath registers in the
library have no reset, and every control register has a synchronous reset.

Montgomery multiplier
---------------------

``dbf_mont_mul`` returns ``p = a b 2^-32 mod q`` in ``[0, q)`` exactly
``DBF_MONT_LATENCY`` (8) enabled cycles after ``a``, ``b``, ``q`` and
``q_inv_neg`` are presented. The modulus must be odd and below ``2^31``,
``b`` must lie in ``[0, q)``, and ``a`` may be any 32-bit value. ``q`` and
``q_inv_neg`` travel down the pipe with their operands, so the modulus can
change on every enabled cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``enable``
     - in
     - 1
     - clock enable of every stage
   * - ``a``, ``b``
     - in
     - 32
     - operands
   * - ``q``
     - in
     - 32
     - modulus
   * - ``q_inv_neg``
     - in
     - 32
     - ``-q^-1 mod 2^32``
   * - ``p``
     - out
     - 32
     - registered product

While ``enable`` is low every register holds, so the internal product logic
does not toggle. The first stage multiplies ``a`` and ``b`` directly, and the
caller must hold them while ``enable`` is low to keep that stage quiet too.

Each 32 by 32 product is split into four 16 by 16 partial products. No path
through a stage passes more than one 16 by 16 multiplier or one
carry-propagate addition of at most three operands.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - four partial products of ``a b``
   * - 2
     - middle column of ``t = a b``, which gives the low word of ``t``
   * - 3
     - partial products of ``m = t q_inv_neg mod 2^32``, high word of ``t``
   * - 4
     - ``m``
   * - 5
     - four partial products of ``m q``
   * - 6
     - middle column of ``m q`` and sum of the high words
   * - 7
     - ``r = (t + m q) / 2^32``, below ``2q``
   * - 8
     - ``r - q`` when ``r >= q``

The low word of ``t + m q`` is zero, so its carry into the high word is one
exactly when the low word of ``t`` is non-zero. Stage 6 uses this instead of
adding the low words.

Barrett multiply-add
--------------------

``dbf_barrett_mul_add`` returns ``p = (a b + c) mod q`` in ``[0, q)`` exactly
``DBF_BARRETT_LATENCY`` (10) enabled cycles after its inputs are presented.
It needs an odd modulus with ``2^16 < q < 2^31``, ``b`` and ``c`` in
``[0, q)`` and any 32-bit ``a``, so that ``t = a b + c`` stays below
``q 2^32``. Unlike ``dbf_mont_mul`` it returns the product in normal form, so
two data words can be multiplied in one pass. ``q`` and ``mu`` travel down
the pipe with the operands, and the modulus can change on every enabled
cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``enable``
     - in
     - 1
     - clock enable of every stage
   * - ``a``, ``b``, ``c``
     - in
     - 32
     - operands
   * - ``q``
     - in
     - 32
     - modulus
   * - ``mu``
     - in
     - 32
     - ``floor(2^(n + 32) / q) - 2^32`` for a modulus of ``n`` bits
   * - ``p``
     - out
     - 32
     - registered result

For ``2^(n-1) < q < 2^n`` the full constant ``floor(2^(n + 32) / q)`` lies
strictly between ``2^32`` and ``2^33``, so its bit 32 is implied and only the
low word is passed. The block finds ``n`` itself from the leading one of
``q``. The quotient is estimated as
``floor(floor(t / 2^(n-1)) (2^32 + mu) / 2^33)``, never above
``floor(t / q)`` and short of it by at most 2, and the remainder
``r = t - quotient q`` is formed modulo ``2^33``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - four partial products of ``t = a b``, with the halves of ``c`` added
       into ``a[15:0] b[15:0]`` and ``a[31:16] b[15:0]``
   * - 2
     - middle column of ``t``
   * - 3
     - high word of ``t`` and ``t1 = t >> (n - 1)``, below ``2^33``
   * - 4
     - three partial products of ``t1 mu`` and ``t1 + t1[32] mu``
   * - 5
     - middle column and high sum of the estimate
   * - 6
     - quotient
   * - 7
     - partial products of the low 33 bits of ``quotient q``
   * - 8
     - low word of ``t`` minus the low partial product, and the middle column
   * - 9
     - ``r`` in ``[0, 3q)``
   * - 10
     - ``r - 2q``, ``r - q`` or ``r``, whichever lies in ``[0, q)``

Stage 4 leaves out the partial product ``t1[15:0] mu[15:0]``. It is below
``2^32`` and moves the estimate by less than one half, so the error of the
quotient stays at most 2 and ``r`` below ``3q``. As in ``dbf_mont_mul``, the
first stage multiplies the inputs directly, and the caller must hold them
while ``enable`` is low to keep that stage quiet.

Modular adder and subtractor
----------------------------

``dbf_mod_add`` and ``dbf_mod_sub`` take ``a`` and ``b`` in ``[0, q)`` and
return ``a + b mod q`` and ``a - b mod q`` on ``s`` one enabled cycle later.
Both compute the plain and the corrected result in parallel and select on the
carry. All ports are 32 bits wide except ``clk`` and ``enable``.

FIFO and skid buffer
--------------------

``dbf_fifo`` is a first-word-fall-through FIFO of ``DEPTH`` words of ``WIDTH``
bits. ``m_data`` shows the oldest word whenever ``m_valid`` is high, and
``count`` gives the occupancy. ``s_ready`` is low only while the FIFO is full,
so a full FIFO does not take a word in the cycle it gives one out. Words are
held in registers, so the FIFO suits shallow queues.

``dbf_ram_fifo`` has the same ports and behaves like ``dbf_fifo``, except
that its words are kept in a ``dbf_ram_1r1w`` and the head is the read
register of that RAM. A word pushed in cycle ``t`` is shown on ``m_data``
from cycle ``t + 2``, and a FIFO that is popped every cycle gives one word per
cycle while it holds two or more. ``count`` includes the head, and ``s_ready``
is low only while ``count`` equals ``DEPTH``. A write never meets a read of the
same address, so the FIFO does not depend on the read-during-write behavior of
the macro. It serves queues whose entries span many lanes, because no pointer
or enable of its own reaches the data bits. Its bound checker
``dbf_ram_fifo_sva`` checks the words against a reference queue and checks
that a word held for a cycle without a pop is shown at the head.

``dbf_skid`` is a register slice of two entries that passes one word per
cycle with a registered ``s_ready``. ``s_ready`` falls one cycle after the
downstream side stalls, and the word arriving in that cycle goes to the skid
entry. During ``rst`` and in the cycle after it, ``s_ready`` is low.

``dbf_wide_skid`` behaves exactly like ``dbf_skid`` and serves rows of
thousands of bits. Its two data entries are split into groups of ``GROUP_W``
bits (32 by default). Each group loads and selects on its own
``dbf_copy_reg`` copy of the two valid flags, loaded from their next state.
Synthesis folds the load enables into the logic of every bit, so a copy
reaches each bit of its group twice and drives about ``2 GROUP_W`` loads. A
group loads on ``s_valid`` without the handshake, because only the flags say
which entry holds a word. ``m_ready`` and ``s_valid`` reach a few gates in
every group. The checker ``dbf_skid_sva`` is bound to both modules.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_valid``, ``s_ready``, ``s_data``
     - in, out, in
     - 1, 1, ``WIDTH``
     - input stream
   * - ``m_valid``, ``m_ready``, ``m_data``
     - out, in, out
     - 1, 1, ``WIDTH``
     - output stream
   * - ``count``
     - out
     - ``log2(DEPTH + 1)``
     - FIFO occupancy (``dbf_fifo`` and ``dbf_ram_fifo``)

Register copies
---------------

``dbf_copy_reg`` registers one control or data net ``COPIES`` times, so that
a net reaching a whole unit is driven from several registers, each serving one
group of lanes, banks or stages. The copies are marked ``keep``, because
synthesis would otherwise merge identical registers back into one. With
``RESET`` set, every copy is reset to ``RESET_VALUE``. Datapath copies are
built with ``RESET`` clear. A copy follows its input one cycle later, so the
source must be decided a cycle ahead of its use. The bound checker
``dbf_copy_reg_sva`` asserts that every copy equals the input of the cycle
before.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``d``
     - in
     - ``WIDTH``
     - source
   * - ``q``
     - out
     - ``COPIES x WIDTH``
     - copy ``i`` in bits ``i WIDTH`` upward

Scratchpad row reader
---------------------

``dbf_row_reader`` is the read side shared by the lane units. A unit's
sequencer offers the next read on ``s_valid`` with its row, mode, ``k``,
``c``, boost and a tag of ``TAG_W`` bits. The reader takes it when
``s_ready`` is high, holds it in a request register until
``m_rd_req_ready``, and carries the tag down a line of
``DBF_SPM_RD_LATENCY`` registers, so that ``rsp_tag`` is valid with the read
data and ``early_tag`` a cycle before it. A read is taken only while one of
the ``CREDITS`` places of the unit's queue is free. A place is taken by every
accepted read and by ``credit_take``, and given back by ``credit_return``.
``quiet`` is high while no request is held and no read is in flight.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_valid``, ``s_ready``
     - in, out
     - 1, 1
     - next read offered and taken
   * - ``s_row``, ``s_mode``, ``s_k``, ``s_c``, ``s_boost``
     - in
     - ``ROW_W``, 1, ``LOG_L``, ``LOG_L``, 1
     - read request fields
   * - ``s_tag``
     - in
     - ``TAG_W``
     - tag returned with the data
   * - ``credit_take``, ``credit_return``
     - in
     - 1, 1
     - queue place taken without a read, place given back
   * - ``credit_free``, ``quiet``
     - out
     - 1, 1
     - a place is free, no read outstanding
   * - ``m_rd_req_*``
     - out, ``m_rd_req_ready`` in
     - as the scratchpad client port
     - read request
   * - ``early_valid``, ``early_tag``
     - out
     - 1, ``TAG_W``
     - tag one cycle ahead of the read data
   * - ``rsp_valid``, ``rsp_tag``
     - out
     - 1, ``TAG_W``
     - tag in the cycle of the read data

Wrappers
--------

``dbf_ram_1r1w`` is a RAM of ``DEPTH`` words of ``WIDTH`` bits with one read
and one write port. Read data appears one cycle after ``rd_en`` and holds
until the next read. A read and a write of one address in one cycle return
the old word. The simulation model keeps its words in an array named ``mem``.
While ``sleep`` is high the contents are kept and both ports must be idle. An
access while asleep is ignored by the model and fails an assertion of its
bound checker.

With ``DBF_RAM_MACROS`` defined, as in the synthesis targets, an array of
more than 4,096 bits is built from the platform's 128 by 64 two-port register
file macro (``fakeregfile_128x64``), tiled over the depth and the width, and
smaller arrays stay in flops. The macro has no simulation model, so
simulation always uses the model above. The read-during-write behavior of the
macro is not characterized, and callers must not rely on the old word there
in a macro build.

``dbf_clock_gate`` opens ``clk_out`` for a cycle when ``enable`` or
``test_enable`` is high at the falling edge before it. The model is a latch
transparent while ``clk_in`` is low followed by an AND gate. It is not yet
mapped to the integrated clock-gating cell of the standard-cell library.

``dbf_reset_sync`` asserts ``rst_out`` as soon as ``rst_in`` rises, without a
clock, and releases it on the second rising edge of ``clk`` after ``rst_in``
falls. Its second stage is repeated ``COPIES`` times (1 by default), one flop
for each bit of ``rst_out``, so that every block that takes the reset is
driven from a flop of its own. Copy ``k`` also loads ``hold_next[k]`` at each
edge, which keeps it asserted in the cycle after an edge at which
``hold_next[k]`` was high. The hold input carries the next state of a reset
raised in the clock domain itself, such as a soft reset, so that the copy
carries that reset without a cycle of delay. The first stage and the copies
are the only flops in the design with an asynchronous set.

``dbf_iso_clamp`` drives ``q`` with its parameter ``CLAMP_VALUE`` while ``iso``
is high and with ``d`` otherwise. It has no state. It stands for the
isolation cells that a power-aware flow places at the outputs of a switched
domain, and the ASAP7 library has none, so synthesis maps it to ordinary
gates.

Synthesis
---------

``make synth-<name>`` synthesizes one block with the OpenROAD flow scripts
for the ASAP7 platform (Yosys with the slang front end) and times the netlist
with OpenSTA at the slow corner (RVT, SS). The clock is 2,500 ps. Inputs and
outputs carry 500 ps of external delay, and ``rst`` is timed as data like
every other input (doc/synthesis.rst, "Exceptions"). ``make synth-block SYN_TOP=<module>
SYN_FILELIST=<lists>`` runs any other module. Placement and routing are not
run by these targets, so wire delays are not included.

.. list-table::
   :header-rows: 1

   * - Target
     - Module
     - Worst setup slack
     - Cells
   * - ``make synth-mont``
     - ``dbf_mont_mul``
     - 675.1 ps
     - 18,210
   * - ``make synth-barrett``
     - ``dbf_barrett_mul_add``
     - 793.2 ps
     - 19,368
   * - ``make synth-butterfly``
     - ``dbf_ntt_butterfly``
     - 632.0 ps
     - 23,231
   * - ``make synth-ram``
     - ``dbf_ram_1r1w``, 256 by 32 bits
     - 1,720.4 ps
     - 84 and two macros

The worst path of ``dbf_mont_mul`` runs from the ``b`` input through the
first 16 by 16 partial product into stage 1. That of ``dbf_barrett_mul_add``
runs from the ``a`` input through ``a[31:16] b[15:0] + c[31:16]`` into
stage 1, and no path between stages has less slack.

The whole cluster is synthesized module by module and timed at both sizes
by the targets of doc/synthesis.rst (``make synth-cluster-reduced`` and
``make synth``).

Verification
------------

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``test-mont_mul``
     - 21 moduli (786,433, 1,179,649, 65,537, ``2^31 - 1``, 3, eight random
       odd moduli just below ``2^31`` and eight near ``2^17``), 4,000 operands
       each with corner values, ``enable`` low on a quarter of the cycles,
       against a testbench computation of ``a b mod q`` followed by 32 modular
       halvings
   * - ``test-barrett_mul_add``
     - moduli of 17 to 31 bits, random and near ``2^31`` and ``2^17``, with
       operands and addend of 0, ``q - 1`` or random words below ``q``, a new
       modulus on every operand in the last phase, against
       ``(a b + c) mod q`` computed in 64 bits
   * - ``test-mod_arith``
     - adder and subtractor over four moduli with random enable
   * - ``test-fifo``
     - depths 1, 4 and 5 with random valid and ready against a queue model,
       a reset in mid-traffic and a word offered in the first cycle after it
   * - ``test-skid``
     - the same traffic, at most two words held, one word per cycle at full
       rate
   * - ``test-lib_misc``
     - RAM against a model with read and write collisions and sleep, clock
       gate levels and edges with the enable changing while the clock is high,
       reset synchronizer assertion and two-edge release

The checkers in ``dv/checkers/dbf_lib_sva.sv`` are bound to every instance of
the FIFO, skid buffer, RAM and reset synchronizer in any testbench that
compiles them. They check that ``m_valid`` holds and ``m_data`` is stable
until taken, the FIFO count against its pushes and pops, that a full FIFO
refuses and an empty one offers nothing, the skid entry rules and that no RAM
is accessed while asleep. For the reset synchronizer they check that every
copy is set while ``rst_in`` is high and in the cycle after, that a copy held
at the last edge is set, and that copies not held agree. ``test-lib_misc``
runs one copy with its hold input low, so copies and hold inputs run only in
the always-on slice of the top-level tests.

``dbf_wide_skid`` has no library test of its own. It is exercised as the
chain output of ``test-ewu_reduced`` and ``test-p2u_reduced``, under random
``m_ready`` and with ``dbf_skid_sva`` and its reference queue bound.
