Command processor
=================

The command processor (``dbf_cp``) fetches instructions from the four command
rings, checks them, holds up to ``WINDOW_DEPTH`` of them in a window, issues
each one to its unit when the buffers it names are free of hazards, and writes
one completion record for every instruction that enters the window. It is
built from the modules below.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``dbf_cp_fetch``
     - ring state, burst requests, instruction buffers, burst splitter, held producers, slot reservations
   * - ``dbf_cp_decode``
     - field checks in status-table order, buffer spans, modulus checks
   * - ``dbf_cp_bound``
     - exact ``K Amax Bmax < 2^71`` test, five stages of 16 x 16 products and sums
   * - ``dbf_cp_pair``
     - joins a producer with its consumer and applies the chained-pair rules
   * - ``dbf_cp_window``
     - window slots, dependency and age matrices, finish, leave, cancellation, halt
   * - ``dbf_cp_issue``
     - issue choice, poison check, issue queues, done arbiter
   * - ``dbf_cp_queue``
     - one unit's slots in window order, with a registered head
   * - ``dbf_cp_poison``
     - one poison bit per buffer, retained
   * - ``dbf_cp_cpl``
     - completion ring position, phase, record requests and responses

Pipeline
--------

An instruction takes the stages below from the fetch buffer to its unit. Every
stage ends in a register. The deepest logic is in window entry (a compare of
the new ranges with every slot) and in the leave stage (status, cancellation
and the next ready bits). At the full size the command processor meets
2.5 ns without placement, with 438.8 ps to spare between registers and
370.0 ps from its inputs (doc/synthesis.rst). The choice of the next slot
to leave, which had the least margin (30.3 ps), is split over two cycles as
described under Finish and leave.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - D0
     - the splitter takes one instruction a cycle from a finished burst
   * - D1
     - opcode class, unit, reserved and unused fields, alignment, table limits, spans, K and beta ranges
   * - D2
     - span ends, ``BUFFER_RANGE``, ``OVERLAP``, moduli loaded, ``MOD_ROOT``
   * - D3 to D5
     - wait for the bound result
   * - P
     - first failing check in table order and ``UNIT_ABSENT``, then the pair rules; a producer waits here one cycle for its consumer
   * - E
     - window entry: slot choice, dependency row, age row, queue push
   * - I0
     - the oldest waiting instruction of each unit is offered if its dependency row is clear, one instruction or pair is chosen
   * - I1
     - instruction read from the window RAM, the slot's five ranges registered
   * - I2
     - poison check, then push to the unit's issue queue or finish with ``POISONED``

An instruction is offered on ``m_issue_valid`` one cycle after I2, so the
earliest issue is 4 cycles after window entry and 10 cycles after D0. The
choice at I0 takes one instruction or one pair a cycle over all units. Each
unit has an issue queue of 4 entries, and a unit is chosen only while its
queue and the stages I1 and I2 hold fewer than 4 of its instructions, so a
ready unit takes one instruction a cycle.

Fetch
-----

A ring is eligible when ``cfg_fetch_enable`` and its enable are set, it is not
halted, it has no burst outstanding and ``RING_TAIL`` differs from its fetch
pointer. Eligible rings are served round robin. A burst asks for the smallest
of the instructions up to TAIL, the instructions up to the next boundary of 16,
the free window slots and the free places in the instruction buffer (32), and
starts at the 64-byte beat that holds the first of them. The slots and buffer
places are reserved when the burst is chosen, so entry never waits for a slot
and a response is never refused. At most 8 bursts are between request and
splitter at once.

Beats are written to two instruction FIFOs in turn, and a burst is handed to
the splitter only after its last beat. A burst with an SLVERR or DECERR on any
beat is dropped as a whole: the splitter sends one ``FETCH_ERROR`` record in
its place, releases the other reservations and stops the ring until
``RING_RESUME``.

