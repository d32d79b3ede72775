Element-wise unit
=================

The element-wise unit (``dbf_ewu``) runs ADD, SUB, MUL, MAC, SMUL, RESCALE
and KSIP over whole limbs, one row of ``L`` words at a time, with the
arithmetic defined in the interface specification. It reads its operands from
the scratchpad one row per cycle, or takes one of them from a chained
producer, and writes each result row to the scratchpad or sends it to a
chained consumer. Operands and results are plain residues in ``[0, q)``,
except the RESCALE operand from SRC1, which is a residue mod ``p``.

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
     - the CSEL source comes from ``s_chain_*``, the result goes to ``m_chain_*``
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
     - scratchpad read client, rank ``DBF_CLIENT_EWU``
   * - ``m_wr_req_*``
     - 
     - 
     - scratchpad write client
   * - ``s_chain_valid``, ``s_chain_ready``, ``s_chain_data``, ``s_chain_last``
     - in, out, in, in
     - 1, 1, ``32 L``, 1
     - chained operand rows
   * - ``m_chain_valid``, ``m_chain_ready``, ``m_chain_data``, ``m_chain_last``
     - out, in, out, out
     - 1, 1, ``32 L``, 1
     - chained result rows
   * - ``lookup_index``
     - out
     - 6
     - modulus table lookup port 0
   * - ``lookup_q``, ``lookup_mu``, ``lookup_loaded``
     - in
     - 32, 32, 1
     - entry named by ``lookup_index`` in the cycle before

Every read and write is a whole-row access (mode 0, all lanes enabled).
``m_rd_req_boost`` is set on the reads of a chained consumer.

Operation
---------

An issued instruction first looks up its modulus. RESCALE looks up the
dropped modulus ``p`` (AUX[5:0]) in its first cycle and MOD in the second,
so the unit takes a new instruction every cycle, or every second cycle for
RESCALE. The unit holds at most eight instructions from issue to done report
and reports them in issue order. Issue, lookup and decode are
``dbf_ewu_decode``. It writes one table entry per instruction, with the
operand masks, buffer rows, constants and the lane selects of both KSIP
beats, so a row that fires only reads its entry.

The read sequencer then requests the scratchpad rows of the instruction in
limb row order. Within a row the operands are read in the order below, and a
chained operand is skipped.

.. list-table::
   :header-rows: 1

   * - Operation
     - Reads per row
     - Results per row
     - Result rows per cycle
   * - ADD, SUB, MUL, RESCALE
     - SRC0, SRC1
     - 1
     - 1/2
   * - MAC
     - SRC0, SRC1, SRC2
     - 1
     - 1/3
   * - SMUL
     - SRC0
     - 1
     - 1
   * - KSIP, ACC clear
     - SRC0, SRC1, SRC2
     - 2
     - 2/3
   * - KSIP, ACC set
     - SRC0, SRC1, DST0, SRC2, DST1
     - 2
     - 2/5

The sequencer moves from one instruction to the next without a gap, so the
read port is requested on every cycle while reads remain in the unit and the
scratchpad grants them. Reads are issued through ``dbf_row_reader`` against
credits for an eleven-row operand queue, which absorbs the read latency
(``DBF_SPM_RD_LATENCY``) and back-pressure from the result side. Read
responses have no back-pressure. The queue is a ``dbf_ram_fifo``, so its rows
are held in the RAM wrapper and a row reaches the head two cycles after it
arrives. The eleventh row covers that extra cycle in the credit loop.

Operands are gathered per row into five slots (``a``, ``b``, ``c``, ``d0``,
``d1``). A row fires into the lane pipeline once the slots it needs are full.
KSIP fires twice per row, first ``a b`` (with ``d0``) for DST0 and then
``a c`` (with ``d1``) for DST1, and keeps ``a`` between the two. When ``c`` is
the chained operand, the first beat waits for it as well. Otherwise the first
row of DST0 could be written before the producer has read that buffer, which
breaks an in-place pair such as an INTT of ``x`` chained into a KSIP that
writes ``x``. The first word of the next instruction is taken in the cycle
the last row of the current one fires. Chained rows are counted per
instruction, and no more than ``R`` are taken, because a KSIP row frees its
chained slot before its second beat.

