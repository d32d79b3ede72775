Modular systolic array
======================

The array unit (``dbf_msa``) runs ROWLOAD, BCONV and MATMUL with the
arithmetic of the operations manual, sections "Row register file" and
"Modular matrix product". It keeps the weights in a row register file, reads
column operands straight from scratchpad rows, streams them as steps into the
array core (``dbf_msa_array``) and writes the reduced output rows back to the
scratchpad. The unit runs its instructions in issue order, one after the
other, and streams the tiles of consecutive products without emptying the
array between them.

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
     - words per scratchpad row (``L``)
   * - ``BANK_DEPTH``
     - 32,768
     - 256
     - rows in the scratchpad, which sets ``ROW_W``
   * - ``ARRAY_ROWS``
     - 16
     - 4
     - array rows (``AR``), two groups of ``GR = AR / 2``
   * - ``ARRAY_COLS``
     - 128
     - 16
     - array columns per group (``C``)
   * - ``ROWREG_DEPTH``
     - 8,192
     - 512
     - words per array row in the row register file (``RD``)

``L`` must be ``C`` or ``2 C``. The two shipped builds give ``L = 2 C`` at
full size and ``L = C`` at the reduced size.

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
   * - ``s_issue_instr``, ``s_issue_slot``
     - in
     - 256, 6
     - instruction and window slot
   * - ``s_issue_chain_in``, ``s_issue_chain_out``
     - in
     - 1
     - unused, the array is in no chained pair
   * - ``m_done_valid``, ``m_done_ready``
     - out, in
     - 1
     - done handshake
   * - ``m_done_slot``, ``m_done_status``
     - out
     - 6, 8
     - slot and status (always OK) of the finished instruction
   * - ``m_rd_req_*``, ``s_rd_rsp_*``
     - 
     - 
     - scratchpad read client, rank ``DBF_CLIENT_MSA``, whole-row reads
   * - ``m_wr_req_*``
     - 
     - 
     - scratchpad write client, row writes with lane masks
   * - ``lookup_index``
     - out
     - 6
     - modulus table lookup port 1
   * - ``lookup_q``, ``lookup_q_inv_neg``
     - in
     - 32
     - entry named by ``lookup_index`` in the cycle before
   * - ``lookup_r2``, ``lookup_loaded``
     - in
     - 32, 1
     - unused

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``dbf_msa``
     - issue, instruction table of eight entries, done reports
   * - ``dbf_msa_feed``
     - walks each instruction's reads and queues the returned rows with the
       step each belongs to, the row data behind ``dbf_ram_1r1w``
   * - ``dbf_msa_moduli``
     - looks up the moduli of each row block ahead of use
   * - ``dbf_msa_seq``
     - writes row loads into the row register file, forms steps, keeps the
       drain spacing and the output reservation
   * - ``dbf_msa_rowreg``
     - ``AR`` rows of ``RD / 256`` blocks of 256 x 32 bits, each behind
       ``dbf_ram_1r1w``, with the leaf registers that drive them
   * - ``dbf_msa_array``
     - the array core
   * - ``dbf_msa_out``
     - one output buffer per group, the write selection and the done flags

An issued instruction is decoded into the table one cycle after issue. The
feeder, the modulus fetch and the done logic each walk the table in issue
order with their own pointer, so a later instruction can be read while an
earlier one still drains. Issue stalls while the table is full.

Schedule of a product
---------------------

A product is cut into tiles. A tile is ``K`` steps, one per index ``j``,
and gives one output row per array row and group. With ``P`` the number of
output rows per row block (``AR``, or ``GR`` with SPLIT), the outputs fall
into ``T = ceil(M / P)`` row blocks, and block ``t`` holds outputs
``i = t P`` to ``t P + P - 1``. Array row ``a`` of block ``t`` reads word
``t K + j`` of the row register file at step ``j``, from array row ``a``
without SPLIT and from array row ``a mod GR`` with SPLIT, which follows
the weight placement of the operations manual.

BCONV has ``R = N / L`` row positions per limb and MATMUL has one. Input
``j`` of position ``r`` is scratchpad row ``SRC + j S + r`` and output ``i``
goes to row ``DST + i S + r``, with ``S = R`` for BCONV and ``S = 1`` for
MATMUL. The column pass of a tile decides which lanes of those rows it
covers.

