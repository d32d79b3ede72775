Array core
----------

The array core (``dbf_msa_array``) is a grid of ``ROWS x COLS``
output-stationary processing elements with one Montgomery edge reducer per
column and group. It takes one step per cycle, where a step is one index
``j`` of the dot products: a signed weight for every array row and a signed
operand for every column. Weights move right along the rows and operands move
down the columns, one PE per cycle, so every PE multiplies the weight of its
row with the operand of its column and adds the product to its own sum. When
the last step of a tile has passed, each PE holds the exact sum of its row
and column, and the sums leave through the reducers as residues
``sum x 2^-64 mod q``, one output row per group and cycle.

The rows form two groups of ``GR = ROWS / 2`` rows. Without split the
operands pass down all ``ROWS`` rows, so a tile gives ``ROWS`` output rows
for the same ``COLS`` columns. In split mode group 1 takes its own operands
from the upper half of ``s_step_data`` and ignores those coming down from
group 0.

Ports
~~~~~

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
   * - ``s_step_valid``
     - in
     - 1
     - a step enters this cycle; low is a bubble, and every other input is
       then ignored
   * - ``s_step_first``, ``s_step_last``
     - in
     - 1
     - first and last step of a tile, both set for ``K = 1``
   * - ``s_step_split``
     - in
     - 1
     - group 1 takes its operands from the upper half of ``s_step_data``
   * - ``s_step_weight``
     - in
     - ``32 ROWS``
     - weight of array row ``r`` at ``[32r +: 32]``
   * - ``s_step_data``
     - in
     - ``64 COLS``
     - operand of group ``g``, column ``c`` at ``[32(g COLS + c) +: 32]``
   * - ``s_step_tag``
     - in
     - ``TAG_W``
     - tile tag, sampled with the last step
   * - ``s_step_mod_q``, ``s_step_mod_q_inv_neg``
     - in
     - ``32 ROWS``
     - ``q`` and ``-q^-1 mod 2^32`` of each array row, sampled with the last
       step
   * - ``m_out_valid``
     - out
     - 2
     - group ``g`` delivers one output row this cycle
   * - ``m_out_row``
     - out
     - ``2 ROW_IDX_W``
     - row within the group, 0 to ``GR - 1``
   * - ``m_out_data``
     - out
     - ``64 COLS``
     - residue of group ``g``, column ``c`` at ``[32(g COLS + c) +: 32]``
   * - ``m_out_tag``
     - out
     - ``2 TAG_W``
     - tag of the tile of each group's row
   * - ``busy``
     - out
     - 1
     - a tile is open, or a sum or output row of a taken tile is still inside

Group 0 row ``i`` is array row ``i`` and group 1 row ``i`` is array row
``GR + i``. Operands and weights are signed 32-bit integers. Moduli must be
odd and lie between ``2^16`` and ``2^31``.

Sender rules
~~~~~~~~~~~~

The core never stalls, so the sender keeps these rules:

* A tile is a run of valid steps from one with ``s_step_first`` to one with
  ``s_step_last``. Bubbles may fall anywhere.
* ``s_step_split`` stays the same for all steps of a tile.
* Last steps of consecutive tiles are at least ``GR`` cycles apart, which is
  the time a group needs to drain one tile. The first step of the next tile
  may follow a last step in the next cycle.
* Room for all ``ROWS`` output rows of a tile is reserved before its first
  step, because ``m_out_valid`` has no ready.
* Every partial sum of a tile stays inside the signed 72-bit range. This
  holds whenever the declared bounds pass the overflow check.

The bound checker flags a broken rule. Outputs are undefined after one.

Output timing
~~~~~~~~~~~~~

Every latency is fixed. If the last step of a tile is presented in cycle
``t``, group ``g`` delivers its row ``i`` in cycle

``t + COLS + GR + 13 + g GR + i``.

This is 149 cycles to the first row of group 0 at full size and 31 at the
reduced size. All columns of a row leave in the same cycle, and group 1
delivers each tile exactly ``GR`` cycles after group 0.

Processing element
~~~~~~~~~~~~~~~~~~

A PE registers its weight and operand (stage 0), forms four 16 x 16 partial
products (stage 1), adds the low word of the product into the low 32 bits of
the sum (stage 2) and adds the high word with the carry into the upper 40
bits (stage 3). The low add takes four terms and gives a two-bit carry. The
high word of the product is formed beside it from the two cross products and
the high partial product, which always fit in a signed 32-bit word. A step
marked first starts the sum from its own product. No carry-propagate add
spans more than 40 bits, so the 72-bit sum needs no further pipelining.

The two slots of a PE are the accumulating sum and a drain register. The low
and high halves of the finished sum are copied into the drain register in
the cycle after each is final, so the next tile can accumulate while the
last one drains. The drain registers of a group column form a shift chain
towards the group's reducer, with the low half one cycle ahead of the high
half. A one-bit token per PE limits the shifting of each PE to the cycles in
which the chain still carries rows from above it, so the next tile's sums
are never overwritten.

The rows of a group are placed bottom up (group row ``i`` sits at physical
position ``GR - 1 - i`` counted from the top of the group). Physical rows
finish from the top down, so the chain delivers group row 0 first and the
rows leave in order without a reorder buffer.

Operand registers and partial products load only for a valid step. The
accumulator and drain registers load only when a step, last step or drain
passes, so an idle array holds every multiplier input.

Edge reducer
~~~~~~~~~~~~

Each reducer performs two Montgomery steps with ``R = 2^32`` on the signed
72-bit sum ``t``, in 11 pipeline stages:

#. ``m1 = t q' mod 2^32`` (partial products, then the sum of the upper
   half)
