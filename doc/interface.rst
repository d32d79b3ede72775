Dibbler-FHE cluster interface
=============================

The cluster is one synchronous block on one clock. A host writes limb-level
instructions into command rings in memory and rings a doorbell through the
register port. The command processor fetches the instructions over AXI
master 0, checks them, holds up to 64 in a window and issues each one to its
execution unit once the buffers it names are free of hazards. Results stay in
the scratchpad or are stored to memory, and every instruction ends with a
completion record in the completion ring and, when enabled, an interrupt.

This document specifies what is seen at the ports and registers. It is the
contract for the RTL, the reference model and the testbench. The symbols
``L`` (lanes), ``D`` (bank depth in words) and ``W`` (window depth) take the
values of the build in use.

Builds
------

The RTL is parameterized, and two builds are shipped.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Reduced size
   * - lanes ``L`` (banks, NTT width)
     - 256
     - 16
   * - log2 N range
     - 13 to 16
     - 5 to 8
   * - bank depth ``D``
     - 32,768 words
     - 256 words
   * - rows per buffer ``L/8``
     - 32
     - 2
   * - buffers ``8D/L``
     - 1,024
     - 128
   * - array
     - 16 x 128
     - 4 x 16
   * - row register file per array row
     - 8,192 words
     - 512 words
   * - moduli, window entries, command rings
     - 64, 64, 4
     - 64, 64, 4 (16, 16, 4 in the layout build)

In general log2 N runs from ``2 log2 L - 3`` to ``2 log2 L``, so a limb has
``R = N / L`` rows with ``L/8 <= R <= L``.

Ports
-----

Every port is synchronous to ``clk``. Bus signals follow the AXI4, AXI4-Lite
and AXI4-Stream specifications. Master prefixes are ``m0_axi_`` and
``m1_axi_``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - cluster clock, 400 MHz
   * - ``rst``
     - in
     - 1
     - cluster reset, active high, synchronized inside the cluster
   * - ``cluster_id``
     - in
     - 2
     - position on the exchange ring, static
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - slave
     - addr 12, data 32
     - register port (``awaddr``, ``awprot``, ``wdata``, ``wstrb``, ``bresp``, ``araddr``, ``arprot``, ``rdata``, ``rresp``)
   * - ``m0_axi_*``, ``m1_axi_*``
     - master
     - id 6, addr 64, data 512
     - memory masters with every AXI4 signal except ``*user``, ``*region`` and ``*qos``; ``awsize`` and ``arsize`` are always 6, ``awburst`` and ``arburst`` always INCR, ``awcache`` and ``arcache`` always 4'b0011
   * - ``s_xch_t*``
     - slave
     - data 512, id 2, dest 2, user 32
     - exchange ring input (``tvalid``, ``tready``, ``tdata``, ``tlast``, ``tid``, ``tdest``, ``tuser``)
   * - ``m_xch_t*``
     - master
     - as above
     - exchange ring output
   * - ``irq``
     - out
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``, registered
   * - ``qreqn``
     - in
     - 1
     - Q-channel quiescence request, active low
   * - ``qacceptn``
     - out
     - 1
     - Q-channel accept, active low
   * - ``qdeny``
     - out
     - 1
     - Q-channel deny
   * - ``qactive``
     - out
     - 1
     - the cluster has work or a doorbell pending
   * - ``pwr_iso_req``
     - out
     - 1
     - isolation request to the power switch
   * - ``pwr_ret_req``
     - out
     - 1
     - retention request to the power switch
   * - ``pwr_down_req``
     - out
     - 1
     - power-off request for the compute domain
   * - ``pwr_down_ack``
     - in
     - 1
     - the power switch reports the compute domain off (1) or on (0)

The cluster never drives ``*valid`` from a combinational path of its own
``*ready`` inputs. Every output ``*valid`` and data signal is registered.

Register map
------------

