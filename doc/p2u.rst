Power-of-two limb unit
======================

The power-of-two limb unit (``dbf_p2u``) runs P2LIFT and P2RECOVER, which
move a limb mod ``2^beta`` onto ``m`` scratch primes and back with the
arithmetic of the operations manual. It has ``L`` identical lanes, each with
three Montgomery multipliers (``dbf_mont_mul``), two low-word multipliers and
a 24-stage pipeline, and one set-up engine that computes the constants of an
instruction's prime set on a single Montgomery multiplier. The limbs of an
instruction sit one after another from DST0 (P2LIFT) or SRC0 (P2RECOVER), so
limb ``i`` starts at buffer ``DST0 + i N / N_min``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Reduced size
     - Use
   * - ``LANES``
     - 256
     - 16
     - words per row (``L``)
   * - ``BANK_DEPTH``
     - 32,768
     - 256
     - rows in the scratchpad, which sets ``ROW_W``

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst``
     - in
     - 1
     - clock and synchronous reset
   * - ``s_issue_valid``, ``s_issue_ready``
     - in, out
     - 1
     - issue handshake
   * - ``s_issue_instr``
     - in
     - 256
     - instruction
   * - ``s_issue_slot``
     - in
     - 6
     - window slot, returned with the done report
   * - ``s_issue_chain_in``, ``s_issue_chain_out``
     - in
     - 1
     - P2RECOVER takes its limb from ``s_chain_*``, P2LIFT sends its limb to ``m_chain_*``
   * - ``m_done_valid``, ``m_done_ready``
     - out, in
     - 1
     - done handshake
   * - ``m_done_slot``, ``m_done_status``
     - out
     - 6, 8
     - slot and status of the finished instruction
   * - ``m_rd_req_*``, ``s_rd_rsp_*``
     - 
     - 
     - scratchpad read client, rank ``DBF_CLIENT_P2U``, whole rows only
   * - ``m_wr_req_*``
     - 
     - 
     - scratchpad write client, whole rows only
   * - ``s_chain_valid``, ``s_chain_ready``, ``s_chain_data``, ``s_chain_last``
     - in, out, in, in
     - 1, 1, ``32 L``, 1
     - chained input rows (consumer slot 2 of the stream switch)
   * - ``m_chain_valid``, ``m_chain_ready``, ``m_chain_data``, ``m_chain_last``
     - out, in, out, out
     - 1, 1, ``32 L``, 1
     - chained output rows (producer slot 3 of the stream switch)
   * - ``lookup_index``
     - out
     - 6
     - modulus table lookup port 2
   * - ``lookup_q``, ``lookup_q_inv_neg``, ``lookup_r2``, ``lookup_loaded``
     - in
     - 32, 32, 32, 1
     - entry named by ``lookup_index`` in the cycle before

Arithmetic
----------

Let ``R = 2^32`` be the Montgomery radix and ``p_0``, ``p_1``, ``p_2`` the
scratch primes, entries MOD, MOD + 1 and MOD + 2. The lanes use these
constants, all formed by the set-up engine.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Used by
   * - ``r_i``
     - ``R mod p_i``
     - P2LIFT, limb ``i``
   * - ``u_01``
     - ``p_0^-1 R mod p_1``
     - P2RECOVER, ``m >= 2``
   * - ``u_012``
     - ``(p_0 p_1)^-1 R mod p_2``
     - P2RECOVER, ``m = 3``
   * - ``u_1``
     - ``p_1^-1 R mod p_2``
     - P2RECOVER, ``m = 3``
   * - ``w_01``
     - ``p_0 p_1 mod 2^32``
     - P2RECOVER, ``m = 3``
   * - ``w``
     - ``P mod 2^32``
     - P2RECOVER

P2LIFT takes word ``a`` mod ``2^beta``, centers it to ``c`` and forms ``|c| mod p_i`` as the Montgomery
product of ``|c|`` and ``r_i``, then replaces a non-zero result ``y`` by
``p_i - y`` when ``c`` is negative. One lane output row is one row of limb
``i``.