.. list-table::
   :header-rows: 1

   * - Mode
     - Column pass
     - Reads per step
     - Tiles per row block
   * - full size, SPLIT clear
     - one position, one half of 128 lanes, both groups on that half
     - 1
     - ``2 R`` (BCONV), 2 (MATMUL)
   * - full size, SPLIT set
     - one position, group 0 on lanes 0 to 127, group 1 on lanes 128 to 255
     - 1
     - ``R`` (BCONV), 1 (MATMUL)
   * - reduced size, SPLIT clear
     - one position, all 16 lanes
     - 1
     - ``R`` (BCONV), 1 (MATMUL)
   * - reduced size, SPLIT set
     - positions ``r`` (group 0) and ``r + 1`` (group 1)
     - 2
     - ``R / 2`` (BCONV), 1 (MATMUL)

Tiles run block by block. Within a block the positions run in order, and at
full size without SPLIT the two halves of a position run one after the
other. A reduced-size MATMUL with SPLIT has one position, so group 1 has no
columns of its own. It is fed the group 0 operands and its rows are dropped.

Row register file
-----------------

ROWLOAD reads its ``n`` rows in order. Each row is written into the file in
``G = L / AR`` cycles, one word into every array row per cycle (16 cycles per
row at full size, 4 at the reduced size), because each array row is one RAM
with one write port. The row queue holds the rows that are waiting. A product
reads the file through the same queue of rows in issue order, so it sees
every ROWLOAD issued before it, and a ROWLOAD issued after a product writes
only once the last step of that product has read its weights. Row load
writes and weight reads reach the file through the same two register stages,
so they stay in this order. The file is not reset.

Each array row is built from blocks of 256 words, which the RAM wrapper maps
to two ``fakeregfile_128x64`` macros, so the wrapper's own select of the
upper macro drives no more than 32 loads. A leaf register set (read enable,
read address, write enable, write address and write word) serves 16 blocks,
or 32 macros. In the cycle after a read the block that was read gates its
word onto an OR tree over the blocks of its row, so no wide multiplexer is
selected by a shared register.

Steps
-----

The feeder requests a read through ``dbf_row_reader`` only while the ten-row
queue has room for its data, counting the reads in flight, and tags each read
with its step. A read
that is not granted delays the step, and an empty queue sends a bubble (step
valid low). In split mode at the reduced size the first of the two reads of a
step is held in a register until the second arrives.

The row queue keeps the tags and the row data apart. The tags are a
``dbf_fifo`` of ten entries in flops, because the head tag starts the step
decision. The row data are ten rows in RAM slices of at most 2,048 bits (four
slices of 32 macros at full size, one slice of eight macros at the reduced
size), each a ``dbf_ram_1r1w`` with its own registered copies of the read
enable, read address, write enable and write address. The slices are written
as the rows arrive, with the enable copied from the row reader's tag valid
one cycle before the data. A row is read once, in the first cycle its tag is
at the head, and the RAM output holds it until the next head is read. The
row data therefore follow their tag by one cycle and stand for as long as
the tag waits, which is the timing of the stage a data register that the RAM
output replaces. The read enable and address copies are loaded one cycle
ahead from the queue count, the response valid and the pop, so the pop
reaches only the pointer and these few copies. The rate and the latency of
the steps are unchanged.

A step is sent once its row is at the head of the queue and:

* the first step of a tile finds room for the whole tile in both output
  buffers (``GR`` rows each), which it then reserves;
* a last step comes at least ``GR`` cycles after the previous last step, so
  the core has drained the previous tile (this delays tiles only when
  ``K < GR``);
* a last step finds the moduli of its row block loaded.