Registers are 32 bits wide at 4-byte aligned offsets. A write with a partial
``wstrb`` updates only the enabled bytes. An access to an unlisted offset
returns OKAY, reads as zero and writes nothing. Reserved bits read as zero.
Offsets are byte offsets from the slave's base. Ring ``r`` (0 to 3) owns the
block at ``0x100 + 0x20 r``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x44424631
     - identification ("DBF1")
   * - 0x004
     - CONFIG
     - RO
     - build
     - [3:0] log2 L, [8:4] largest log2 N, [15:9] window depth, [23:16] number of moduli, [28:24] log2 D
   * - 0x008
     - CLUSTER
     - RO
     - port
     - [1:0] ``cluster_id``
   * - 0x010
     - CTRL
     - RW
     - 0x0000000c
     - [0] FETCH_ENABLE, [1] SOFT_RESET, [2] SLEEP_ENABLE, [3] GATE_ENABLE
   * - 0x014
     - STATUS
     - RO
     - 0x00000001
     - [0] IDLE, [1] COMPUTE_RESET, [2] QUIESCED, [14:8] window occupancy
   * - 0x020
     - IRQ_STATUS
     - W1C
     - 0
     - [0] COMPLETION, [1] ERROR, [2] CPL_WRITE_ERROR
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x028
     - IRQ_COALESCE
     - RW
     - 0
     - [7:0] COUNT, [31:16] TIME
   * - 0x030
     - CPL_BASE_LO
     - RW
     - 0
     - completion ring byte address [31:6]; bits [5:0] read as zero
   * - 0x034
     - CPL_BASE_HI
     - RW
     - 0
     - completion ring byte address [63:32]
   * - 0x038
     - CPL_SIZE
     - RW
     - 4
     - [4:0] log2 of the number of records, 4 to 16
   * - 0x03c
     - CPL_HEAD
     - RW
     - 0
     - [15:0] index of the next record the host will read
   * - 0x040
     - CPL_TAIL
     - RO
     - 0
     - [15:0] index of the next record the cluster will write
   * - 0x044
     - ERR_STATUS
     - W1C
     - 0
     - [0] CPL_WRITE_ERROR, [2:1] its ``bresp``
   * - 0x048
     - ERR_ADDR_LO
     - RO
     - 0
     - address of the first failed record, ``CPL_BASE + 16 index`` [31:0]
   * - 0x04c
     - ERR_ADDR_HI
     - RO
     - 0
     - address of the first failed record, ``CPL_BASE + 16 index`` [63:32]
   * - 0x080
     - PM_CTRL
     - RW
     - 0
     - [0] Q_ENABLE (answer Q-channel requests; when 0 every request is denied)
   * - 0x084
     - PM_STATUS
     - RO
     - 0
     - [2:0] power state (0 run, 1 draining, 2 accepted, 3 off, 4 waking, 5 denied)
   * - 0x088
     - Q_TIMEOUT
     - RW
     - 0x00010000
     - drain time limit in cycles before a Q-channel request is denied
   * - 0x08c
     - XCH_TIMEOUT
     - RW
     - 0x00100000
     - limit in cycles on each exchange wait. 0 ends a wait in its first cycle unless its clear-to-send or row is already there
   * - 0x090
     - UNITS
     - RO
     - build
     - bit ``u`` set when execution unit ``u`` is present in this build. Bit 0, the command processor, is always 1
   * - ring + 0x00
     - RING_BASE_LO
     - RW
     - 0
     - ring byte address [31:9]; bits [8:0] read as zero
   * - ring + 0x04
     - RING_BASE_HI
     - RW
     - 0
     - ring byte address [63:32]
   * - ring + 0x08
     - RING_SIZE
     - RW
     - 4
     - [4:0] log2 of the number of instructions, 4 to 16
   * - ring + 0x0c
     - RING_HEAD
     - RO
     - 0
     - [15:0] index of the next instruction to fetch
   * - ring + 0x10
     - RING_TAIL
     - RW
     - 0
     - [15:0] index one past the last instruction the host has written (doorbell)
   * - ring + 0x14
     - RING_CTRL
     - RW
     - 0
     - [0] ENABLE
   * - ring + 0x18
     - RING_STATUS
     - RO
     - 0
     - [0] HALTED, [15:8] status of the failure, [31:16] ring index of the failed instruction
   * - ring + 0x1c
     - RING_RESUME
     - WO
     - 
     - [15:0] index from which fetching resumes

A value written to CPL_SIZE or RING_SIZE below 4 is taken as 4, and above 16 as
16. CPL_BASE, CPL_SIZE, RING_BASE and RING_SIZE may be written only while
CTRL.FETCH_ENABLE is 0 and STATUS.IDLE is 1, and writes at other times are
ignored. A write to RING_SIZE sets that ring's HEAD and TAIL to zero, and a
write to CPL_SIZE sets CPL_HEAD and CPL_TAIL to zero and the phase to one.
This holds also for a write while the cluster is off or in its power-up
reset, and such a write does not raise ``qactive``.
Ring indices count modulo the ring size.

Command rings
-------------

A command ring is an array of ``2^RING_SIZE`` instructions of 32 bytes at
RING_BASE. The ring is empty when HEAD equals TAIL, and the host keeps at
most ``2^RING_SIZE - 1`` instructions in it. The cluster fetches from ring
``r`` while CTRL.FETCH_ENABLE and RING_CTRL.ENABLE are 1, the ring is not
HALTED and HEAD differs from TAIL. Rings are served round robin in bursts of
at most 8 beats (16 instructions). A fetch burst never crosses a boundary of
16 instructions and never asks for more instructions than the window has free
slots. HEAD advances when an instruction enters the window.

Writing TAIL is the doorbell. A TAIL equal to HEAD stops fetching. TAIL only
moves forward, and a ring is stopped by clearing RING_CTRL.ENABLE. The
instructions in memory between HEAD and TAIL must not change until HEAD has
passed them. An instruction may be read more than once before it enters the
window.

Instructions of one ring enter the window in ring order. Instructions of
different rings interleave in an order that is free.

Instruction format
------------------

An instruction is 256 bits, stored little-endian as eight 32-bit words, with
bit 0 the least significant bit of the first word.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - OPCODE
     - operation
   * - 8
     - CHAIN
     - this instruction feeds the next instruction of its ring
   * - 9
     - ACC
     - KSIP adds into its destinations instead of overwriting them
   * - 10
     - FORM
     - AUTO: 0 coefficient form, 1 evaluation form
   * - 11
     - SPLIT
     - BCONV and MATMUL: run the array as two 8-row halves
   * - 13:12
     - CSEL
     - consumer of a chained pair: the source the stream replaces (0 SRC0, 1 SRC1, 2 SRC2)
   * - 15:14
     - reserved
     - must be zero
   * - 31:16
     - TAG
     - host tag, returned in the completion record
   * - 36:32
     - LOGN
     - log2 N of the limbs named
   * - 39:37
     - reserved
     - must be zero
   * - 45:40
     - MOD
     - modulus index
   * - 47:46
     - reserved
     - must be zero
   * - 63:48
     - DST0
     - first buffer of destination 0
   * - 79:64
     - DST1
     - first buffer of destination 1
   * - 95:80
     - SRC0
     - first buffer of source 0
   * - 111:96
     - SRC1
     - first buffer of source 1
   * - 127:112
     - SRC2
     - first buffer of source 2
   * - 191:128
     - ADDR
     - memory byte address
   * - 223:192
     - IMM
     - immediate
   * - 255:224
     - AUX
     - second immediate