A chained producer that is the last instruction of its burst is moved to the
ring's hold register and keeps its slot. It is sent to decode in the cycle
before its consumer, which is the first instruction of the ring's next burst.
The ring's fetch pointer has already moved past the producer, so the next
burst starts at the consumer. ``RING_HEAD`` advances only at window entry, and
stays at a held producer.

No instruction after a ``MODLOAD`` leaves the splitter until that ``MODLOAD``
has left the window, except the consumer of a ``MODLOAD`` that has CHAIN set.
Decode therefore reads ``mod_loaded`` and ``mod_valuation`` only for
instructions that no unfinished ``MODLOAD`` precedes.

Decode
------

Decode runs every check of the status table in table order and keeps the
first that fails. The checks of each status are listed below. Where a check
needs a count (moduli, limbs or rows), it uses the raw field values.

.. list-table::
   :header-rows: 1

   * - Status
     - Check
   * - ``ILLEGAL_OPCODE``
     - opcode not in the opcode table
   * - ``ILLEGAL_FIELD``
     - reserved bit set, ACC other than KSIP, FORM other than AUTO, SPLIT other than BCONV and MATMUL, CSEL non-zero outside a consumer, LOGN or MOD non-zero where unused, ADDR or AUX misaligned, MOD plus its count of moduli beyond the table, RESCALE AUX[5:0] beyond the table, zero rows for LOAD2D, STORE2D and ROWLOAD, AUTO ``k`` even or not below ``2N``
   * - ``BUFFER_RANGE``
     - a named span ends past ``8D/L`` buffers, evaluated only when LOGN is in range or unused
   * - ``LOGN_RANGE``
     - LOGN outside the build's range
   * - ``MOD_NOT_LOADED``
     - any of the moduli used not loaded, and RESCALE AUX[5:0]
   * - ``MOD_ROOT``
     - NTT and INTT with valuation below ``LOGN + 1``
   * - ``K_RANGE``
     - BCONV K outside 1 to 15, MATMUL K outside 64 to 4,608
   * - ``OVERFLOW_BOUND``
     - BCONV and MATMUL with ``K Amax Bmax >= 2^71``
   * - ``BETA_RANGE``
     - P2LIFT and P2RECOVER with beta above 31
   * - ``OVERLAP``
     - AUTO, BCONV and MATMUL destination meets the source, P2LIFT and P2RECOVER destination meets a source other than limb for limb, KSIP destinations meet

Spans in buffers are as follows. A limb covers ``N / N_min`` buffers. BCONV
reads K limbs and writes M limbs. MATMUL reads K rows from SRC0 and writes M
rows from DST0, rounded up to whole buffers. LOAD2D, STORE2D and ROWLOAD cover
their rows rounded up to whole buffers. KEYEXP reads the one buffer that holds
its seed row. P2LIFT writes, and P2RECOVER reads, ``m`` limbs. The streamed
source of a consumer and the destinations of a producer are not named.

A pair is checked as one. A half whose own checks fail keeps its status. A pair
that breaks a pair rule (path, CHAIN on the consumer, LOGN, CSEL, beta 0) gives
``CHAIN`` to the producer and ``CHAIN_PARTNER`` to the consumer, unless a half
failed its own checks. Otherwise a half whose partner failed gets
``CHAIN_PARTNER``, and then ``UNIT_ABSENT`` is applied. A consumer with CHAIN
set ends its pair and does not start another.

Window and scoreboard
---------------------

Each slot holds the instruction's control state in flops (valid, finished,
issued, queued, pair, producer, consumer, fence, barrier, unit, ring, status)
and its five buffer ranges (SRC0 to SRC2, DST0 and DST1) as start and end. The
instruction and its record fields are held in RAMs. A pair takes two slots,
the producer in copy A of each RAM and the consumer in copy B, so both halves
are written in the entry cycle and read in the issue cycle.

