Key-expansion unit
==================

The key-expansion unit (``dbf_kxu``) runs KEYEXP. It regenerates a uniform
key limb from a 256-bit seed with one SHAKE128 instance per pair of limb rows
and rejection sampling per modulus, as the operations manual defines it in
"Key expansion". Rows go to the scratchpad at DST0 or, for a chained
producer, to ``m_chain_*`` in limb row order. The unit holds a pipelined
Keccak-f[1600] core that interleaves the instances of many pairs, so that at
full size one permutation finishes every cycle.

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
   * - ``KECCAK_STAGES``
     - 6
     - 2
     - pipeline stages of the Keccak core
   * - ``STAGE_ROUNDS``
     - 4
     - 4
     - Keccak rounds per stage
   * - ``ROW_SLOTS``
     - 32
     - 16
     - rows held between sampling and output, in pairs

``KECCAK_STAGES`` and ``ROW_SLOTS`` follow from ``LANES`` by default (6 and
32 from 128 lanes up, 2 and 16 below). ``KECCAK_STAGES`` times
``STAGE_ROUNDS`` must divide 24, and ``ROW_SLOTS`` must be a power of two of
at least 4.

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
   * - ``s_issue_chain_in``
     - in
     - 1
     - unused, KEYEXP has no streamed source
   * - ``s_issue_chain_out``
     - in
     - 1
     - the rows go to ``m_chain_*`` and no buffer is written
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
     - scratchpad read client, rank ``DBF_CLIENT_KXU``, one seed row per instruction
   * - ``m_wr_req_*``
     - 
     - 
     - scratchpad write client, whole rows
   * - ``m_chain_valid``, ``m_chain_ready``, ``m_chain_data``, ``m_chain_last``
     - out, in, out, out
     - 1, 1, ``32 L``, 1
     - chained key rows, chain producer 2 of the stream switch
   * - ``lookup_index``
     - out
     - 6
     - modulus table lookup port 3
   * - ``lookup_q``, ``lookup_loaded``
     - in
     - 32, 1
     - entry named by ``lookup_index`` in the cycle before
   * - ``lookup_q_inv_neg``, ``lookup_r2``
     - in
     - 32, 32
     - unused

Every read and write is a whole-row access (mode 0, all lanes enabled), and
reads are never boosted.

Operation
---------

Decode
~~~~~~

The unit takes one instruction per cycle and holds at most four from issue
to done report. An issued instruction looks up MOD, and the following three
cycles find the bit length ``b`` of ``q``, the candidate width ``w = b + 3``
and the limit ``k q``, the largest of ``8 q`` to ``15 q`` below ``2^w``.
Because ``2^(b-1) < q < 2^b``, ``k`` is never 16. The multiples are formed
by shifts and adds, so no divider is needed. The seed row (the first row of
SRC0) is then read once, in issue order, and its lanes 0 to 7 are kept with
the instruction. Seeds of queued instructions are read ahead of their rows.

Keccak ring
~~~~~~~~~~~

Each pair of rows of a limb is one context that circulates in a ring of
``KECCAK_STAGES + 4`` registers (``dbf_kxu_ring``). ``KECCAK_STAGES`` of
them are followed by four Keccak rounds each (``dbf_kxu_stage``, built from
``dbf_kxu_round``), and the last four hold the finished state while the
sampler counts its block. A new pair enters the ring with its absorbed block, which is the
42-byte string, the SHAKE byte 0x1F at byte 42 and 0x80 at byte 167, over a
zero state. Because the string fits in one block of 168 bytes, the first
permutation already yields the first output block, and each further
permutation of the same state yields the next one.

At full size 24 rounds sit in the ring, so a context finishes one
permutation per trip of 10 cycles and the core finishes one permutation
every cycle once all ten positions are busy. At reduced size the ring has 8
rounds and 6 positions, a context makes three trips per permutation, and
the core finishes one permutation every three cycles.

When a context returns to the ring input, it goes round again if its pair
needs more words, and otherwise leaves, and the next pair takes its place in
the same cycle. Pairs start in limb order across instructions, each with its
own pair slot. A pair starts only while a pair slot is free. The ring never
stalls, and back-pressure on the output only holds back new pairs.

Sampler
~~~~~~~