A field that an opcode does not use must be zero, except DST, SRC, ADDR, IMM
and AUX fields, which are ignored when unused. A limb of log2 N spans
``N / N_min`` consecutive buffers from the buffer named, where ``N_min`` is the
smallest supported size, and the span must end inside the row space.

Opcodes
-------

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Unit
     - Reads
     - Writes
     - Operation
   * - 0x01
     - FENCE
     - command processor
     - 
     - 
     - waits for every older instruction
   * - 0x02
     - LOAD
     - memory
     - memory at ADDR
     - DST0
     - copy the memory image of a limb into DST0
   * - 0x03
     - STORE
     - memory
     - SRC0
     - memory at ADDR
     - copy limb SRC0 to its memory image at ADDR
   * - 0x04
     - LOAD2D
     - memory
     - memory at ADDR
     - DST0, IMM[15:0] rows
     - row ``i`` comes from ``ADDR + i * AUX`` (see below)
   * - 0x05
     - STORE2D
     - memory
     - SRC0, IMM[15:0] rows
     - memory at ADDR
     - row ``i`` goes to ``ADDR + i * AUX``
   * - 0x08
     - MODLOAD
     - memory
     - 64-byte record at ADDR
     - modulus MOD
     - load one entry of the modulus table
   * - 0x10
     - NTT
     - NTT
     - SRC0
     - DST0
     - forward negacyclic transform, coefficient to evaluation form
   * - 0x11
     - INTT
     - NTT
     - SRC0
     - DST0
     - inverse transform, evaluation to coefficient form, scaled by ``N^-1``
   * - 0x20
     - ADD
     - element-wise
     - SRC0, SRC1
     - DST0
     - ``d = a + b mod q``
   * - 0x21
     - SUB
     - element-wise
     - SRC0, SRC1
     - DST0
     - ``d = a - b mod q``
   * - 0x22
     - MUL
     - element-wise
     - SRC0, SRC1
     - DST0
     - ``d = a b mod q``
   * - 0x23
     - MAC
     - element-wise
     - SRC0, SRC1, SRC2
     - DST0
     - ``d = c + a b mod q``
   * - 0x24
     - SMUL
     - element-wise
     - SRC0
     - DST0
     - ``d = a IMM mod q``
   * - 0x25
     - RESCALE
     - element-wise
     - SRC0, SRC1
     - DST0
     - ``d = (a - [b]) IMM mod q`` (see below)
   * - 0x26
     - KSIP
     - element-wise
     - SRC0, SRC1, SRC2, and DST0, DST1 when ACC
     - DST0, DST1
     - ``d0 = [d0] + a b``, ``d1 = [d1] + a c mod q``
   * - 0x30
     - ROWLOAD
     - array
     - SRC0
     - row register file
     - fill the row register file (see the operations manual)
   * - 0x31
     - BCONV
     - array
     - SRC0 and following limbs
     - DST0 and following limbs
     - base conversion
   * - 0x32
     - MATMUL
     - array
     - SRC0 and following rows
     - DST0 and following rows
     - modular matrix product
   * - 0x40
     - AUTO
     - automorphism
     - SRC0
     - DST0
     - ``X -> X^k`` with ``k = IMM``
   * - 0x50
     - KEYEXP
     - key expansion
     - SRC0 (seed row)
     - DST0
     - uniform key limb from a seed
   * - 0x60
     - P2LIFT
     - power-of-two
     - SRC0
     - DST0 and following limbs
     - lift mod ``2^beta`` onto scratch primes
   * - 0x61
     - P2RECOVER
     - power-of-two
     - SRC0 and following limbs
     - DST0
     - Garner recovery to mod ``2^beta``
   * - 0x70
     - SEND
     - exchange
     - SRC0
     - 
     - send a limb to another cluster
   * - 0x71
     - RECV
     - exchange
     - 
     - DST0
     - receive a limb from another cluster

Field use by opcode
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Opcode
     - Fields
     - Checked at decode
   * - LOAD, STORE
     - LOGN, DST0 or SRC0, ADDR
     - LOGN range, buffer range, ADDR multiple of 1,024
   * - LOAD2D, STORE2D
     - DST0 or SRC0, ADDR, IMM[15:0] rows (1 or more), AUX stride in bytes
     - rows not zero, buffer range of the rows, ADDR and AUX multiples of 1,024
   * - MODLOAD
     - MOD, ADDR
     - MOD below the table size, ADDR multiple of 64
   * - NTT, INTT
     - LOGN, MOD, SRC0, DST0
     - LOGN range, buffer range, MOD loaded, MOD_ROOT
   * - ADD, SUB, MUL, MAC, SMUL, KSIP
     - LOGN, MOD, sources, destinations, IMM for SMUL
     - LOGN range, buffer range, MOD loaded, KSIP destinations disjoint
   * - RESCALE
     - LOGN, MOD, SRC0, SRC1, DST0, IMM, AUX[5:0] modulus of SRC1
     - as above, and AUX[5:0] loaded
   * - ROWLOAD
     - SRC0, IMM[15:0] rows, AUX[15:0] first word of the row register file
     - rows not zero, ``AUX[15:0] + n G`` inside the row register file (see the operations manual), buffer range of the rows
   * - BCONV
     - LOGN, MOD first output modulus, SRC0 first of K input limbs, DST0 first of M output limbs, IMM[15:0] K, IMM[31:16] M, ADDR[31:0] Amax, ADDR[63:32] Bmax
     - K from 1 to 15, bound, buffer ranges, overlap, moduli loaded
   * - MATMUL
     - LOGN (ignored, any value), MOD, SRC0 first of K rows, DST0 first of M rows, IMM[15:0] K, IMM[31:16] M, ADDR[31:0] Amax, ADDR[63:32] Bmax
     - K from 64 to 4,608, bound, row ranges, overlap, MOD loaded
   * - AUTO
     - LOGN, MOD, FORM, SRC0, DST0, IMM ``k``
     - ``k`` odd and below ``2N``, with ``N`` from LOGN as written, buffer range, overlap, MOD loaded
   * - KEYEXP
     - LOGN, MOD, SRC0 seed row (lanes 0 to 7), DST0, IMM[15:0] key, IMM[23:16] digit, IMM[31:24] limb
     - buffer ranges, MOD loaded
   * - P2LIFT
     - LOGN, MOD first of ``m`` scratch moduli, SRC0, DST0 first of ``m`` limbs, IMM[5:0] beta
     - beta at most 31, buffer ranges, overlap, moduli loaded
   * - P2RECOVER
     - LOGN, MOD, SRC0 first of ``m`` limbs, DST0, IMM[5:0] beta
     - as P2LIFT
   * - SEND, RECV
     - LOGN, SRC0 or DST0, AUX[1:0] peer cluster, IMM[15:0] transfer tag
     - buffer range