No destination row is requested for writing before every read of that row by
the same instruction has been granted. Only KSIP writes a row (DST0, in its
first beat) before its last read of that row (``c``, and ``d1`` with ACC), so
its first-beat result waits at the head of the result queue until the second
beat of the same row has fired. That beat needs ``c``, so with SRC2 equal to
DST0 the read of ``c`` is granted before the new DST0 word is written, however
long the read port is held back. The second beat normally fires one cycle
after the first, at least twelve cycles before the first-beat result reaches
the head of the queue, so the rates are unchanged.

Lane arithmetic
---------------

Each lane holds a front adder and one Barrett multiply-add
(``dbf_barrett_mul_add``), which forms ``(x y + z) mod q`` whenever ``y`` and
``z`` lie in ``[0, q)`` and ``x`` is any 32-bit word. Every operation is one
pass through it. A constant factor enters as ``y`` unchanged, since the result
is in normal form and no operand needs to be pre-scaled.

.. list-table::
   :header-rows: 1

   * - Operation
     - ``x``
     - ``y``
     - ``z``
   * - ADD
     - ``a + b``
     - 1
     - 0
   * - SUB
     - ``a + q - b``
     - 1
     - 0
   * - MUL
     - ``a``
     - ``b``
     - 0
   * - MAC
     - ``a``
     - ``b``
     - ``c``
   * - SMUL
     - ``a``
     - IMM
     - 0
   * - RESCALE, ``b <= (p - 1)/2``
     - ``a + M - b``
     - IMM
     - 0
   * - RESCALE, ``b > (p - 1)/2``
     - ``a + p - b``
     - IMM
     - 0
   * - KSIP, first beat
     - ``a``
     - ``b``
     - ``d0`` with ACC, otherwise 0
   * - KSIP, second beat
     - ``a``
     - ``c``
     - ``d1`` with ACC, otherwise 0

``M`` is ``q`` shifted left until bit 30 is set, the multiple of ``q`` in
``[2^30, 2^31)``. Since ``p < 2^31`` and ``a < q``, the RESCALE sum lies in
``[0, 2^32)`` and is congruent to ``a - [b]`` mod ``q``, so the centered word
needs no reduction before the multiply. The front adder forms the sum with
both offsets while ``b`` is compared with ``(p - 1)/2``.

The reduction needs the Barrett constant ``mu`` of ``q``, which the modulus
table computes once at MODLOAD and returns on ``lookup_mu``. The unit keeps
``q`` and ``mu`` with each instruction and sends them to the lanes with
every row it fires, so rows of different moduli follow each other without a
gap. The constant factor of ADD and SUB (1) and of SMUL and RESCALE (IMM) is
written at decode, and the rows of an instruction may fire from the cycle
after it.

A lane starts at most one row, or one KSIP beat, per cycle, and the
scratchpad and chain never supply more, so one multiply-add per lane
sustains every rate in the table above. The multiply-add inputs load only
when a row fires, so an unused multiplier does not toggle. While no row is in
flight or waiting to fire, the lane enable is low and every lane register
holds.

Lane inputs
-----------

The row control (operand slots, fire, stall) is decided once for the whole
unit, and every lane input is driven from a registered copy that serves at
most 32 lanes (eight copies at full size, one at the reduced size). The
copies are ``dbf_copy_reg`` instances in ``dbf_ewu_lanes``, which also holds
the lanes. The lanes therefore act one cycle after
the row control: a row that fires in cycle ``t`` is loaded into the
multiply-add inputs at the end of cycle ``t + 1``. The operand words from the
operand queue and from ``s_chain_data`` are registered in each lane for the
same cycle, so a lane sees exactly the sequence of loads, fires and enables
of the row control one cycle late.

.. list-table::
   :header-rows: 1

   * - Copy register, per 32 lanes
     - Width
     - Source
   * - ``u_control_copy``
     - 12
     - lane enable, fire, scratchpad and chain slot loads
   * - ``u_select_copy``
     - 6
     - ``x``, ``y`` and ``z`` selects and the front subtract
   * - ``u_constant_copy``
     - 128
     - constant factor, both front offsets and ``(p - 1)/2``
   * - ``u_modulus_copy``
     - 64
     - ``q`` and ``mu`` of the row that fired (``product_q_reg``,
       ``product_mu_reg``)