P2RECOVER forms the mixed-radix digits of ``x = x_0 + p_0 y_1 + p_0 p_1 y_2``
(Garner's method):

* ``y_1 = (x_1 - x_0) p_0^-1 mod p_1``, the Montgomery product of
  ``|x_1 - x_0|`` and ``u_01`` with the sign of the difference applied after;
* ``y_2 = (x_2 - x_0)(p_0 p_1)^-1 - y_1 p_1^-1 mod p_2``, from the products of
  ``|x_2 - x_0|`` and ``u_012`` and of ``y_1`` and ``u_1``, and one modular
  subtraction.

Digits and centering use ``y_1 = y_2 = 0`` for ``m = 1`` and ``y_2 = 0`` for
``m = 2``, which the set-up engine arranges by giving zero constants. The
result needs only the low word of ``x``, which two low-word products and two
additions give. The sign of the centered value needs the whole of ``x``, and
comes from the digits instead. ``P`` is odd, so ``2 x > P`` exactly when
``(y_2, y_1, x_0)`` is above ``((p_2 - 1)/2, (p_1 - 1)/2, (p_0 - 1)/2)`` in
lexicographic order, because these are the digits of ``(P - 1)/2``. The
word written is ``(x - P) mod 2^beta`` in that case and ``x mod 2^beta``
otherwise.

The lane pipeline runs for both opcodes with the same 24 stages. A lift
passes its product through the reconstruction with ``x_0 = 0``,
``p_0 = 1``, ``w_01 = 0``, ``w = 0`` and an all-ones mask, so no result
multiplexer is needed.

Operation
---------

An issued instruction is decoded into one of four table entries in the cycle
after issue. The set-up engine takes the entries in order. It looks up the
three entries from MOD (three cycles) and runs rounds of up to four
Montgomery products, each round taking 12 cycles. The first round forms
``r_i`` and the Montgomery form of ``p_0`` mod ``p_1``. For a recovery with
``m >= 2`` it then forms ``p_0 p_1 R mod p_2`` in three rounds, raises both
bases to ``p - 2`` together in 31 square-and-multiply rounds, and forms
``u_1`` in a last round. The inverses rely on Fermat's theorem, so the
scratch primes must be prime. The engine keeps the inverses of the last prime
set it computed and skips those rounds when the next recovery has the same
``m`` and the same moduli. Because it works one instruction ahead of the
lanes, its time is hidden whenever the instruction before is long enough.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Cycles from issue to first read
   * - P2LIFT, or P2RECOVER with ``m = 1`` or a repeated prime set
     - 21
   * - P2RECOVER with ``m >= 2`` and a new prime set
     - 441

The element sequencer in ``dbf_p2u_reader`` then walks the rows of the
instruction in ascending order, looking up the table entry it names. P2LIFT
reads each source row once, and the beat fires into the lanes once for every
limb, so row ``r`` of limbs 0 to ``m - 1`` leaves the lanes in ``m``
consecutive cycles. P2RECOVER reads row ``r`` of each of its ``m`` limbs in
turn, and the ``m`` words form one beat. No source row is read twice, and a
destination row is written only after the reads of its own beat, so a
destination that coincides with a source limb gets the outcome of reading
every source word before writing any, whatever the grant timing. This covers
P2LIFT with SRC0 at DST0 or at any of its other limbs, and P2RECOVER with DST0
at any of its source limbs. These and disjoint placements are the only ones
that decode accepts (OVERLAP). At any other offset destination row ``r``
lies on a source row other than row ``r``, which is overwritten first where
the walk reads it later. P2LIFT with DST0 one buffer below SRC0 and
P2RECOVER with DST0 one buffer above SRC0, at two buffers a limb, have rows
over later and rows over earlier source rows, so no single read order would
serve them. A chained P2RECOVER takes its beats from ``s_chain_*``
instead, only while no read of an earlier instruction is in flight. Read data
and chained rows share one 11-row operand queue. The sequencer issues a read
through ``dbf_row_reader`` or takes a chained row only while the queue has a
free place, counting the rows in flight, so read data always finds room. The
operand queue is a ``dbf_ram_fifo``, whose rows are held in the RAM wrapper
and reach its head two cycles after they arrive. The eleventh row covers that
extra cycle in the credit loop. The queue input takes read data in exactly
the cycles of ``s_rd_rsp_valid``. The select is driven by registered copies
of the early response flag of ``dbf_row_reader``, one per 64 data bits, which
lead ``s_rd_rsp_valid`` by one cycle. A failed chained P2LIFT pushes filler
rows that carry whatever ``s_chain_data`` holds, because their contents are
undefined.

A beat fires into the lanes once its last word is in the assembly registers
and the four-row result queue has room for it. The whole lane pipeline
stalls while the queue count plus the row on its way to it reaches four. The
result queue is a ``dbf_ram_fifo`` as well. A row stays counted for two
cycles in a stream of one row per cycle, and the fourth row keeps such a
stream moving. The result queue and the write-back are ``dbf_p2u_writer``.
A result row becomes a write request to DST0 at row ``i R + r`` of the
destination limbs, or goes to ``m_chain_*`` through a skid buffer
(``dbf_wide_skid``) for a chained P2LIFT. The done report is raised after the
grant of the last write, or when the last chained row leaves the skid buffer.
Each skid entry carries the instruction number for this. The clock of the unit can be gated once it
has reported every instruction, and a row still held in the buffer would then
be offered again in every cycle. Each 32-bit group of the buffer loads and
selects on its own registered copy of the two valid flags.

Every lane input is driven from a registered copy that serves at most 32
lanes (eight copies at full size, one at the reduced size). The copies are
``dbf_copy_reg`` instances in ``dbf_p2u_lanes``, which also holds the lanes.
Each lane also registers its operand word from the operand queue.

.. list-table::
   :header-rows: 1

   * - Copy register, per 32 lanes
     - Width
     - Source
   * - ``u_control_copy``
     - 5
     - lane enable, fire and slot loads
   * - ``u_constant_copy``
     - 705
     - ``lift`` and the 22 beat and stage constants, in lane port order

The lanes therefore run one cycle behind the beat control and see exactly
its sequence of loads, fires and enables, so a row reaches the result queue
25 cycles after its beat fires, one more than the 24 stages of the lane
pipeline. The stall is decided from registers alone. The extra cycle and
the RAM reads of the two queues change no rate.

With every request granted at once, P2LIFT writes one row per cycle, so it
takes ``m R`` cycles, and P2RECOVER reads ``m`` rows per result row. While
the unit holds no instruction, the lane enable and the set-up multiplier
are idle and every lane register holds.

Errors
------

The command processor checks both opcodes before issue. The unit applies
the checks below again, in this order, and the first failing one gives the
status. The placement rule (OVERLAP) is checked at decode alone.

.. list-table::
   :header-rows: 1

   * - Check
     - Status
   * - the opcode is P2LIFT or P2RECOVER
     - ILLEGAL_OPCODE
   * - entries MOD to MOD + m - 1 loaded
     - MOD_NOT_LOADED
   * - beta at most 31
     - BETA_RANGE
   * - a chained instruction has ``m = 1`` and beta above 0
     - CHAIN

A failed instruction reads and writes no buffer. A failed chained P2RECOVER
still takes its ``R`` rows, and a failed chained P2LIFT sends ``R`` rows of
undefined contents with ``last`` on the final one, so its partner can
finish.

Choices where the contract is silent
------------------------------------

* An instruction with beta 0 that is not chained finishes OK once its modulus
  entries are found loaded, and moves no data.
* Entry numbers MOD + ``i`` wrap at 64. The check that the set lies inside the
  table belongs to the command processor.
* A lift source word at or above ``2^beta`` is taken mod ``2^beta``. A
  recovery residue at or above its prime gives an undefined word.
* The number of rows of a chained stream follows from LOGN, and
  ``s_chain_last`` is not used.

Synthesis
---------

``make synth-p2u_lane`` synthesizes one lane (``dbf_p2u_lane``) with the flow
and constraints given in the common library section. ``make synth-p2u_fanout``
synthesizes the whole unit at full size with its lanes as black boxes and
counts the loads of every net (doc/synthesis.rst). It is not timed.

.. list-table::
   :header-rows: 1

   * - Module
     - Worst setup slack
     - Cells
   * - ``dbf_p2u_lane``
     - 513.7 ps
     - 67,513
   * - ``dbf_p2u`` without lanes, full size
     - not timed
     - 163,078

The worst path runs from the ``b_constant`` broadcast input, with 500 ps of
input delay, into the first partial product of the second multiplier. At 256
lanes the lanes come to about 17.3 million cells. At the full size no net of
the unit drives more than 32 lane inputs. The lane figures were measured
before the queues moved behind the RAM wrapper, and the full-size unit after
it.

Verification
------------

``test-p2u_reduced`` (16 lanes, 256-row banks, seeds 1 to 3) and
``test-p2u_full`` (256 lanes, 32,768-row banks, seed 1, with 24 random
instructions in place of 120) run ``dv/unit/p2u/tb_p2u.sv`` with a
behavioral scratchpad of fixed read latency
and random read and write grants, a random chained producer and consumer,
random done back-pressure and a modulus table of 64 primes (786,433,
1,179,649, 65,537, ``2^31 - 1`` and random primes from ``2^16`` to ``2^31``).
Expected lifts come from the centering rule with 64-bit integers. Expected
recoveries come from the CRT sum ``x = sum x_i M_i (M_i^-1 mod p_i) mod P``
on 128-bit integers, which shares no step with Garner's method, followed by
the centering and the reduction. Destinations start with random words, so a
failed or beta 0 instruction must leave them unchanged, and at each done
report every destination row is compared. A chained P2LIFT must not be
reported before its last row has been taken at ``m_chain_*``.

.. list-table::
   :header-rows: 1

   * - Phase
     - Checks
   * - in place
     - P2LIFT with SRC0 at each of its destination limbs and P2RECOVER with
       DST0 at each of its source limbs, beta 15 and 31 (``m`` = 2 and 3) at
       every log2 N of the build, on three primes between ``2^30`` and
       ``2^31``, at 100% and 35% grant and handshake rates
   * - directed
     - beta = 0, 1, 30 and 31 at every log2 N of the build, both opcodes
   * - round trip
     - P2LIFT then P2RECOVER of its limbs returns the input, for beta 1, 13
       and 31 at every log2 N
   * - random
     - both opcodes, random beta (so ``m`` = 1, 2 and 3), chained producers
       and consumers, lift sources with words at or above ``2^beta``, at 70%
       and 35% grant and handshake rates
   * - errors
     - an unloaded entry among the ``m``, beta above 31, another opcode, and
       a chained half with ``m > 1``, which still moves its chained rows
   * - chain hold
     - a chained P2LIFT whose last row is held at ``m_chain_*`` for 200
       cycles, with the unit clock gated as in the cluster while no
       instruction is in flight. No report may come before the row leaves,
       and the row must leave once.
   * - reset
     - a reset after the first write of a P2LIFT, then an instruction offered
       in the first cycle after it
   * - figures
     - back-to-back lifts at full grant rate, and the set-up time of a
       recovery onto new and repeated primes

The plusarg ``+in_place_only`` runs the in-place phase alone and ends the
test after it.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Reduced size
     - Full size
   * - words written per cycle, back-to-back P2LIFT
     - ``L``
     - 16.0
     - 256.0
   * - cycles from issue to first read, P2RECOVER with ``m = 3``, new primes
     - 
     - 441
     - 441
   * - cycles from issue to first read, P2RECOVER with ``m = 3``, same primes
     - 
     - 21
     - 21

The checker ``dbf_p2u_sva`` (``dv/checkers/dbf_p2u_sva.sv``) is bound in the
unit testbench and in the top-level testbench. It checks that every result
word of an instruction that ran is below its prime (P2LIFT) or below
``2^beta`` (P2RECOVER), that read, write, chain and done requests hold until
taken, that read data arrives exactly for a granted read, never in the same
cycle as a chained row, and always finds room, that the lanes and the set-up
multiplier are idle while the unit holds no instruction, that no chained row
is offered while the unit holds no instruction, that no issue or
chained row is taken in reset or in the cycle after it, and that no row is
written while a read of it by the same instruction is still to be granted. It also checks that a
row leaving the lanes always finds room in the result queue, and that every
copy of the operand queue select equals ``s_rd_rsp_valid``. The lane copies,
the two queues and the chain skid buffer are checked by the checkers of
``dbf_copy_reg``, ``dbf_ram_fifo`` and ``dbf_skid``, which is bound to
``dbf_wide_skid`` as well.

The mutant that sets every bit of the default ``b`` operand of the set-up
multiplier cannot change a result, because the default applies only in
cycles whose ``a`` operand is zero as well. ``make eqy-p2u-row39`` proves the
mutated engine equal to the real one with eqy. Every register is matched by
name and each partition is proved by PDR after SAT sweeping, so the proof has
no depth bound and assumes only that both copies start in the same state.