SMUL and RESCALE check IMM below ``q`` in the unit after issue, so every
decode check and POISONED come first.

Every other opcode, including 0x00, is illegal. An opcode whose unit is absent
from the build (UNITS register) finishes with UNIT_ABSENT. In the table,
``a``, ``b`` and ``c`` are the words of SRC0, SRC1 and SRC2 at one index, and
``d``, ``d0`` and ``d1`` those of the destinations. Element-wise operations use
modulus MOD and treat every index alike, so they apply in either form.

Data layout
-----------

The scratchpad holds ``D`` rows of ``L`` 32-bit words, one word per bank and
row. Buffer ``b`` is rows ``b L / 8`` to ``(b + 1) L / 8 - 1``. A limb of
``N = R L`` words at buffer ``b`` occupies ``R`` consecutive rows from the
buffer's first row.

In coefficient form coefficient ``n`` sits in row ``n mod R`` of the limb at
lane ``n div R``. In evaluation form the value at evaluation index ``E`` sits
in row ``E mod R`` at lane ``E div R``. Every stored word of a limb lies in
``[0, q)``, and the units may assume it.

The memory image of a limb is its rows in order, each row as ``L`` words
little-endian with lane 0 at the lowest address. Word ``(row, lane)`` is at
``ADDR + 4 (row L + lane)``. LOAD and STORE require ADDR to be a multiple of
1,024, so no burst crosses a 4 KiB boundary. LOAD2D and STORE2D copy IMM[15:0]
whole scratchpad rows from DST0 or SRC0 onward, and row ``i`` sits at
``ADDR + i AUX`` in memory, where ADDR and AUX must be multiples of 1,024.

Conflict-free access modes
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each bank serves one read and one write per cycle. Every mode touches at
most one word per bank and cycle.

* A row access reads or writes lane ``b`` of one row in bank ``b``.
* The affine mode reads or writes one row through the lane map
  ``b -> (k b + c) mod L`` with odd ``k``. Odd ``k`` is a unit modulo the power
  of two ``L``, so the map is a bijection of the lanes and each bank is touched
  once.
* The NTT's first pass over a forward transform reads row ``n2`` whole, which
  is a row access. Its output row ``n2`` is written to transpose frame row
  ``n2`` rotated by ``n2`` lanes, so frame bank ``b`` holds output ``j`` of row
  ``n2`` at ``b = (j + n2) mod L``. The second pass reads, for beat ``g``, the
  words ``j = g + m R`` of every row ``n2 < R``, for ``m < L/R``. These sit in
  banks ``(g + m R + n2) mod L``, and since ``m R + n2`` runs once through
  ``0 .. L - 1`` the beat touches each frame bank once. The beat's outputs
  ``E = j + L t`` all have ``E mod R = g``, so they form row ``g`` of the
  evaluation-form limb, a row access. The inverse transform runs the same
  accesses in reverse.
* An automorphism in coefficient form sends coefficient ``n = l R + r`` to
  ``n k mod 2N``. Its row ``r k mod R`` depends only on ``r``, and its lane is
  ``(l k + floor(r k / R)) mod L``, an affine map of ``l`` with odd ``k``. The
  same holds for evaluation indices, because ``2E + 1`` maps to
  ``(2E + 1) k mod 2N``, which is again of the form ``2E' + 1`` with
  ``E' = (E k + (k - 1)/2) mod N``.

Number-theoretic transform
--------------------------

For a modulus ``q`` with 2-adic valuation ``v`` of ``q - 1``, the modulus
table holds a root ``psi`` of exact order ``2^w``, ``w = min(v, 2 log2 L + 1)``.
A transform of size ``N`` is legal when ``2N`` divides ``q - 1``, that is when
``log2 N + 1 <= v``, and uses ``psi_N = psi^(2^(w - log2 N - 1))``, a
primitive ``2N``-th root of unity.

* NTT: ``A[E] = sum over n of a[n] psi_N^((2E + 1) n) mod q`` for ``E < N``.
* INTT: ``a[n] = N^-1 sum over E of A[E] psi_N^(-(2E + 1) n) mod q``.

Both place their outputs by the layout rule above, in natural order. A
transform may run in place (DST0 equal to SRC0). A modulus with
``log2 N + 1 > v`` fails with MOD_ROOT, so 65,537 (``v = 16``) is accepted up to
``N = 2^15`` and rejected at ``2^16``.

Modulus table
-------------