The data of a step reach the core three cycles after it is taken, and every
step is delayed alike, so the step rate is unchanged. The step controls
(valid, first, last and split) leave for the core from stage a, two cycles
ahead of the data, because the core spreads them through its own registers
(see "Control distribution" below). The rows and step controls pass through
three register stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Registers
   * - a
     - the row data (the RAM output of the feeder's queue), the tag and
       moduli as sampled, the row load address, the
       read address and one read enable per array row, the root copies of
       the step enable and operand select, and the step controls of the core
   * - b
     - the leaf registers of the row register file, the row data again, and
       one copy of the step enable per 32-bit operand word and of the
       operand select per lower column
   * - c
     - the step registers, loaded per word by their own enable copy, and one
       copy of the split flag per upper array row for the weight select
       (the step valid and last flags are registered here too, for the bound
       checkers only)

The weights leave the macros in the cycle after stage b and reach the core
through the block OR tree and the split select without another register.
Every register copy drives at most 32 loads (48 for the upper address bit of
a leaf, which also selects a macro inside each block). The copies of the
sequencer are ``dbf_copy_reg`` instances, which carry the ``keep``
attribute, because synthesis would otherwise merge registers with equal
inputs and restore the original fan-out. The row data of stage a change only
when a row reaches the head, and the other row data, tag and moduli stages
load in every cycle. Only the step registers of stage c hold while no step
is sent, so the array sees no operand change while it idles.

Moduli
------

For each row block the modulus fetch looks up the ``AR`` entries of the
array rows through lookup port 1, one per cycle. A BCONV row with output
``i < M`` takes entry ``MOD + i``, and MATMUL takes MOD for every row. Rows of
a partial last block take MOD, since their results are dropped. Two sets of
``AR`` moduli are held, so the next block's set is loaded while the current
block runs. The set travels with every step, the core takes it with the last
step of each tile, and it is released with the last step of its block.

Output writer
-------------

Each group of the core returns one deskewed row of ``C`` residues per cycle
with the tag of its tile. The writer turns the tag and row number into a
scratchpad row, a half and a write enable, and stores the row in its group's
buffer, a RAM of ``OUT_DEPTH`` entries (128 at full size, 64 at the reduced
size). Rows of outputs ``i >= M`` and rows of an unused group 1 are stored
with the write enable clear and dropped when they reach the head.

At full size in split mode both groups return halves of the same output row.
The writer waits for both heads and writes the whole row in one request. Any
other row is written on its own, as a whole row at the reduced size or as a
masked half row at full size, and the two groups take turns. A request holds
its row and data until it is granted, however long the grant is withheld,
and the buffers absorb the rows still draining from the core. A reservation
is released as each row leaves its buffer.

The table entry of a product is finished when both groups have passed the
last row of its last tile, which for a written row means its write was
granted. A ROWLOAD is finished when its last word is written into the file.
Done reports leave in issue order and always carry OK, since decode performs
every check of these instructions.

Reset
-----

``rst`` clears the table, the feeder and sequencer state, the modulus sets,
the output buffer pointers and the core's control state. Instructions in
flight are dropped without a done report, and the row register file is
undefined afterwards. ``s_issue_ready`` is low during reset and in the cycle
after it.

Throughput
----------

Each step feeds ``AR C`` multiply-accumulates. Utilization is counted as the
useful products ``M K N`` (``N = L`` for MATMUL) over ``AR C`` times the
cycles from the first issue to the last done report. At full grant rate the
unit sends one step per cycle except in these cases:

* a tile with ``K < GR`` takes ``GR`` cycles;
* reduced-size split mode takes two cycles per step;
* the output buffers are full, which at full grant rate happens only when
  the rows in flight (``GR`` per group and tile, from its first step until its
  last row is written) exceed ``OUT_DEPTH``.

A product stream then takes ``sum of tiles x max(K, GR)`` cycles plus the
fill of its first read and the drain of its last tile. The first step reaches
the core 13 cycles after issue (decode, feeder start, request register, read
latency, queue and the three step stages). The last row of a tile leaves group 1 of
the core ``COLS + 3 GR + 12`` cycles after its last step (see "Output
timing" below) and is written about 3 cycles later, so the drain is about
``COLS + 3 GR + 15`` cycles (167 at full size, 37 at the reduced size).

.. list-table::
   :header-rows: 1

   * - Stream
     - Size
     - Steps
     - Expected cycles
     - Expected utilization
     - Target
   * - MATMUL ``K = 256``, ``M = 128``, one instruction per 256 columns
     - full
     - 4,096 per instruction
     - about ``4,096 n + 182`` for ``n`` instructions
     - 0.989 for 4 instructions, above 0.999 for all 256
     - 0.85
   * - BCONV 12 to 24 limbs at ``2^16``, SPLIT set
     - full
     - 9,216
     - about 9,397
     - 0.981
     - 0.70

A tile holds its reservation for about ``K + COLS + 3 GR + 15`` cycles, 179
at full size with ``K = 12``. At one tile per 12 cycles that is about 120 rows
per group, which the 128 entries cover, so the BCONV stream keeps one step
per cycle. At full size a stream of tiles with ``K`` below about 11 is
limited by the buffers to 16 tiles in ``K + 167`` cycles.

Choices where the contract is silent
------------------------------------

* ROWLOAD writes ``G`` cycles per source row. Its rate is not specified, and
  one write port per array row keeps the file in ``AR`` plain RAMs.
* Decode has checked every field, so the unit has no error status of its
  own. It reads neither the declared bounds nor ``lookup_loaded``.
* Outputs of a partial last row block are computed with modulus MOD and
  dropped, so no row outside the destination is written.
* A reduced-size MATMUL with SPLIT runs its blocks of ``GR`` outputs on
  group 0 only, at half the array.

Synthesis
---------

``make synth-msa_seq`` synthesizes the sequencer (``dbf_msa_seq`` with its
row register file) at full size, where the file is 1,024
``fakeregfile_128x64`` macros, and ``make synth-msa_seq_reduced`` at the
reduced size. Both use the flow and constraints of the common library
section.

.. list-table::
   :header-rows: 1

   * - Target
     - Size
     - Worst setup slack
     - Cells
     - Flops
   * - ``make synth-msa_seq``
     - full
     - 1,338.4 ps
     - 117,167
     - 23,000
   * - ``make synth-msa_seq_reduced``
     - reduced
     - 1,328.7 ps
     - 10,247
     - 3,211

At both sizes the worst path runs from the head of the row queue through the
step decision to ``s_row_ready``. At full size a leaf address register drives
its 32 macro pins (160 fF) in 360 ps, and the weights reach the output port
473 ps after the macro clock. Apart from the clock and the constant tie nets,
no net of the full-size netlist has more than 32 loads. Before the step
distribution the full-size target failed by 14.7 ns on the write address of
the file, which one gate drove into all 1,024 macros. Both rows are those of
the sequencer whose stage a row data come from the feeder's RAM, so the
former stage a data register is gone (125,331 cells and 31,194 flip-flops
before at full size, 10,760 and 3,725 at the reduced size). Its row data
input is timed from 0.5 ns after the clock, which is later than the 218 ps
after which the macros of the feeder drive it.
``dbf_msa_feed``, ``dbf_msa_out`` and ``dbf_msa`` have not been synthesized
on their own.

Verification
------------

``test-msa_reduced`` (16 lanes, 256-row banks, a 4 x 16 array, 512-word row
register file, 200 random instructions, seeds 1 to 3) runs the unit
testbench in ``dv/unit/msa`` with the array core and its bound checker.
``test-msa_full`` runs the same testbench at full size with 12 random
instructions and seed 1. It is not part of ``make test``, because its
simulator takes about 6 minutes to build and its run about 9 minutes of CPU
time.

The testbench has a scratchpad model with the fixed read latency and random
read and write grants, a modulus table model of 64 odd moduli (786,433,
1,179,649, 65,537, ``2^31 - 1`` and random ones from ``2^16`` to ``2^31``)
with one cycle of latency, and random done back-pressure. The expected rows
are computed in the testbench from the operations manual with exact integer
sums (80 bits), reduced mod ``m_i`` and multiplied by ``2^-64 mod m_i``. The
testbench keeps its own copy of the row register file, updated by each
ROWLOAD in issue order, and issues an instruction only when no instruction
in flight writes a row that it reads or writes, or reads a row that it
writes. It offers only instructions that pass decode, with sources and
destination apart.

.. list-table::
   :header-rows: 1

   * - Phase
     - Checks
   * - row register file
     - ROWLOADs that fill the whole file
   * - random traffic
     - ROWLOAD at random words and counts, BCONV with ``K`` from 1 to 15,
       MATMUL with ``K`` from 64 (to 256 at the reduced size, 1,024 at full
       size), random ``M`` up to the file limit, SPLIT set and clear, signed
       weights up to ``2^31`` in magnitude (``2^27`` at full size, where ``K``
       is larger), under 70%, 30% and 100% grant rates. Every written lane is
       compared, no lane may be written twice or outside a destination in
       flight, and no done report may come before the last write.
   * - reset
     - a reset 150 cycles into a stream of products, then a ROWLOAD offered in
       the first cycle after it, then random traffic
   * - small ``K``
     - BCONV with ``K`` up to ``GR`` back to back, paced by the drain time
   * - throughput
     - the streams below at full grant rate, after a ROWLOAD of their weights

The throughput phase prints these figures (``FIGURE`` lines). Cycles run from
the issue of the first product to its last done report. The full-size rows
were measured again by ``make test-msa_full`` after the sequencer's register
copies, the feeder's reader and the shared unit driver of the testbench
changed, and every figure came out the same.

.. list-table::
   :header-rows: 1

   * - Stream
     - Size
     - Cycles
     - Measured utilization
     - Target
   * - MATMUL ``K = 256``, ``M = 128``, 4 instructions
     - full
     - 16,569
     - 0.989
     - 0.85
   * - BCONV 12 to 24 limbs at ``2^16``, SPLIT set
     - full
     - 9,398
     - 0.981
     - 0.70
   * - BCONV 12 to 24 limbs at ``2^16``, SPLIT clear
     - full
     - 14,507
     - 0.635
     - none
   * - MATMUL ``K = 64``, ``M = 32``, 8 instructions
     - reduced
     - 4,155
     - 0.986
     - none
   * - BCONV 6 to 8 limbs at ``2^8``, SPLIT set
     - reduced
     - 436
     - 0.440
     - none
   * - BCONV 6 to 8 limbs at ``2^8``, SPLIT clear
     - reduced
     - 244
     - 0.787
     - none

The full-size MATMUL stream runs 4 of the 256 instructions of the stated
product, which all have the same schedule. Without SPLIT the full-size
BCONV is limited by the write port, because each 12-step tile returns 16
half rows, and its second row block holds only 8 outputs. The reduced size
has no room in its 256-row scratchpad for the stated streams, so these are
scaled down. Split mode at the reduced size is bounded by 0.5, because each
step needs two reads. The step stages add two cycles of fill to every stream,
which is visible only in the short reduced-size BCONV streams.

The checker in ``dv/checkers/dbf_msa_sva.sv`` is bound to every ``dbf_msa``.
It checks that read, write and done requests hold until taken, that read
data arrives only for a granted read and always finds room, that nothing is
issued in reset or the cycle after it, that every write enables at least one
lane, that no weight is read while an older ROWLOAD still has words to write,
that last steps are at least ``GR`` cycles apart, that the step operands hold
while no step is sent, that every residue the core returns is below the
modulus of its array row, and that no output buffer overflows.

A second checker in the same file, ``dbf_msa_feed_sva``, is bound to every
``dbf_msa_feed``. It keeps a reference queue of the returned rows and
checks that the row data in every cycle after a head tag equal the row at
that head, that a head tag never stands without row data, and that the RAM
slices are read in the first cycle of each head and at no other time and
are written with each read response. The figures in the table above are those of
``make test-msa_reduced`` and ``make test-msa_full`` with the row data behind
the RAM wrapper, and they are the same as those measured with the row queue
in flops.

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
     - the data of a step follow two cycles later; low is a bubble, and
       the other controls of the cycle and the data two cycles later are
       then ignored
   * - ``s_step_first``, ``s_step_last``
     - in
     - 1
     - first and last step of a tile, both set for ``K = 1``, with
       ``s_step_valid``
   * - ``s_step_split``
     - in
     - 1
     - group 1 takes its operands from the upper half of ``s_step_data``,
       with ``s_step_valid``
   * - ``s_step_weight``
     - in
     - ``32 ROWS``
     - weight of array row ``r`` at ``[32r +: 32]``, two cycles after the
       step's controls, like the three data ports below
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

The step controls lead the step data by two cycles so that the core can
copy them through two register levels before the data arrive. In the rest
of this section the cycle of a step is the cycle of its data.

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

Every latency is fixed. If the data of the last step of a tile are presented
in cycle ``t`` (its controls in cycle ``t - 2``), group ``g`` delivers its row
``i`` in cycle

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
stage.

The moduli of a tile are captured with its last step and copied to a hold
register one cycle later, so the capture register is free again before the
next last step, at least ``GR`` cycles later. ``GR + 1`` cycles after the last
step the group-0 rows of the hold register load a shift register, which
feeds the group-0 chains one row per cycle, and the group-1 rows move to a
waiting register. ``GR`` cycles later the waiting rows load the shift
register of group 1 in the same way. Every load happens at a fixed distance
from the last step, so each is timed from the step timeline and no queue
pointer selects among the rows.

Skew and deskew
~~~~~~~~~~~~~~~

Physical row ``p`` receives its weights ``p`` cycles late and column ``c``
its operands ``c`` cycles late, so that matching pairs meet in every PE.
Split operands for group 1 are ``GR + c`` cycles late, because they enter at
row ``GR``. Residues of column ``c`` leave the reducers ``c`` cycles after
those of column 0 and are delayed by ``COLS - 1 - c`` cycles to line up.

These delay lines are triangular, so at full size flops alone would cost about
1.08 million bits. Columns are instead paired into 64-bit lines with a shared
delay and a single extra register for the later column. A shared delay of 16
cycles or more is a circular buffer in one ``dbf_ram_1r1w`` of 128 words,
which synthesis maps to one ASAP7 ``fakeregfile_128x64`` macro. A delay of
more than 128 cycles (the last three split-operand pairs at full size) reads
the RAM after 128 cycles and ends in flops, because a second macro would need
the wrapper's select between the two, which fans out to every bit of the line.
Shorter delays are flop chains. Every line writes and reads only for valid
entries, and the RAMs address their circular buffers with a time counter (see
"Control distribution" below).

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
     - 5,632
     - 60 of 128 x 64
   * - output deskew, both groups
     - 11,264
     - 112 of 128 x 64
   * - total
     - 26,368
     - 228 RAMs, 228 macros

The other state of the core at full size is 382 flops per PE (782,336 in
all), 758 per reducer after synthesis (194,048 in all), about 21,000 in the
modulus registers and chains, and about 2,400 in the control copies, step
timelines, valid lines, time counters, tag queue pointers and output lines
described below.

Control distribution
~~~~~~~~~~~~~~~~~~~~

At full size a step control reaches thousands of enables and hundreds of RAM
macros, spread over the whole array. Every such net is therefore split into
registered copies, each meant to sit near its loads and each serving at most
32 register bits or RAM pins. The copies carry the ``keep`` attribute, since
synthesis would otherwise merge registers with equal inputs.

The step controls arrive two cycles before the step data. In the cycle
before the data they load the roots: one register each for valid, first,
last and split, one root per 32 modulus words, and in each input skew one
write root per 16 pairs. In the cycle of the data the roots load the leaves,
which are the first positions of the step timelines and the write valid
register of every delay line. From there each control moves one position
per cycle, and each position serves only the loads of that cycle.

.. list-table:: Control copies at full size
   :header-rows: 1

   * - Copies
     - Cycle, from the step data
     - Number
     - Served by each
   * - valid, first, last and split roots, modulus capture root, two tag
       queue roots
     - -1
     - 7
     - up to 32 registers
   * - write roots of the input skews
     - -1
     - 4 per skew
     - up to 32 write valid registers
   * - write valid of a RAM line
     - 0, or the column's deskew cycle
     - 1 per RAM, 228 in all
     - 1 RAM
   * - valid line of a flop line
     - each stage
     - 1 per 32-bit word and stage
     - 32 bits
   * - valid, split, first and last timelines
     - 0 onward
     - 1 per cycle of the line
     - up to 32 bits, 1 RAM read and 1 PE
   * - split operand select of row ``GR``
     - ``GR + c`` for column ``c``
     - 1 per column
     - 32 bits
   * - deskew RAM reads
     - ``COLS - 2`` after column 0
     - 1 per 32 pairs and group
     - up to 32 RAMs
   * - time counters
     - every cycle
     - 1 per 8 pairs of every skew and deskew
     - 8 RAMs
   * - modulus capture and hold enables
     - 0 and 1
     - 32 each
     - 32 bits
   * - modulus stream and waiting-row loads
     - ``GR + 1`` and ``2 GR + 1``
     - 32 and 16
     - 32 bits
   * - ``q`` and ``q'`` chain valid lines
     - stream cycle onward
     - 1 per chain position and chain
     - 32 bits
   * - tag queue loads
     - 0
     - 1 per tag entry (20)
     - 1 tag of 31 bits

A flop delay line keeps one valid line per 32-bit word, started from its own
write valid register, so each valid register loads one word of one stage. A
RAM delay line writes with its own write valid register and reads with the
timeline position of its read cycle, which besides serves at most the
odd-column register of one pair and the PE of one row. The deskew lines of pair
``p`` start from the output valid line at column ``2p``. Their RAMs all read
in the same cycle, ``COLS - 2`` cycles after column 0, so they read through
two copies registered from the output valid line one cycle earlier.

Each skew and deskew has one time counter per 8 pairs, and every counter is
reset with the core and counts every cycle, so all copies hold the same
value. A counter bit drives the write address and the read-address
subtractor of at most 8 RAMs. The weight lines have a counter of their own,
which synthesis removes at the shipped sizes, because no weight line is a
RAM there.

The moduli of a tile are loaded at fixed distances from its last step, so
their enables are copied from the last-step timeline: one copy per 32-bit
word of the capture, hold, waiting and shift registers. The tag queue uses
one-hot pointers. Its write pointer moves with a root of the last step, one
cycle before the tag arrives, and a registered load per entry writes the
tag, so no shared push signal reaches every tag bit.

Reset
~~~~~

``rst`` clears the control roots and copies, the step timeline, the valid
lines of every delay line, the time counters, the control bits of every PE and
reducer, the drain tokens, the modulus load copies and chain valid lines, the
tag queue pointers and the output row counters. Tiles that were open or
draining are dropped, and no row of them leaves after the reset. The controls
of a step may be presented in the first cycle after the reset. Datapath
registers and RAM contents are not reset, because every register is loaded
before a valid bit reads it.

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
the reset. The testbench presents the controls of each step and passes its
data through two registers, so the data arrive two cycles later, and random
values sit on every data port and control flag during bubbles.

The bound checker (``dbf_msa_array_sva.sv``) asserts that no accumulating
add leaves the signed 72-bit range, that operand registers and partial
products hold without a valid step, that every reducer result lies in
``[0, q)`` and its ``t2`` in ``(-q, 2q)``, that every output residue is below
the modulus of its row, that each group's rows leave in order and
consecutively, that the reducers and modulus chains move in step, that
group 1 follows group 0 by ``GR`` cycles, that the tag queue neither
overflows nor underflows and keeps one-hot pointers, and that the sender
keeps its rules. For the control distribution it asserts that every root
equals its port signal one cycle earlier, that the timelines start exactly
two cycles after the step controls, that every split select, modulus load
and chain valid copy equals the timeline position it stands for, that every
delay line's write valid copies equal its early valid one cycle earlier and
its read or last-stage valid equals it one line length later, that every
deskew read copy equals its source, and that every time counter equals the
number of cycles since reset.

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

The 8 x 32 size is the smallest at which the skew lines use RAMs. At the
full column count the longest split line fills its 128-word RAM, and at the
full size the three longest end in flops after it. The wide and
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

``make synth-msa_array`` synthesizes the whole core at full size, with the
PE and the reducer synthesized once each and timed inside it through their
extracted timing models (doc/synthesis.rst describes the flow). Its ports
are not timed in this run. Cells count every PE, reducer and macro instance
as one cell.

.. list-table::
   :header-rows: 1

   * - Module in ``make synth-msa_array``
     - Cells
     - Flops
     - Area (um^2)
     - Worst slack (ps)
     - Worst path
   * - ``dbf_msa_pe``
     - 9,176
     - 382
     - 1,118
     - 1,037.3
     - weight register into a stage 1 cross product
   * - ``dbf_msa_reducer``
     - 21,107
     - 758
     - 2,600
     - 1,104.7
     - ``t2`` into the final residue register
   * - ``dbf_msa_array``
     - 172,643
     - 49,977
     - 91,326 (62,700 in 228 macros)
     - 1,093.8
     - ``q`` chain register into the ``q_stage2`` input of a reducer

The fan-out report of the core lists no net other than the clock, the reset
and its buffered copies, and the two tie nets with more than 66 cell inputs,
counted through the buffers that synthesis inserted. The nets at 66 are the
copies that enable 32 bits. ASAP7 has neither an enable flip-flop nor a
2:1 multiplexer, so synthesis builds each enabled bit from an AND2 and an
AO21 gate, and a 32-bit enable reaches about twice as many gate inputs. The
stage valids inside the PE and the reducer are not spread over copies. One
valid register enables all partial products of its stage, and reaches up to
133 gate inputs in the PE and 155 in the reducer, which synthesis buffers
within each block.