``product_q_reg`` and ``product_mu_reg`` change only in the cycle after a row
fires, so their copies load in every cycle and need no load enable.

The stall is decided from registers alone. A row leaves the lanes one cycle
after the control sees it leave the last stage, and the lanes move only while
the result queue count plus the row on its way is below four. The result
queue is a four-row ``dbf_ram_fifo``. Because a row is at its head two cycles
after the push, a stream of one row per cycle keeps two rows counted, and the
fourth row keeps the lanes moving. This keeps the rates of the operation
table.

Latency and results
-------------------

A row reaches the result queue 12 cycles after it fires: one cycle in the
lane copies, one in the operand stage and ``DBF_BARRETT_LATENCY`` cycles in
the multiply-add. The lane copies add that one cycle to every instruction,
and the RAM reads of the operand and result queues add one cycle each. None
of them changes a rate. The whole lane pipeline stalls while the result
queue has no room for the row on its way. The result queue and the write-back
below are ``dbf_ewu_writer``. A result row goes to ``m_chain_*``
through a skid buffer (``dbf_wide_skid``) when the instruction is a chained
producer, and
otherwise becomes a write request to DST0 or DST1 at the same row of the
limb. The done report of an instruction is raised after the grant of its
last write, or after its last chained row has left the skid buffer. Each
skid entry carries the instruction number for this. The clock of the unit
can be gated once it has reported every instruction, and a row still held in
the buffer would then be offered again in every cycle. Each 32-bit group of
the buffer loads and selects on its own registered copy of the two valid
flags.

Synthesis
---------

``make synth-ewu_lane`` synthesizes one lane (``dbf_ewu_lane``) and
``make synth-barrett`` its multiply-add alone, with the flow and constraints
given in the common library section. ``make synth-ewu_fanout`` synthesizes
the whole unit at full size with its lanes as black boxes and counts the
loads of every net (doc/synthesis.rst). It is not timed.

.. list-table::
   :header-rows: 1

   * - Module
     - Worst setup slack
     - Cells
   * - ``dbf_ewu_lane``
     - 562.2 ps
     - 21,511
   * - ``dbf_barrett_mul_add``
     - 793.2 ps
     - 19,368
   * - ``dbf_ewu`` without lanes, full size
     - not timed
     - 113,373

The worst path of the lane runs from the ``sum_subtract`` select, with 500 ps
of input delay standing for its fan-out, through the front adder into the
multiply-add input register. At 256 lanes the lanes come to about
5.5 million cells, about nine tenths of them in the multiply-add. At the full
size no net of the unit drives more than 32 lane inputs. The lane and
multiply-add figures were measured before the queues moved behind the RAM
wrapper, and the full-size unit after it.

Errors
------

SMUL and RESCALE with IMM not below ``q`` finish with ILLEGAL_FIELD, an
opcode outside the element-wise set with ILLEGAL_OPCODE and an entry that
is not loaded with MOD_NOT_LOADED. A failed instruction reads and writes no
buffer. It still takes its ``R`` chained input rows, and as a chained
producer it sends ``R`` rows of undefined contents with ``last`` on the
final one, so its partner can finish.

Choices where the contract is silent
------------------------------------

* The number of rows of a chained stream follows from LOGN, and
  ``s_chain_last`` is not used.
* A destination that overlaps a source only in part gives undefined results.
  A destination equal to a source is safe, because every read of a row is
  granted before the first write of that row is requested.

Verification
------------

``test-ewu_reduced`` (16 lanes, 256-row banks, 400 random, 100 corner and
50 largest-product instructions, seeds 1 to 8) and ``test-ewu_full`` (256
lanes, 32,768-row banks, 100 random, 25 corner and 12 largest-product
instructions, seed 1) run the same testbench with a behavioral scratchpad
of fixed read latency and random read and write grants, a modulus table of 64
odd moduli (786,433, 1,179,649, 65,537, ``2^31 - 1`` and random ones from
``2^16`` to ``2^31``), a random chained producer and consumer, and random
done back-pressure. Expected rows are computed in the testbench with 64-bit
integer arithmetic from the operation definitions, and the testbench's table
computes ``lookup_mu`` by 64-bit division. Each instruction fills its
own sources with fresh words below its modulus, and the testbench issues an
instruction only when no instruction in flight shares a buffer with it.
``test-ewu_alias`` runs the aliased-operand phase alone on the reduced-size
simulator, with seeds 1 to 8, and ``test-ewu_busy_read`` runs the busy read
port phase alone on it, with seeds 1 to 4.