MODLOAD reads the 64-byte record at ADDR, which must be 64-byte aligned. Word
0 is ``q``, word 1 is ``psi`` and word 2 is ``psi^-1 mod q``. The other words
are reserved and must be zero. ``q`` must be odd with ``2^16 < q < 2^31``,
and ``psi`` and ``psi^-1`` must lie in ``[0, q)``, or MODLOAD fails with
ILLEGAL_FIELD. The cluster computes ``-q^-1 mod 2^32``, ``2^64 mod q`` and
``v`` itself. The order of ``psi`` is not checked, and a wrong root gives
wrong transforms. A MODLOAD is serializing: it enters the window, waits until
every older instruction has finished, runs alone, and no younger instruction
enters the window until it finishes. An entry keeps its value until the next
MODLOAD of the same index, a SOFT_RESET or a cluster reset.

Element-wise operations
-----------------------

ADD, SUB, MUL and MAC follow the opcode table. SMUL takes IMM in ``[0, q)``,
and a larger IMM fails with ILLEGAL_FIELD. A destination may equal a source.
A destination that overlaps a source without being equal to it leaves the
destination undefined, for the element-wise operations and the transforms
alike.

RESCALE divides by a dropped modulus ``p``, the entry named by AUX[5:0]. SRC0
is a limb mod ``q`` and SRC1 the limb mod ``p`` of the same size. The word
``b`` of SRC1 is centered to ``[b] = b`` when ``b <= (p - 1)/2`` and
``[b] = b - p`` otherwise, reduced mod ``q``, and the result is
``(a - [b]) IMM mod q``, where IMM holds ``p^-1 mod q`` in ``[0, q)``. The
cluster does not check that IMM is the inverse.

KSIP is one step of the key-switch inner product. With ACC clear it writes
``d0 = a b`` and ``d1 = a c``, and with ACC set ``d0 = d0 + a b`` and
``d1 = d1 + a c``, all mod ``q``. DST0 and DST1 must not overlap (OVERLAP),
and a source may equal a destination.

Chained pairs
-------------

An instruction with CHAIN set and the next instruction of its ring form a
pair. The producer's result streams to the consumer row by row and replaces
the consumer's source named by CSEL, and the producer writes no buffer. A
pair enters the window in one step, even when its halves arrive in different
fetch bursts, and is checked as one.

.. list-table::
   :header-rows: 1

   * - Producer
     - Consumer
   * - NTT, INTT
     - ADD, SUB, MUL, MAC, SMUL, RESCALE, KSIP
   * - ADD, SUB, MUL, MAC, SMUL, RESCALE
     - NTT, INTT
   * - KEYEXP
     - ADD, SUB, MUL, MAC, SMUL, KSIP
   * - P2LIFT
     - NTT
   * - NTT, INTT
     - P2RECOVER

A pair fails with CHAIN when its path is not listed, when the consumer has
CHAIN set too, when LOGN differs, when CSEL names a source the consumer does
not read, or when a P2LIFT or P2RECOVER half has beta 0. These checks belong
to the pair, and the producer takes CHAIN. A half that fails any check gets
its own status and the other half CHAIN_PARTNER, and neither runs. When both
halves fail their own decode or poison checks, each keeps its own status. A
producer with CHAIN set that is the last instruction before TAIL waits in the
fetcher until its consumer is written.

For hazards a pair counts as one instruction that reads the sources of both
halves (less the streamed one) and writes the consumer's destinations. An
in-place pair, such as ``x = INTT(c x)``, is safe, because the producer reads
every row of ``x`` before the consumer writes its first row. A consumer
writes no row of its destinations before it has taken the first row of the
stream. A pair issues
both halves in the same cycle. When a pair is the oldest waiting instruction
of either of its units, that unit issues nothing younger than the pair until
the pair issues, and older instructions of either unit still issue. A half
that fails after issue still moves every row of the stream, with undefined
contents, and the other half then finishes with CHAIN_PARTNER. A pair that
fails a pair check does not issue, so its poison is not checked.

Ordering and hazards
--------------------

An instruction issues when its unit can take it and no older unfinished
instruction in the window writes a buffer it reads, or reads or writes a
buffer it writes. Each unit runs its own instructions in window order, and
units run out of order with respect to each other. The memory unit is the
exception: its loads (LOAD, LOAD2D, MODLOAD) and its stores (STORE, STORE2D)
form two streams, each run in window order, and the two streams are ordered
only by the memory order below. An instruction leaves the
window when its unit reports it finished. The outcome of any program is the
outcome of running its instructions one at a time in window order.

Loads and stores also keep memory order. A LOAD, LOAD2D or MODLOAD whose
memory range overlaps that of an older unfinished STORE or STORE2D, or a store
whose range overlaps an older unfinished load or store, waits until the older
one has received its last response. Stores are visible in memory when their
completion record is written.

A load and a store whose ranges do not overlap may therefore finish in
either order. The memory unit finishes two transfers whose ranges overlap in
window order, its loads in window order among themselves, and its stores
likewise. Completion records follow the order in which instructions leave the
window, and that order is free among instructions that have finished (see
"Completion records"), so the records of any two instructions can appear out
of window order. What the host can rely on is the meaning of a record: a
store's record is written after its data is visible in memory, and a load
that overlaps an older store has read that store's data. A load that waits
for an overlapping store also holds every younger load, even one that
overlaps nothing.