At entry the new instruction's ranges are compared once with the ranges of
every slot in the window, and the result is stored as its dependency row. Bit
``j`` is set when slot ``j`` writes a buffer the new instruction reads or
reads or writes a buffer it writes, or when slot ``j`` is a FENCE or MODLOAD.
A FENCE or MODLOAD depends on every slot. The destinations that a KSIP with
ACC reads are also among its writes, so the write comparisons order them. The
two halves of a pair share the union of their rows and do not depend on each
other, so an in-place pair can issue. When a slot leaves, its column is
cleared in every row. A registered ready bit per slot is set when the slot is
valid, unissued, unfinished and its row is clear, so issue reads one bit per
unit and never searches the window.

The age row of a new slot is the set of valid slots at entry, and the consumer
of a pair also names its producer. It is used only to find the younger
instructions of a ring at cancellation.

Each unit has a queue of slots in window order (``dbf_cp_queue``), pushed at
entry. The head of a queue is that unit's oldest waiting instruction, so
``unit_lookahead`` is the queue's valid. A head is offered when it is ready,
its ring is not blocked, its unit's clock is ready and its issue queue has
room. A pair is offered from its producer's unit when the consumer is also
at the head of its unit's queue, both issue queues are empty, and the stream switch shows room in
the producer's and the consumer's route queues (``chain_out_room``,
``chain_in_room``). The two halves then sit at the
heads of their issue queues together, and each half's ``m_issue_valid`` is
held low until the other half's unit shows ``m_issue_ready``, so both halves
transfer in the same cycle. A unit must therefore drive ``s_issue_ready``
without regard to ``s_issue_valid``, or the two ports would form a loop. Older instructions of either unit are ahead of the pair in
their queues and issue first, so the pair never holds back an instruction it
waits for. A cancelled head is dropped from its queue without issue. A slot
cannot leave the window while it is still in a queue.

Every LOAD, LOAD2D and MODLOAD pushed to the memory unit's queue is also
given to the memory unit on the preview port (``m_preview_valid``,
``m_preview_slot``, ``m_preview_instr``) in the cycle after its entry, from a
register. The port has no ``ready``, so entry never waits for it. The memory
unit uses it to find the loads that entered the window before a failed
store's report (Memory unit, "Memory order").

The head of each queue is held in a register together with its pair partner's
slot and unit, so the choice at I0 starts from registers and reads the
window's slot state (ready, finished, pair, producer, ring) with one lookup
per head and per partner, none of them behind another. A slot pushed while
its queue is empty, or while the last head is taken, goes straight to the
head register, so a head is still offered in the cycle after entry. Such a
slot takes its partner from the push itself, because the window gives every
push the slot and unit of the other half of its entry
(``queue_push_partner``), which are known from the entry registers before
the entry checks decide the push. A slot that moves up from the queue's
storage entered at least a cycle earlier and takes its partner from the
window's slot state as it moves. The queue's storage is written on
every push, so that its write enables do not wait for the choice of the
cycle.

Poison bits are checked at I2 for every buffer the chosen slots read, which is
SRC0 to SRC2 as decode named them and, when ACC is set, DST0 and DST1. Decode
accepts ACC on KSIP alone, so the ACC bit of the instruction read at I1
selects the destination checks. A half with a hit finishes with ``POISONED``
and its partner with ``CHAIN_PARTNER``. The bits are final by then, because
every older writer of those buffers has left and no younger writer can issue
before the reader.

Finish and leave
----------------

A slot finishes when its unit reports it, when it fails decode, when it is
poisoned, when it is cancelled, or, for a FENCE, when its row is clear. One
report a cycle is taken from the done ports, round robin. Finished slots leave
one a cycle, round robin, while the completion ring has room for the record
and the record queue has space. Both halves of a pair must have finished
before either leaves. An OK half whose partner failed leaves with
``CHAIN_PARTNER``, and the failure of the first half to leave sets
``CHAIN_PARTNER`` on an OK partner.