#. ``t1 = (t + m1 q) / 2^32``, formed as the upper 40 bits of ``t`` plus the
   upper word of ``m1 q`` plus one when the low word of ``t`` is non-zero
   (three stages)
#. the same two steps on ``t1``, giving ``t2`` in ``(-q, 2q)``
#. ``t2 + q`` if ``t2`` is negative, ``t2 - q`` if it is ``q`` or more

The low word of the sum arrives one cycle before the upper bits, which the
first step does not need yet. The reducer has no modulus registers of its
own. Each group has one chain of ``q`` and one of ``q'`` that runs along its
reducers one column per cycle, and the reducer of column ``c`` reads the
stage that needs a modulus from chain position ``c + s``, where ``s`` is the
stage. The chains are fed, one row per cycle, from a queue that holds the
moduli of each tile from its last step until its drain begins.

Skew and deskew
~~~~~~~~~~~~~~~

Physical row ``p`` receives its weights ``p`` cycles late and column ``c``
its operands ``c`` cycles late, so that matching pairs meet in every PE.
Split operands for group 1 are ``GR + c`` cycles late, because they enter at
row ``GR``. Residues of column ``c`` leave the reducers ``c`` cycles after
those of column 0 and are delayed by ``COLS - 1 - c`` cycles to line up.

These delay lines are triangular, so at full size flops alone would cost
about 1.08 million bits. Columns are instead paired into 64-bit lines with a
shared delay and a single extra register for the later column. A shared
delay of 16 cycles or more is a circular buffer in one ``dbf_ram_1r1w`` of
at least 128 words, which synthesis maps to the ASAP7 ``fakeregfile_128x64``
macro. Shorter delays are flop chains. All buffers write and read at a
shared time counter, and only for valid entries.

.. list-table:: Delay storage at full size
   :header-rows: 1

   * - Line
     - Flops
     - RAMs
   * - weights (physical rows 1 to 15)
     - 3,840
     - none
   * - operands, group 0
     - 5,632
     - 56 of 128 x 64
   * - split operands, group 1
     - 4,864
     - 57 of 128 x 64, 3 of 256 x 64
   * - output deskew, both groups
     - 11,264
     - 112 of 128 x 64
   * - total
     - 25,600
     - 228 RAMs, 231 macros

The other state of the core at full size is 382 flops per PE (782,336 in
all), 758 per reducer after synthesis (194,048 in all), about 21,000 in the
modulus queue, chains and held rows, and a few hundred in the step timeline,
tag queue and output lines.

Reset
~~~~~

``rst`` clears the step timeline, the control bits of every PE and reducer,
the drain tokens, both queues, the modulus streams and the output row
counters. Tiles that were open or draining are dropped, and no row of them
leaves after the reset. A step may be presented in the first cycle after the
reset. Datapath registers and RAM contents are not reset, because every
register is loaded before a valid bit reads it.

Verification
~~~~~~~~~~~~

The testbench (``dv/unit/msa_array``) drives random tiles against a
reference written from the arithmetic of the operations manual: the exact
sum as a 128-bit integer, reduced mod ``q`` and halved 64 times mod ``q``.
It checks every residue, the row order, the tag and the exact output cycle
of every row, and that ``busy`` covers every taken tile. Tiles have ``K``
from 1 to 300 with bubble rates of 0, 30 and 70%, operands that include
``-2^31`` and ``2^31 - 1``, random odd moduli between ``2^16`` and ``2^31``
per row, split and non-split tiles mixed, one-step and ``GR``-step tiles at
the minimum spacing, and sums of ``511 x 2^62`` and about ``-511 x 2^62``.
Six times a reset falls in the middle of a tile while an earlier tile
drains, followed by a tile whose first step comes in the first cycle after
the reset.

The bound checker (``dbf_msa_array_sva.sv``) asserts that no accumulating
add leaves the signed 72-bit range, that operand registers and partial
products hold without a valid step, that every reducer result lies in
``[0, q)`` and its ``t2`` in ``(-q, 2q)``, that every output residue is below
the modulus of its row, that each group's rows leave in order and
consecutively, that the reducers and modulus chains move in step, that
group 1 follows group 0 by ``GR`` cycles, that neither queue overflows, and
that the sender keeps its rules.

.. list-table::
   :header-rows: 1

   * - Target
     - Size
     - Seeds
     - Result
   * - ``make test-msa_array``
     - 4 x 16
     - 4, 240 random tiles each
     - pass
   * - ``make test-msa_array_mid``
     - 8 x 32
     - 2, 120 random tiles each
     - pass
   * - ``make test-msa_array_wide``
     - 4 x 128
     - 1, 40 random tiles
     - pass
   * - ``make test-msa_array_full``
     - 16 x 128
     - 1, 12 random tiles
     - pass

The 8 x 32 size is the smallest at which the skew lines use RAMs, and the
full column count needs split-line RAMs of 256 words. The wide and
full-size tests are left out of the regular test list because their
simulators take about 2.5 and 8 minutes to build (at ``-j 2``). Every run
starts from random register contents.

Synthesis
~~~~~~~~~

The PE and the reducer are synthesized alone at 2.5 ns (Yosys and OpenSTA,
ASAP7 slow corner, data pins timed, inputs and outputs with 20% of the
period as external delay).

.. list-table::
   :header-rows: 1

   * - Target
     - Cells
     - Flops
     - Area (um^2)
     - Worst slack (ps)
     - Worst path
   * - ``make synth-msa_pe``
     - 9,278
     - 382
     - 1,129
     - 1,057
     - stage 1 cross product
   * - ``make synth-msa_reducer``
     - 21,044
     - 758
     - 2,592
     - 687
     - ``q_stage7`` input to an ``m2 q`` partial product

At full size the 2,048 PEs and 256 reducers come to about 24.4 million cells
and 2.98 mm^2 before the skew RAMs.