``dbf_kxu_sampler`` takes every finished block (the first 1,344 bits of the
state) together with the up to 33 bits left over from the pair's previous
block. It is a ten-stage pipeline.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - align the leftover bits and the block into one stream and cut up to 68
       candidates of ``w`` bits
   * - 2
     - keep candidates below ``k q``
   * - 3
     - count the kept candidates and advance the pair fill, count the
       dropped ones per group of eight
   * - 4
     - distance of each kept candidate from its packed position
   * - 5, 6
     - pack the kept candidates toward slot 0, by the low and then the high
       distance bits
   * - 7 to 10
     - subtract ``8 q``, ``4 q``, ``2 q`` and ``q`` where the word is not
       below them, which leaves ``c mod q`` for every ``c < 16 q``

The pair fill and leftover count of stage 3 return to the context as it
reaches the ring input, three cycles after its block left the last Keccak
stage, which is why the ring has four holding positions. The fill counts
kept words from 0 to ``2 L``, the first ``L`` for the even row and the rest
for the odd row. The packing moves each candidate by the number of dropped
candidates before it, one distance bit per step and low bits first, and no
two candidates ever meet on one slot. At full size a block holds at most 68
candidates and at reduced size the output keeps ``2 L`` slots.

A pair slot spans ``2 L`` lanes, lanes 0 to ``L - 1`` for the even row and
``L`` to ``2 L - 1`` for the odd row, and each lane is one 32-bit RAM
(``dbf_ram_1r1w``) of ``ROW_SLOTS / 2`` words. The packed words of a block
are shifted to the pair's fill position and written into its slot. A block
that crosses from the even row into the odd row writes both halves in one
cycle, and no lane RAM is written twice. Kept words past lane ``2 L - 1``
are dropped. The last block of a pair marks its slot complete.

Output
~~~~~~

Completed pairs leave strictly in start order, which is limb order within
an instruction and issue order across instructions, so a pair that finishes
early waits in its slot. The even row leaves first and the odd row next, and
only the half of the slot that holds the row is read. The slot is freed when
its odd row is read. A row becomes a write request to row ``r`` of DST0,
or goes through a skid buffer to ``m_chain_*`` with ``last`` on row
``R - 1``. One row can leave per cycle. After the last chained row of an
instruction the output waits until that row has left the skid buffer, and the
done report follows it. An unchained instruction reports after the grant of
its last write. Reports come in issue order.

Rate
----

The core yields one block of 1,344 bits per permutation. A modulus of bit
length ``b`` gives ``1344 / (b + 3)`` candidates per block, of which the
fraction ``k q / 2^(b+3)`` is kept, at least 8/9. The lowest yield is about
35 words per block, for ``b = 31`` and ``q`` just above ``2^34 / 9``. Each
pair ends with part of its last block unused, about half a block on average.
Sharing one stream between two rows pays this loss once per 512 words
instead of once per 256.

At full size one permutation finishes per cycle. A pair of 512 words at the
lowest yield needs about 15.03 blocks, so the unit produces about 34 words
per cycle in steady state at the lowest yield and more for moduli that keep
more of their candidates. With one stream per row the same modulus needed
eight blocks for nearly every row, which held the unit at 32 words per
cycle. At reduced size a pair of 32 words nearly always needs one block, and
one permutation finishes every three cycles, so the core could supply about
10.7 words per cycle. A pair holds its slot for about 32 cycles from start to
output at that size, so the eight pair slots allow about 8. The measured
figures are in the verification section.

Synthesis
---------

``make synth-keccak_round`` synthesizes one stage of four rounds with its
output register (``dbf_kxu_stage``, ``ROUNDS`` 4), and
``make synth-kxu_sampler`` the full-size sampler, both with the flow and
constraints given in the common library section. Five rounds do not divide
24, and six would need about 3 ns, so four rounds per stage were chosen
from the stage result.

.. list-table::
   :header-rows: 1

   * - Module
     - Worst setup slack
     - Cells
   * - ``dbf_kxu_stage``, four rounds
     - 513.7 ps
     - 60,986
   * - ``dbf_kxu_sampler``, 256 lanes
     - 1,095.7 ps
     - 225,855

The stage path runs from the state input, with 500 ps of input delay, through
the four rounds into the output register. At full size the six stages come to
about 366,000 cells.