The ready bits of the leave choice are registered from the slot state of the
cycle before, so the partner lookup and the round robin fall in different
cycles. A slot that is ready stays ready until it leaves, so a registered bit
is never wrong, only one cycle late. The slot picked in a cycle is cleared
from the registered bits at the same edge, so the slot that is leaving is
never in the bits that the choice reads. The choice takes the first ready
slot at or above the round-robin pointer, or else the first ready slot, in
one-hot form, and encodes it to a slot number. The window proof (``make
formal-cp_window``) holds for this choice with its harness unchanged,
including the bound of ``WINDOW_DEPTH + 1`` cycles on the leave of a finished
slot.

In the leave cycle the slot's column is cleared from every dependency and age
row, its record is queued, and the poison bits of its written buffers are
updated: cleared when it leaves OK, set when a LOAD, LOAD2D or RECV that
issued leaves with any failure. A status other than OK and ``CANCELLED``
halts the ring (the first failure only sets ``RING_STATUS``) and, in the same
cycle, finishes every younger unissued slot of the ring as ``CANCELLED``. While
a failed slot of a ring waits to leave, no slot of that ring is chosen for
issue, so a slot is never issued and cancelled in one cycle. An instruction
of a halted ring that enters after the halt enters as ``CANCELLED``.

.. list-table::
   :header-rows: 1

   * - Event
     - Timing
   * - done report accepted
     - cycle ``t``
   * - slot finished
     - ``t + 1``
   * - slot ready to leave
     - ``t + 2``
   * - slot chosen to leave
     - ``t + 3`` at the earliest
   * - leave: dependencies, poison, halt, cancellation
     - ``t + 4``
   * - dependent instruction chosen for issue
     - ``t + 5``
   * - record on ``m_cpl_req``
     - ``t + 5``
   * - ``evt_cpl_written``
     - one cycle after the record's response

The completion ring is full when one more record would make ``CPL_TAIL + 1``
equal ``CPL_HEAD``. Records are written in leaving order at
``CPL_BASE + 16 CPL_TAIL`` with the phase bit of the current pass, and up to
16 record writes may wait for a response. A write answered with SLVERR or
DECERR raises ``evt_cpl_error`` with its response and address, and the ring
still advances.

Records
-------

The ``FETCH_ERROR`` record of a failed burst takes a window slot but no SEQ
value, since no instruction of the burst enters the window. It carries the
SEQ of the next instruction to enter, TAG 0, opcode 0 and the index of the
first instruction of the burst, or of the held producer when one was waiting
for that burst, so a resume at that index fetches the producer again.

Resets and restart
------------------

``rst`` clears the window, queues, fetch state, held producers and record
queues. ``retained_rst`` clears the retained state: the poison bits, each
ring's ``RING_HEAD``, halt flag and failure, the SEQ counter and the
completion ring's tail and phase. After ``rst`` alone each ring fetches again
from its ``RING_HEAD``. ``RING_RESUME`` is taken only when the ring is halted
and has nothing in the window, in decode or in the fetch buffers, and it sets
``RING_HEAD`` and the fetch pointer and drops a held producer.
``ring_in_window`` reports the same condition. ``cfg_ring_size_write``
returns ``RING_HEAD`` and the fetch pointer to zero.

Choices left open by the specification
--------------------------------------

* Loads and stores that meet in memory are ordered by the memory unit, which
  receives them in window order. The command processor compares buffers only.
* The spans of MATMUL are rows, following the opcode table, while its field
  table names limbs.
* ``BUFFER_RANGE`` is not evaluated when LOGN is out of range.
* Dependencies clear when the older slot leaves, not when its unit reports.
* ``unit_busy`` is set from the choice of an instruction for the unit until
  its report is taken.

Verification
------------

