Automorphism unit
=================

The automorphism unit (``dbf_aut``) runs AUTO, which maps a limb through
``X -> X^k`` for odd ``k < 2N`` in coefficient form (FORM 0) or evaluation
form (FORM 1). Because both forms share the layout rule of the interface
specification, every source row maps whole to one destination row through an
affine lane map, so the unit moves one row of ``L`` words per cycle through
the lane permutation network of the scratchpad. It holds no copy of the limb
and needs no multiplier on the row path.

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
     - not used, because AUTO is never half of a chained pair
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
     - scratchpad read client, rank ``DBF_CLIENT_AUT``
   * - ``m_wr_req_*``
     - 
     - 
     - scratchpad write client, all mask bits set
   * - ``lookup_index``
     - out
     - 6
     - modulus table lookup port 4
   * - ``lookup_q``, ``lookup_loaded``
     - in
     - 32, 1
     - entry named by ``lookup_index`` in the cycle before (``lookup_q_inv_neg`` and ``lookup_r2`` are not used)

Row and lane maps
-----------------

Let ``R = N / L``. A word of index ``n = l R + r`` sits at row ``r``, lane ``l``
of its limb, for coefficients and evaluation indices alike.

In coefficient form the unit walks the source rows ``r = 0 .. R - 1`` in
order. Write ``r k = a R + r'`` with ``r' = r k mod R``. Then
``n k = (l k + a) R + r'``, so every word of source row ``r`` goes to
destination row ``r'``, and data lane ``l`` lands at position
``p = (k l + a) mod 2L``. The word is written to bank ``p mod L`` and is
negated when ``p >= L``, because that half of the range wraps past ``X^N = -1``.
The source row is read whole, and the destination row is written through the
affine map with ``k mod L`` and ``c = a mod L``.

In evaluation form the unit walks the destination rows ``g = 0 .. R - 1`` in
order. Write ``g k + (k - 1)/2 = a R + s`` with ``s`` below ``R``. Destination
word ``E = j R + g`` then takes the source word
``E' = (E k + (k - 1)/2) mod N = ((k j + a) mod L) R + s``, so destination row
``g`` is source row ``s`` read through the affine map with ``k mod L`` and
``c = a mod L``, and is written whole. No word is negated.

Both walks keep one accumulator ``A`` instead of multiplying:

.. list-table::
   :header-rows: 1

   * - Form
     - Start
     - Step
     - Kept modulo
     - Mapped row
     - ``a``
   * - 0 (coefficient)
     - 0
     - ``k mod 2N``
     - ``2N``
     - ``A mod R``
     - ``A div R``, below ``2L``
   * - 1 (evaluation)
     - ``(k - 1)/2``
     - ``k mod N``
     - ``N``
     - ``A mod R``
     - ``A div R``, below ``L``

``N`` and ``R`` are powers of two, so the reductions are masks and the
divisions are shifts by ``log2 R``.

Operation
---------

An issued instruction spends one cycle on the modulus lookup and one on
decode, which writes an entry of a four-entry instruction table with its
status, form, first rows, ``R - 1``, the accumulator start, step and mask,
``k mod 2L`` and ``q``. The unit takes a new instruction every cycle while
fewer than four are held, and reports them in issue order.

The read sequencer takes the table entries in order and offers one read per
cycle to ``dbf_row_reader``, with the destination row, ``a`` and the entry
number as its tag. The tag travels in a shift register of
``DBF_SPM_RD_LATENCY`` stages and meets the read data. In the next stage every lane forms its position
``(k l + a) mod 2L`` from the constant ``l`` and replaces a non-zero word
``x`` by ``q - x`` when the instruction is in coefficient form and the
position lies in the upper half. A zero word stays zero.

The lanes take their controls from the tag one stage before the last, so no
cycle is added. In that cycle the tag's entry selects ``k mod 2L``, ``q`` and
the form, and these are registered together with ``a`` and the expected read
data valid into ``dbf_copy_reg`` copies. The position terms
have a copy per 8 lanes, because every bit of them enters several gates of
each lane's position sum. The lane enable is the expected read data valid,
which equals ``s_rd_rsp_valid`` at the fixed read latency.

.. list-table::
   :header-rows: 1

   * - Copy register
     - Lanes served
     - Width
     - Source
   * - ``u_enable_copy``
     - 32
     - 1
     - read data valid expected in the next cycle
   * - ``u_negate_copy``
     - 32
     - 1
     - coefficient form of the entry
   * - ``u_q_copy``
     - 32
     - 32
     - ``q`` of the entry
   * - ``u_k2l_copy``, ``u_position_copy``
     - 8
     - ``log2 L + 1`` each
     - ``k mod 2L`` of the entry and ``a`` of the tag