The worst sampler path runs from the leftover count input, with 500 ps of
input delay, through the alignment shifter into the stage 1 candidate
register. Every path between sampler registers has more slack, so the
sampler needs no further pipeline stage at 2.5 ns. The sampler run takes
about 45 minutes of ABC mapping on a shared machine before the timing step.
An earlier run stopped at the flow's memory check, because the pipeline
registers were then unpacked arrays, which the slang front end turns into
memories. They are packed vectors now.

Errors and reset
----------------

An instruction whose modulus entry is not loaded finishes with
MOD_NOT_LOADED. Its pairs take pair slots in order but do not enter the
ring. Unchained, it writes nothing.
As a chained producer it sends ``R`` rows of zeros with ``last`` on the
final one, so its partner can finish.

A reset clears every context, row slot, queue and pointer. Instructions in
the unit are dropped without reports, and their destination rows are left
as far as they were written. No instruction is taken in reset or in the
cycle after it.

Choices where the contract is silent
------------------------------------

* Only the seed row is read, and only its lanes 0 to 7 are used. The other
  fields of the instruction that KEYEXP does not name are ignored.
* The done report of a chained producer follows the transfer of its last
  row, not its entry into the skid buffer.
* Rows of a failed chained producer carry zeros.

Verification
------------

``test-kxu_reduced`` (16 lanes, 256-row banks, 300 random instructions,
seeds 1 to 3) and ``test-kxu_full`` (256 lanes, 32,768-row banks, 24 random
instructions, seed 1) run the same testbench against a behavioral
scratchpad with fixed read latency and random read and write grants, a
modulus table, and random chain and done back-pressure. Expected rows come
from ``dv/unit/kxu/kxu_ref.c``, which uses the SHAKE128 of the reference
model and the sampling rule of the operations manual. Before the test, a
script computes one row with Python's ``hashlib.shake_128`` and the
testbench compares the unit's row with it word for word.

.. list-table::
   :header-rows: 1

   * - Phase
     - Checks
   * - hashlib row
     - row ``L - 3`` of a limb at the largest LOGN with ``q = 2^30 + 3``, the
       first ``min(L, 64)`` words, which is the odd row of its pair
   * - directed
     - 65,537, ``2^31 - 1``, ``2^30 + 3`` and 1,908,874,355 (acceptance
       8/9), each at the smallest and largest LOGN, chained and unchained,
       then an unloaded modulus unchained at the smallest and chained at the
       largest LOGN
   * - random
     - random odd moduli of 17 to 31 bits, random LOGN, 30% chained and 5%
       with an unloaded modulus, under 60%, 25% and 100% grant and
       handshake rates
   * - reset
     - a reset with ten instructions in flight, then a chained instruction
       offered in the first cycle after it
   * - rate
     - eight back-to-back instructions at the largest LOGN per named modulus,
       at full grant rate

Every done slot and status, every written row with its full mask, every
chained row with its ``last`` flag and the number of rows of each
instruction are compared, and a write to a row that belongs to no running
instruction fails the test.

.. list-table::
   :header-rows: 1

   * - Figure, words per cycle
     - Reduced size
     - Full size
   * - ``q`` = 65,537
     - 7.64
     - 56.93
   * - ``q = 2^31 - 1``
     - 7.64
     - 39.06
   * - ``q = 2^30 + 3``
     - 7.64
     - 36.02
   * - ``q`` = 1,908,874,355
     - 6.59
     - 33.81

The reduced figures are those of seed 1. The figures count from the first
issue to the last done report, so they include the decode, seed read and
pipeline latency of the first instruction. At full size the target is 32
words per cycle.

The checker in ``dv/checkers/dbf_kxu_sva.sv`` is bound to every ``dbf_kxu``
by the bind statement at the end of that file, in the unit testbench and in
the top-level testbench alike. It checks that every word
of a row that leaves the unit and every kept word is below its modulus, that
read, write, chain and done requests hold until taken, that every
scratchpad request is a row request with ``k`` and ``c`` zero, that a context
meets its sampled count at the ring input, that a pair is counted done
exactly when its fill reaches ``2 L``, that no block is written into a
completed pair slot, that the odd row of a pair leaves right after its even
row, that the row slots never overfill, that seed data comes only for a
granted read, that the ring state holds while the ring is idle, that no
chained row is offered while the unit holds no instruction, and that nothing
is issued in reset or the cycle after it.