The unit testbench drives every port with behavioral models: a memory behind
the fetch and completion ports with random latency, random ready and SLVERR on
fetch bursts and record writes, a model of each unit with random latency that
reports in order and sets a modulus table entry when it finishes a MODLOAD,
a host that writes rings, consumes records and resumes halted rings, and a
unit clock gate that opens after look-ahead. A scoreboard written from the
interface specification checks, after each run, that SEQ is unique and
contiguous over instruction records, that each ring's records follow ring order with jumps only to a
resume index, that every record's TAG, INDEX and opcode name the instruction
in the ring, that each status is the one the specification gives (walked in
SEQ order with its own decode rules, poison bits and modulus table), that no
instruction issues before an older conflicting one or an older FENCE or
MODLOAD has finished, that each unit receives its instructions in window
order, that every load issued to the memory unit was previewed after the
previous issue of its slot, that pair halves transfer in the same cycle, that no record is
written into a full ring, and that every instruction written has a final
record. A further check takes, for every instruction, the last fetch beat
without an error that delivered it before its first record, and requires
``cp_idle`` to be low from the cycle after that beat to the record, unless a
reset falls in between. The bound checker ``dbf_cp_sva`` holds the handshake and reset
properties of the ports. ``dbf_cp_queue_sva`` compares every unit queue with
a reference queue of the slots pushed, and ``dbf_cp_issue_sva`` checks that
at most two slots are pushed in a cycle and that the partner held with a
pair head is the one the window holds. Each of the two fired in
``cp_random`` on a copy of the RTL with a fault planted in it (a push taken
straight to a head that was kept, and the wrong slot given as the partner
of a push).

The placement sweep runs P2LIFT and P2RECOVER with the single limb at every
offset from one limb below the first of the ``m`` limbs to ``m`` limbs above
it, for ``m`` from 1 to 3 at every log2 N of the build. Its expected status
is worked out from the offset alone, and the scoreboard checks it again with
its own decode rules. The sweep also holds, at two buffers a limb with beta
31, P2LIFT with DST0 at SRC0 + 1 and SRC0 - 1 and P2RECOVER with DST0 at
SRC0 + 1 and SRC0 + 3, which fail, one disjoint placement of each opcode, and
a chained P2LIFT and P2RECOVER whose unnamed side would fail the rule.

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
   * - ``cp_directed``
     - each decode status with its expected code, chain rules, a producer at a burst boundary and one at TAIL, an in-place pair, the pair that waits on an older NTT, FENCE, MODLOAD, a reader held behind a failing load that must be cancelled, poison across rings, KSIP with ACC over a poisoned DST0 or DST1 alone and as a consumer, and without ACC, a full completion ring that stalls and recovers, fetch errors, and the placement sweep
   * - ``cp_random``
     - four rings of 300 random instructions with pairs and illegal fields, seeds 1 and 2, and seeds 3 and 4 with unit, fetch and record-write errors
   * - ``cp_reset``
     - a soft reset (``rst`` with ``retained_rst``) in mid-traffic, a host access in the first cycle after it, and a compute reset alone of a drained block, which keeps ring positions, SEQ, poison bits and the completion ring
   * - ``cp_random_full``
     - the placement sweep, and the full-size build with errors, seed 5

Results
-------

Every test above passes. The registered queue heads leave the issue timing
as it was: the completion records of every test above, with their cycle
numbers, are the same as with heads read from the queue storage, and the 39
reduced-size top-level tests pass with the same figures as in the README.
At the full size ``top_smoke``, ``top_corner_moduli``,
``top_ntt_throughput``, ``top_size_change`` and ``top_outstanding`` pass as
well, with 99.05% NTT throughput, no cycle lost per size change and 32
reads and 16 writes outstanding on both masters. ``top_kxu_rate`` was not
run.

The directed test releases 56 independent
instructions for seven units at once behind a FENCE and measures the issue
rate from the first issue to the last.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
   * - issue rate after a fence, instructions per cycle
     - 1.00
     - 1.00