A STORE or STORE2D that fails with SLVERR or DECERR finishes in the cycle in
which the command processor takes its report from the memory unit. Every
LOAD, LOAD2D or MODLOAD whose range overlaps the store's range and that
entered the window after the store and no later than that cycle issues no
burst, wherever it waits. It finishes with the store's status and
poisons its destination buffers, because the memory it would read is
undefined. A MODLOAD treated in this way writes no modulus. A load that enters
the window in the same cycle as the store finishes is treated in the same
way, and a load that enters in any later cycle reads memory. A load that is
cancelled or fails with POISONED at issue keeps that status (see "Errors and
restart"). A load that meets two such stores takes the status of the one that
finishes first.

A FENCE finishes when every older instruction in the window has finished, and
no younger instruction issues before that.

Completion records
------------------

Every instruction that enters the window writes exactly one 16-byte record at
``CPL_BASE + 16 CPL_TAIL``, in the order the instructions leave the window.
Finished instructions leave one a cycle, and the order among those that have
finished is free, so it need not be window order even within one ring.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - TAG
     - the instruction's TAG
   * - 17:16
     - RING
     - ring the instruction came from
   * - 31:24
     - STATUS
     - status code
   * - 47:32
     - INDEX
     - ring index of the instruction
   * - 55:48
     - OPCODE
     - the instruction's opcode
   * - 63
     - PHASE
     - 1 on the first pass through the completion ring, inverted on each wrap
   * - 95:64
     - SEQ
     - count of instructions that entered the window before this one since reset

CPL_TAIL counts records as they are queued for writing. A record below it may
not be in memory yet. It is there once its PHASE shows the current pass, or
once COMPLETION has counted it.

The completion ring is full when ``CPL_TAIL + 1 = CPL_HEAD`` modulo its size.
While it is full, finished instructions stay in the window and no record is
written, so a full ring eventually stops fetching. An AXI error on a record
write sets ERR_STATUS and IRQ_STATUS.CPL_WRITE_ERROR and the ring still
advances.

IRQ_STATUS.COMPLETION is set when the number of records written since it was
last set reaches IRQ_COALESCE.COUNT (0 counts as 1), or when IRQ_COALESCE.TIME
is non-zero and that many cycles have passed since the first record not yet
signalled. IRQ_STATUS.ERROR is set when a ring halts.

Status codes
------------

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 0x00
     - OK
     - finished normally
   * - 0x01
     - CANCELLED
     - an older instruction of the ring failed, and this one had not issued
   * - 0x02
     - ILLEGAL_OPCODE
     - opcode not defined
   * - 0x03
     - ILLEGAL_FIELD
     - reserved bit set, misaligned address, MOD beyond the table, IMM out of range, a row count of zero, a ROWLOAD past the row register file, bad modulus record
   * - 0x04
     - BUFFER_RANGE
     - a buffer span ends outside the row space
   * - 0x05
     - LOGN_RANGE
     - LOGN outside the build's range
   * - 0x06
     - MOD_NOT_LOADED
     - a modulus used has not been loaded
   * - 0x07
     - MOD_ROOT
     - ``2N`` does not divide ``q - 1``
   * - 0x08
     - K_RANGE
     - K outside 1 to 15 (BCONV) or 64 to 4,608 (MATMUL)
   * - 0x09
     - OVERFLOW_BOUND
     - declared bounds break ``K Amax Bmax < 2^71``
   * - 0x0a
     - BETA_RANGE
     - beta above 31
   * - 0x0b
     - OVERLAP
     - an AUTO, BCONV or MATMUL destination meets its source, a P2LIFT or P2RECOVER destination meets a source other than limb for limb (see the operations manual), or KSIP destinations overlap
   * - 0x0c
     - POISONED
     - a buffer that the instruction reads is poisoned
   * - 0x0d
     - AXI_SLVERR
     - SLVERR on a transfer of the instruction
   * - 0x0e
     - AXI_DECERR
     - DECERR on a transfer of the instruction
   * - 0x0f
     - XCH_TIMEOUT
     - an exchange wait passed XCH_TIMEOUT
   * - 0x10
     - XCH_PROTOCOL
     - an exchange packet broke the protocol
   * - 0x11
     - CHAIN
     - illegal chained pair
   * - 0x12
     - CHAIN_PARTNER
     - the other half of the pair failed
   * - 0x13
     - UNIT_ABSENT
     - the unit is not in this build
   * - 0x14
     - FETCH_ERROR
     - AXI error while fetching from the ring

Decode checks run in the order of the table, and the first failing check
gives the status. A failed instruction does not run, except for the AXI and
exchange errors, which arise while it runs.

Errors and restart
------------------

Any status other than OK and CANCELLED halts the instruction's ring. The ring
sets RING_STATUS.HALTED with the status and index, fetches no more, and sets
IRQ_STATUS.ERROR. In the cycle the failed instruction leaves the window,
every younger instruction of that ring in the window that has not issued is
cancelled. Each cancelled one leaves the window without running and writes
its own record with CANCELLED. Younger instructions of the ring that had
already issued run to the end and report their own status. Other rings go on.

A FETCH_ERROR writes one record with TAG 0, the opcode 0 and the ring index
of the first instruction of the failed burst, and halts the ring. None of the
burst's instructions enter the window. When a chained producer was waiting
for the failed burst, the record names the producer's index instead, so a
resume at that index fetches the pair again. The record is not an
instruction, so
its SEQ field holds the count at that time and the next instruction to enter
the window takes the same value.

A LOAD, LOAD2D or RECV that fails with an AXI or exchange error leaves its
destination rows undefined and sets the poison bit of each buffer it was to
write. This includes a load that takes the error of an older overlapping
store (see "Ordering and hazards"). An instruction that reads a poisoned buffer fails with POISONED at
issue without running. An instruction that finishes OK clears the poison bits
of the buffers it wrote. Poison bits are cleared by SOFT_RESET and cluster
reset.

Writing RING_RESUME of a halted ring sets HEAD to the value written and
clears HALTED, and fetching resumes. The write is ignored while the ring is
not halted or still has instructions in the window or in a fetch. An
instruction of a halted ring whose fetch was already under way enters the
window as CANCELLED. The host may resume at
the failed index, after it, or anywhere else.

Memory transfers
----------------

Every LOAD, STORE and 2-D transfer is split into bursts of 16 beats (1 KiB)
or, for a shorter transfer, one burst of the whole. Bursts are spread over
both masters. Each master keeps at most 32 read bursts and 16 write bursts
outstanding. These limits count LOAD, STORE and 2-D bursts. Master 0 also
carries ring fetches of up to 16 beats outstanding, one modulus record read
and up to four completion writes. These use IDs that no transfer uses and take
precedence over transfers on master 0. Read responses with different IDs may
return in any order. A completion record is written as one beat at its address
rounded down to 64 bytes, with WSTRB enabling only the record's 16 bytes. A
2-D row that is shorter than 1 KiB (every row at the reduced size) is one
burst of its own, so at the reduced size 2-D transfers use one-beat bursts. Every burst of an instruction that has been issued runs to
its last response, even after an error response, and the instruction then
finishes with the first error it saw (SLVERR before DECERR within one beat).
A loaded row that holds an error beat is still written to the scratchpad.
Read data of different IDs may interleave beat by beat without loss of
rate.
An EXOKAY response is taken as OKAY.

Exchange ring
-------------

A packet is one or more beats with TDEST the target cluster and TID the
source. TUSER[1:0] is the kind (0 data, 1 clear-to-send), TUSER[17:2] the
transfer tag from the instruction's IMM[15:0], TUSER[25:18] the receive
number and, in a data packet, TUSER[30:26] the sender's LOGN. TUSER[31] is
the cut bit, which is set only on the closing beat of a cut packet (below).
Every other beat of a packet carries the same TUSER. A data packet is one
row, ``L / 16`` beats of 16 words with lane 0 in the low bits of the first
beat. A cluster takes
packets whose TDEST is its ``cluster_id`` and forwards all others beat by
beat, ahead of its own traffic. Beats of packets from different sources may
therefore interleave on the ring, while the beats of one source stay in order
and its packets do not interleave with each other. Forwarding is in the always-on slice and works through
quiescence, power-down and compute-domain reset.

Each cluster keeps one 8-bit receive number, which advances on every RECV,
wraps at 256 and is cleared only by ``rst``. RECV from cluster AUX[1:0] with
tag IMM[15:0] advances the receive number and sends a clear-to-send carrying
the tag and the new number. A cluster has at most one receive posted at a
time. The always-on slice keeps one clear-to-send per source cluster. A newer
one from that source replaces it whatever its tag, and it survives
quiescence and compute-domain reset. SEND to cluster AUX[1:0] with tag
IMM[15:0] waits until the kept clear-to-send of that cluster has the same tag,
takes it (the entry is then empty) and sends the limb as ``R`` data packets,
one row each in row order, with the number of that clear-to-send. The
exchange unit runs one SEND and one RECV side by side. An instruction waits
while an earlier one of its own kind runs and holds back the later
instructions of the unit. A SEND may name the cluster itself. Its packets go
round the ring, and it waits for a clear-to-send of the cluster's own RECV,
which normally runs beside it, so this case is one that the one-at-a-time
outcome rule does not cover. A clear-to-send kept from a RECV that has ended
also serves it, and its rows are then discarded.

A data packet is written only when its source, tag and number match the
posted receive and the receiving compute domain is running. All other data
packets, and packets of any other kind, are discarded. A matching data packet
whose LOGN differs from the RECV's, which ends on a beat other than its last,
or which has a beat with the cut bit set, fails the receive with
XCH_PROTOCOL and its row is not written. A SEND waits at most
XCH_TIMEOUT cycles for its clear-to-send, and a RECV at most XCH_TIMEOUT
cycles for its first data packet and for each later one. Either ends with
XCH_TIMEOUT. Sending rows has no time limit.

A SEND counts its wait from the cycle after it issues. It takes a
clear-to-send that arrives on ``s_xch`` no later than XCH_TIMEOUT - 1 cycles
after the cycle in which it issues, whether before or after that cycle. When
no beat is ahead of its clear-to-send, a RECV counts its wait from the cycle
before the clear-to-send is first offered on ``m_xch``, which with
``m_xch_tready`` high is also the cycle before it leaves. The RECV then takes
a first row whose first beat arrives on ``s_xch`` from 3 cycles before that
offer to XCH_TIMEOUT - 3 cycles after it. A beat that arrives earlier is
discarded, and one that arrives later finds the RECV ended with XCH_TIMEOUT.
Beats ahead of the clear-to-send, such as through traffic, delay its offer
but not the count, and a stall on ``m_xch`` delays its leaving, so both
shorten the wait seen at the ports.

A SEND finishes OK only after the always-on slice has taken every beat of its
rows, so they reach the ring whole through any later compute-domain reset.
Only the RECV's status tells that they arrived, because a receive that failed
or was retried discards rows with an older number. A SEND cut by a
compute-domain reset in mid-packet has that packet closed by one beat of zero
data with TLAST, the packet's TDEST and TUSER, and the cut bit set, whichever
beat the reset came at. Its receiver therefore fails with XCH_PROTOCOL even
when only the last beat was missing. Because the receive number wraps, a
clear-to-send kept through 256 later RECVs of its receiver can match a new
receive with the same tag and number.

Resets
------

The cluster reset ``rst`` returns every register and every control state to
its reset value. Scratchpad contents are undefined after it, every modulus
table entry is unloaded and every poison bit is clear. While ``rst`` is high
no port accepts a transfer: the AXI4-Lite ready signals, ``s_xch_tready`` and
every master's ``*valid`` are low. ``rst`` is synchronized in two stages, so
the cluster leaves reset two cycles after ``rst`` falls, and an access offered
earlier waits. ``rst`` is applied together with the reset of the AXI
interconnect and the exchange ring, and with the reset of the power switch,
which leaves the compute domain powered (``pwr_down_ack`` low).

The cluster reset may come while the power switch holds the compute domain
off, and the cluster then leaves reset waking, with ``pwr_iso_req`` and
``pwr_ret_req`` high and ``pwr_down_req`` low, resets the compute domain and
its retained state for 16 cycles once ``pwr_down_ack`` falls, and raises
``qacceptn`` only while ``qreqn`` is high. A reset that withdraws
``pwr_down_req`` before it is acknowledged cancels the power-down, and the
switch may then raise ``pwr_down_ack`` only in the cycle after the request
fell.

The Q-channel controller is not reset with the cluster. At every edge of
``rst`` the cluster drives ``qdeny`` low and ``qacceptn`` to the level of
``qreqn``, but keeps ``qacceptn`` low while ``pwr_down_ack`` is high or a
``pwr_down_req`` withdrawn at that edge may still be acknowledged. A request
held low across the reset is thereby accepted. When the reset ends with
``qreqn`` low and the switch on, the cluster stays quiesced and powers the
compute domain down as after an accept, and a later ``qreqn`` rise wakes it.
Because ``qdeny`` may fall only while ``qreqn`` is high, the controller must
withdraw a denied request before it applies ``rst``.

The compute domain is everything except the always-on slice, which holds the
register file, the Q-channel and power-switch control, the AXI port shims,
exchange forwarding, the reset synchronizer, the cluster clock gate and the
isolation clamps. Writing CTRL.SOFT_RESET resets the compute domain
for 16 cycles. The window is dropped without completion records, every ring
is disabled and un-halted with HEAD and TAIL at zero, CPL_HEAD and CPL_TAIL
return to zero, the modulus table is unloaded and every poison bit is
cleared. Scratchpad contents become undefined. Each AXI master's port shim
completes every write burst already started with WSTRB zero and takes every
response still owed before it forwards new requests. SOFT_RESET reads as 1
and STATUS.COMPUTE_RESET is 1 until the shims are clear and the reset has
ended. During a compute-domain reset the register port accepts accesses, and
writes to RING_TAIL and RING_RESUME are held (no ``awready``) until it ends.

Quiescence and power
--------------------

The Q-channel follows the AMBA low-power interface. On ``qreqn`` falling with
PM_CTRL.Q_ENABLE set, the cluster stops fetching, lets the window drain and
every AXI transaction finish, and then sets ``qacceptn`` low. When the drain
has not finished within Q_TIMEOUT cycles it sets ``qdeny`` instead and fetching
resumes. After the accept the cluster clock gate closes and the cluster
raises ``pwr_iso_req``, then ``pwr_ret_req``, then ``pwr_down_req``, one cycle
apart, and waits for ``pwr_down_ack``. On ``qreqn`` rising it drops
``pwr_down_req``, waits for ``pwr_down_ack`` to fall, opens the clock gate,
resets the compute domain for 16 cycles while keeping retained state, drops
``pwr_ret_req`` and then ``pwr_iso_req``, and raises ``qacceptn``. The reset
needs the clock, because every reset in the cluster is synchronous. ``qactive`` is high while the window
is not empty, a ring has HEAD different from TAIL, or a beat for this cluster
has just arrived on ``s_xch``, one cycle per beat.

Isolation
~~~~~~~~~

While ``pwr_iso_req`` is high, every signal that leaves the compute domain is
clamped in the always-on slice to the value below, whatever the domain drives.
``pwr_iso_req`` rises one cycle after ``qacceptn`` falls and falls one cycle
before ``qacceptn`` rises, so isolation covers the switch handshake, the time
off and the 16-cycle reset at power-up.

.. list-table::
   :header-rows: 1

   * - Signals from the compute domain
     - Clamped to
     - Seen at the ports
   * - memory unit requests, write data and response ready of both masters
     - 0
     - no address or write beat is offered on ``m0_axi`` or ``m1_axi``
   * - exchange unit send stream, receive ready, receive-number step and clear-to-send lookup
     - 0
     - the ring forwards as usual, and packets for this cluster are discarded as while its gate is closed
   * - completion, halt and record-error events, window occupancy, ring in-window bits, unit look-ahead and busy bits
     - 0
     - IRQ_STATUS and ERR_STATUS do not change, STATUS shows an empty window, and ``qactive`` counts the window as empty
   * - command processor idle
     - 1
     - STATUS.IDLE reads 1
   * - ring HEAD, halt status, failing status and index, CPL_TAIL
     - value in the last cycle before isolation
     - RING_HEAD, RING_STATUS and CPL_TAIL read the retained values, and ``qactive`` compares HEAD with TAIL as before

Retained state
~~~~~~~~~~~~~~

The state below keeps its contents through power-down. The power-up reset
clears every other register of the compute domain, and a drained window holds
nothing else. The power-up reset changes none of the state below, whatever
the other registers of the domain hold when power returns. Every register of
the register map is in the always-on slice and keeps its value.

.. list-table::
   :header-rows: 1

   * - State
     - Contents
   * - scratchpad
     - every bank
   * - modulus table
     - loaded entries with their constants, the NTT unit's twiddle tables built from them, and the entry and pending flag of a twiddle-table build that the power-down interrupted, which the NTT unit completes after power-up
   * - row register file
     - the array unit's row registers
   * - poison bits
     - one per buffer
   * - ring positions
     - HEAD, halt status, failing status and index of every ring, CPL_TAIL with its phase, the completion sequence number

Scratchpad power
----------------

With CTRL.SLEEP_ENABLE set, a bank enters light sleep after 1,024 cycles with
no access. A request that meets a sleeping bank wakes it and waits 4 cycles.
Sleep changes timing only, never contents.