The row then enters a 12-row write queue, whose head is the write request.
The queue is a ``dbf_ram_fifo``, so its rows are held in the RAM wrapper and
a row reaches the head two cycles after it enters.

The sequencer loads a request only while fewer than 12 rows are requested,
in flight or queued, so read data always finds room. The twelfth row covers
the cycle that the RAM read adds to the credit loop. The first read is
requested in the fourth cycle after the issue handshake. A row reaches the
write request 9 cycles after its read grant, and the done report is raised
in the cycle after the grant of the last write. With every request granted at
once the unit moves one row per cycle, also across instruction boundaries.

The write queue and the tag pipeline are the only storage on the data path
besides the lane stage.
The lane stage loads only in cycles with read data, so it holds its value
while the unit is idle.

Errors
------

The command processor checks AUTO before issue. The unit checks again and
finishes without reading or writing when a check fails. The first failing
check gives the status.

.. list-table::
   :header-rows: 1

   * - Check
     - Status
   * - opcode is AUTO
     - ILLEGAL_OPCODE
   * - ``k`` odd and below ``2N``
     - ILLEGAL_FIELD
   * - LOGN in the build's range
     - LOGN_RANGE
   * - MOD loaded (``lookup_loaded``)
     - MOD_NOT_LOADED

Choices where the contract is silent
------------------------------------

* The negation of zero is zero, so every written word stays in ``[0, q)``.
  A source word at or above ``q``, which the layout rule excludes, gives an
  undefined word.
* Evaluation form does not use ``q``, but MOD must still be loaded.
* Fields that AUTO does not use are ignored, and CSEL and CHAIN are never
  set on an issued AUTO.

Synthesis
---------

``make synth-aut`` synthesizes ``dbf_aut`` at the reduced size (16 lanes,
256-row banks) with the flow and constraints given in the common library
section. The write queue is built from the register-file macro there, like
every array over 4,096 bits behind the RAM wrapper. At the full size,
``make synth-aut_fanout`` synthesizes the unit with its lanes as black boxes
and counts the loads of every net (doc/synthesis.rst). It is not timed.

.. list-table::
   :header-rows: 1

   * - Module
     - Worst setup slack
     - Cells
   * - ``dbf_aut``, reduced size
     - 1,176.3 ps
     - 9,699
   * - ``dbf_aut`` without lanes, full size
     - not timed
     - 23,439

At the reduced size the worst path runs from the read data port, with its
input delay, into a lane result register. At the full size no net drives
more than 32 lane inputs.

Verification
------------

``test-aut_reduced`` (16 lanes, 256-row banks, 300 random instructions, seeds
1 to 4) and ``test-aut_full`` (256 lanes, 32,768-row banks, 40 random
instructions, seed 1) run ``dv/unit/aut/tb_aut.sv``. Its scratchpad model
applies the affine map of the client ports with a fixed read latency and
random read and write grants. Each instruction fills its source with fresh
words below ``q`` (one in 16 of them zero), and the testbench computes the
expected limb word by word from the formulas of the operations manual,
``t = n k mod N`` with the sign of ``floor(n k / N)`` in coefficient form and
``E' = (E k + (k - 1)/2) mod N`` in evaluation form. At each done report the
whole destination limb is compared, the number of row writes is checked, and
any write outside a destination in flight fails the test. Unused instruction
fields carry random values.

.. list-table::
   :header-rows: 1

   * - Phase
     - Checks
   * - directed
     - ``k`` = 1, 3, 5 and ``2N - 1`` in both forms at every log2 N of the build
   * - random
     - random odd ``k`` (and ``N +- 1``), both forms, every size, at 70%, 30%
       and 100% grant and done-ready rates
   * - errors
     - unloaded modulus, even ``k``, ``k >= 2N``, another opcode and LOGN out
       of range, interleaved with good instructions
   * - reset
     - a reset with instructions in flight, then an instruction offered in
       the first cycle after it
   * - throughput
     - 12 back-to-back limbs of the largest size, alternating forms, at full
       grant rate

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Reduced size
     - Full size
   * - words per cycle, back to back
     - ``L``
     - 16.0
     - 256.0

The checker ``dbf_aut_sva`` (``dv/checkers/dbf_aut_sva.sv``) is bound in the
unit testbench and in the top-level testbench. It checks that every written
word is below the instruction's ``q``, that read, write and done requests
hold until taken, that an affine request has odd ``k`` and a row access
carries ``k = c = 0``, that read data arrives exactly for a granted read and
always finds room in the queue, that nothing moves while the unit holds no
instruction, and that no issue is taken in reset or in the cycle after it. It
also checks that the lane enable copies equal ``s_rd_rsp_valid`` and that the
negate flag of every lane matches ``(k l + a) mod 2L >= L`` recomputed from
the tag that meets the data. The copies and the write queue are checked by the checkers of
``dbf_copy_reg`` and ``dbf_ram_fifo``.