.. list-table::
   :header-rows: 1

   * - Phase
     - Checks
   * - random traffic
     - every opcode, ACC, chained input on each legal CSEL, chained output,
       IMM at or above ``q``, in-place operands, under 70%, 35% and 100%
       grant and handshake rates, with every write row, chained row, last
       flag, done slot and status compared, and no done report before the
       last write or the last chained row is taken
   * - corners
     - ``q`` and ``p`` drawn from 65,537, ``2^31 - 1`` and a modulus just
       below ``2^31``, IMM of 0, 1 and ``q - 1``, and 60% of the operand
       words drawn from 0, 1, the two largest words of their range and the
       two middle ones, which for SRC1 of RESCALE are ``(p - 1)/2`` and
       ``(p + 1)/2``
   * - largest products
     - every operand word at the top of its range, SRC1 of RESCALE at 0 and
       IMM of ``q - 1``, with ``q`` of 65,537, ``2^31 - 1`` and just below
       ``2^31``, which reaches ``(2q - 2)(q - 1)`` for RESCALE with ``p = q``
   * - reset
     - a reset with instructions in flight, then a new instruction offered in
       the first cycle after it
   * - chained KSIP
     - a chained KSIP on each CSEL followed at once by a chained SMUL, so the
       SMUL rows wait behind the last beat of the KSIP
   * - chained KSIP on SRC2
     - with the chained input held off for 200 cycles, a KSIP whose SRC0 equals
       DST0 makes no write request, with ACC clear and set
   * - chain hold
     - a chained instruction whose last row is held at ``m_chain_*`` for 200
       cycles, with the unit clock gated as in the cluster while no
       instruction is in flight. No report may come before the row leaves,
       and the row must leave once.
   * - unloaded modulus
     - instructions naming an entry whose ``lookup_loaded`` is low finish with
       MOD_NOT_LOADED, write nothing and still move their chained rows
   * - aliased operands
     - ADD, SUB, MUL, MAC, RESCALE and KSIP with ACC clear and set, each
       with every source it reads on every destination it writes (three
       instructions each) and then with several
       sources moved at random, while read grants are withheld for 1 to 40
       cycles from 8% of the cycles, longer than a row takes from fire to its
       write request
   * - busy read port
     - KSIP with SRC2 equal to DST0, with ACC clear and set, at every LOGN,
       while a client ranked ahead takes the read port for 1 to 63 cycles
       from 25% of the free cycles and every write is granted at once. At
       least one write must be granted while a read of the unit waits.
   * - throughput
     - back-to-back ADD, KSIP with ACC and KSIP without ACC at full grant
       rate, which must keep the read port busy on 97% of the cycles or
       more

The throughput phase reports these figures.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Reduced size
     - Full size
   * - reads per cycle, back-to-back ADD
     - 1.000
     - 1.000
     - 1.000
   * - result rows per cycle, ADD
     - 0.500
     - 0.500
     - 0.500
   * - input rows per cycle, KSIP with ACC
     - 0.200
     - 0.200
     - 0.200
   * - input rows per cycle, KSIP without ACC
     - 0.333
     - 0.333
     - 0.333

The checker in ``dv/checkers/dbf_ewu_sva.sv`` is bound to every
``dbf_ewu``. It checks that every result word of a running instruction is
below its modulus, that read, write, chain and done requests hold until
taken, that read data arrives only for a granted read and always finds room,
that no issue or chained row is taken in reset or the cycle after it, that
the lane enable stays low while the unit is idle, and that no chained row is
offered while the unit holds no instruction. It also checks that a
row leaving the lanes always finds room in the result queue, and that no row
is requested for writing while a read of that row by the same instruction
waits for its grant. The lane copies,
the two queues and the chain skid buffer are checked by the checkers of
``dbf_copy_reg``, ``dbf_ram_fifo`` and ``dbf_skid``, which is bound to
``dbf_wide_skid`` as well.
