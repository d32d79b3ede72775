Memory unit
===========

The memory unit (``dbf_mem``) moves limbs between the scratchpad and memory
for LOAD, STORE, LOAD2D and STORE2D, reads modulus records for MODLOAD, and
carries the command processor's ring fetches and completion records. It drives
two AXI4 masters of 512 bits. Each master reaches its cluster port through a
port shim (``dbf_mem_shim``) in the always-on slice, which keeps the port legal
across a compute-domain reset. The file list is ``rtl/mem/mem.f``.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``dbf_mem``
     - top of the unit, scratchpad port arbitration
   * - ``dbf_mem_ctrl``
     - instruction intake, MODLOAD, done reports
   * - ``dbf_mem_range``
     - byte range of a transfer in four stages, used by the intake and by the slot table
   * - ``dbf_mem_pending``
     - slot table of loads that have entered the window and not yet been taken
   * - ``dbf_mem_stream``
     - one for loads and one for stores, instruction table, memory order and burst generation
   * - ``dbf_mem_rd``
     - one per master, read bursts, burst buffer and row writes
   * - ``dbf_mem_wr``
     - one per master, write bursts and row reads ahead of the W channel
   * - ``dbf_mem_ring``
     - master 0 only, merges ring fetch, completion writes and modulus record reads ahead of transfers
   * - ``dbf_mem_shim``
     - always-on port shim, one per master
   * - ``dbf_mem_slice``
     - register slice of the shim with a flush input

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Reduced size
     - Meaning
   * - ``LANES``
     - 256
     - 16
     - words per scratchpad row
   * - ``BANK_DEPTH``
     - 32,768
     - 256
     - scratchpad rows
   * - ``WINDOW_DEPTH``
     - 64
     - 64
     - window slots, one entry of the slot table each

A row holds ``LANES / 16`` beats of 64 bytes. At full size a row is 16 beats,
so a 16-beat burst is one row. At reduced size a row is one beat, so a 16-beat
burst covers 16 rows.

Ports
-----

The issue, done and scratchpad client ports are those of the cluster
microarchitecture, and the unit is the scratchpad client of rank
``DBF_CLIENT_MEM``. The other ports are listed below. The command processor
names them from its own side (``m_fetch_req``, ``s_fetch_rsp``, ``m_cpl_req``,
``s_cpl_rsp``), so the directions here are mirrored.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_preview_valid``
     - in
     - 1
     - a LOAD, LOAD2D or MODLOAD entered the window in the cycle before, no back-pressure
   * - ``s_preview_slot``, ``s_preview_instr``
     - in
     - 6, 256
     - its window slot and instruction
   * - ``s_fetch_req_valid``, ``s_fetch_req_ready``
     - in, out
     - 1
     - ring fetch request
   * - ``s_fetch_req_addr``, ``s_fetch_req_beats``
     - in
     - 64, 4
     - byte address and beats (1 to 8), within one 512-byte block
   * - ``m_fetch_rsp_valid``, ``m_fetch_rsp_ready``
     - out, in
     - 1
     - fetched beats in request order
   * - ``m_fetch_rsp_data``, ``m_fetch_rsp_last``, ``m_fetch_rsp_resp``
     - out
     - 512, 1, 2
     - beat, last beat of its request, ``rresp``
   * - ``s_cpl_req_valid``, ``s_cpl_req_ready``
     - in, out
     - 1
     - completion record write
   * - ``s_cpl_req_addr``, ``s_cpl_req_data``
     - in
     - 64, 128
     - 16-byte aligned address and record
   * - ``m_cpl_rsp_valid``, ``m_cpl_rsp_resp``
     - out
     - 1, 2
     - one pulse per record in request order with its ``bresp``, no back-pressure
   * - ``m_mod_valid``, ``m_mod_ready``
     - out, in
     - 1
     - checked modulus record to the table
   * - ``m_mod_index``, ``m_mod_q``, ``m_mod_root``, ``m_mod_root_inv``
     - out
     - 6, 32, 32, 32
     - entry and its words
   * - ``s_mod_done``, ``s_mod_status``
     - in
     - 1, 8
     - pulse when the table has the entry, and the MODLOAD status
   * - ``m0_axi_*``, ``m1_axi_*``
     - master
     - id 6, addr 64, data 512
     - ``aw`` (valid, ready, id, addr, len), ``w`` (valid, ready, data, strb, last), ``b`` (valid, ready, id, resp), ``ar`` (valid, ready, id, addr, len), ``r`` (valid, ready, id, data, resp, last)

Size, burst type, cache, lock and protection are fixed and driven in the
cluster top level. Every ``valid`` and payload on the masters is registered.
While ``rst`` is high, ``s_issue_ready``, ``s_fetch_req_ready`` and
``s_cpl_req_ready`` are low. On master 0, ``rready`` and ``bready`` are
decoded from the response ID and are low while ``rvalid`` or ``bvalid`` is
low, so they are known from reset on even though the ID inputs are not.

Instruction flow
----------------

An instruction taken on the issue port passes a five-stage intake pipeline
that works out its burst plan and its byte range. It then enters one of two
streams (``dbf_mem_stream``). Loads (LOAD, LOAD2D and MODLOAD) enter the load
stream and stores (STORE and STORE2D) the store stream. Each stream has a table
of eight entries, which are allocated, generated and retired in issue order
within the stream. The issue port is ready while fewer than eight instructions
are held in all, counting those in the intake pipeline, no failed store
waits to retire, and no failed store is being marked (see "Memory order"). Because either table
can hold all eight, a stream never waits for a free entry while the other one
is held up.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Bursts
     - Byte range
   * - LOAD, STORE
     - ``N / 256`` bursts of 16 beats, or one burst of ``N / 16`` beats when ``N < 256``
     - ``ADDR`` to ``ADDR + 4N``
   * - LOAD2D, STORE2D
     - one burst of one row (``L / 16`` beats) per row, row ``i`` at ``ADDR + i AUX``
     - ``ADDR`` to ``ADDR + (rows - 1) AUX + 4L``
   * - MODLOAD
     - one beat
     - ``ADDR`` to ``ADDR + 64``

The span ``(rows - 1) AUX`` is formed from two 16 by 16 products, so it needs
no wide multiplier in one cycle. A 2-D transfer at reduced size is made of
one-beat bursts, because each row is 64 bytes and rows sit at least 1 KiB
apart.

Each stream has its own generator. It takes the oldest entry of its stream
that has not been generated, once no entry that it waits for (below) is still
held, and emits one burst descriptor a cycle. The load generator sends its
descriptors to the two read engines in turn and the store generator to the two
write engines, master 0 first, into a queue of two (reads) or four (writes) in
each engine. An instruction is finished when every burst it emitted has
completed. Each stream retires its finished entries in its own order, and the
done port takes one report a cycle from either stream, in turns when both have
one ready. A load may therefore be reported before an older store that it does
not overlap.

Memory order
~~~~~~~~~~~~

When an instruction enters its table, its range is compared with that of every
entry still held in the other stream and, for a store, in its own stream. A
load waits for every older overlapping store, and a store for every older
overlapping load or store. The result is one wait bit per entry of each table,
which is cleared when that entry retires. An entry retires only after its last
response (and, for a load, after its last scratchpad write is granted), so a
waiting instruction starts no burst before the older one is complete in
memory. A load that waits also holds the loads behind it, because each
generator works in issue order. Two loads never wait for each other, and a
store that is slow to read its rows never holds a load that does not overlap
it.

The outcomes that the host can see are listed below.

.. list-table::
   :header-rows: 1

   * - Pair, older first
     - Order of their done reports
   * - load and load, store and store
     - issue order
   * - store and overlapping load, load and overlapping store
     - issue order, and the younger one starts no burst before the older one finishes
   * - load and store that do not overlap
     - either order

A load that waited in the table for a store that fails (SLVERR or DECERR)
takes the store's status when the store retires. Its generator then emits no
burst, and the load finishes with that status, so the command processor
poisons its buffers. A load that enters in the cycle the failing store retires
takes the status in the same way. A failed store is held back from retiring
while any instruction is in the intake pipeline, so every load taken before
the store retires is in the table by then. The issue port is not ready while
the store waits, nor from its retirement until its report has been taken on
the done port.

Loads that have not been taken when the report is taken are found through the
slot table (``dbf_mem_pending``). The command processor gives the unit every
LOAD, LOAD2D and MODLOAD on the preview port in the cycle after its window
entry. The table forms its byte range in five stages (the instruction fields,
then ``dbf_mem_range``) and holds it per window slot with a pending bit. The
bit is cleared when the slot is taken on the issue port, and a new preview of
the slot clears the entry and drops any older preview of it still in the
stages. In the cycle a failed store's report is taken, its range and status
are loaded from the report registers into one register copy per 16 slots,
where they stay until the next failed report. The report registers change at
the next retirement, so every compare below uses the held copy. In the cycle after the report the held range is
compared with every pending entry, and each overlapping entry is marked with
the held status. In that cycle and the five after it, each preview that
leaves the stages is compared with the same held range and marked with the
same status, so a load that entered the window no later than the report cycle
is marked whether its range was in the table or still in the stages, whatever
the unit reports in the meantime. A slot that is already marked keeps its
first status.

The issue port stays not ready for these six cycles, so no marked load is
taken before its mark is written. A load taken with a mark enters the load
table with the store's status and is handled as a load that met the store in
the table (no burst, a MODLOAD writes no modulus). A second failed store is
held back from retiring until the marks of the first are written, so the
table marks for one store at a time. A load that enters the window after the report
cycle is not marked and reads memory.

Read bursts
-----------

Each read engine owns AXI IDs 0 to 31, one per outstanding burst, so at most 32
read bursts are outstanding per master. A table indexed by ID holds the
burst's first row, its instruction, its length and its beat count, so a
returning beat finds its row and lane segment with no search. Read data of
different IDs may interleave beat by beat.

At full size a burst is exactly one row, and the engine collects beats in a
burst buffer. The buffer has one row slot per ID and is built from 16 beat
banks of 32 entries of 512 bits, each a ``dbf_ram_1r1w``. A beat is written to
the bank of its beat index at the slot of its ID, one beat a cycle under any
interleaving, so ``rready`` is never lowered after reset. The last beat of a
burst places its slot in a queue of finished slots. The engine reads the head
slot from all 16 banks at once and offers the row as one scratchpad write, with
the lane segments of the burst's beats enabled. The slot and its ID are taken
when the ``ar`` is loaded and freed when the row write is granted. A row with
an error beat is written like any other, and its instruction fails. Each row
takes one write grant, so the two read engines need one grant in eight cycles
at full rate.

.. list-table::
   :header-rows: 1

   * - Row size
     - Collection of beats
     - ID freed
   * - one burst (full size, 16 beats)
     - burst buffer, one write per row
     - when the row write is granted
   * - below one burst (reduced size, 1 beat)
     - open segment and output register, one write per row
     - at the last beat

Where a row is shorter than a burst, as at reduced size, no burst buffer is
built. There a beat joins the open segment when it belongs to the same row of
the same burst, and a beat of another burst or the beat that ends its row
closes the segment. At reduced size every beat is a whole row and takes one
grant. The engine then lowers ``rready`` when the write port is slow, because
read data is held only in the open segment and one output row.

The two read engines share the unit's scratchpad write port. When both have
a row ready they take turns, and the turn passes after every grant. A request
that is not granted keeps the port, unchanged, until its grant, so the other
engine waits even when the turn is its own. A burst is complete when the
write that holds its last beat is granted. The output row is not refilled in
the cycle it is granted, so the grant reaches neither the banks nor the beat
collection.

Ring fetches and modulus record reads use IDs above 31 on master 0 (see "Ring
traffic") and never hold a slot of the burst buffer.

Write bursts
------------

Each write engine owns AXI IDs 0 to 15, so at most 16 write bursts are
outstanding per master. A descriptor is split between the address queue, which
issues ``aw`` as soon as an ID is free, and the row walker, which reads the
burst's rows from the scratchpad ahead of the W channel. Read data returns
exactly ``DBF_SPM_RD_LATENCY`` cycles after the grant without back-pressure, so
the walker requests a row only while the row buffer has room for it and for
every read still in flight. That count can only fall while a request waits,
so a raised request is never withdrawn. The row buffer is a RAM queue
(``dbf_ram_fifo``) with the last-beat flags in flops beside it. A row is
offered to the W channel two cycles after its read data arrives, so a buffer
stays reserved from its row read until the read latency and three cycles have
passed. The buffer holds two rows at full size and nine at reduced size,
where a row drains in one beat and nine buffers keep one row read in every
cycle. The W channel sends each row as ``L / 16`` beats with every strobe set
and ``wlast`` on the last beat of the burst. A burst is complete when its ``b``
response arrives.

The two write engines share the unit's scratchpad read port in the same way,
so a waiting row read keeps the port until it is granted. Each engine tracks
its own reads in flight, so the data needs no tag.

Every row read is boosted (``m_rd_req_boost``). A unit that reads a row in
every cycle, such as the array during a product, would otherwise hold a STORE
to one row per age limit of the scratchpad (64 cycles). Because a read is
issued only into a free row buffer, the engines take at most two rows plus one
row per ``L / 16`` W beats each, which at full size is one read grant in eight
with both masters writing at full rate.

Ring traffic
------------

Ring fetches, modulus record reads and completion writes use master 0 and are
placed ahead of transfers there. Their IDs lie above the transfer IDs, and
each kind is held to its own limit below, apart from the 32 reads and 16
writes of the transfer engines. A record is therefore sent while a slow store
holds all 16 write IDs, and master 0 can have up to 49 read bursts and 20
write bursts outstanding in all.

.. list-table::
   :header-rows: 1

   * - Traffic
     - Channel
     - ID
     - Limit
   * - ring fetch
     - read
     - 32
     - 16 beats outstanding, so two bursts of 8
   * - modulus record
     - read
     - 33
     - one
   * - completion record
     - write
     - 32
     - four outstanding

Fetched beats go to a 16-beat buffer, and a fetch is issued only when the
buffer has room for all of its beats, so ``rready`` never waits on the command
processor. The buffer is a RAM queue with ``rresp`` and ``rlast`` in flops
beside it, and a beat is offered on ``m_fetch_rsp`` two cycles after it is
taken from the R channel. A completion record is written as one beat at its
address rounded down to 64 bytes, with the record copied to all four 16-byte
lanes and only the strobes of its own lane set. The W channel of master 0 follows ``aw`` order, so
a record's beat and a transfer's beats never mix. Fetches and records each use
one ID, so their responses return in order.

Modulus records
---------------

MODLOAD reads the 64-byte record at ADDR. It finishes with ILLEGAL_FIELD if any
of words 3 to 15 is non-zero, ``q`` is even, ``q`` is not above ``2^16`` or not
below ``2^31``, or ``psi`` or ``psi^-1`` is not below ``q``. A record read with
SLVERR or DECERR finishes with AXI_SLVERR or AXI_DECERR. Otherwise the record
is offered on ``m_mod_*`` and the instruction finishes with ``s_mod_status``
when ``s_mod_done`` arrives. A failed record never reaches the table.

Errors
------

Every burst that has been issued runs to its last beat or response, and its
data is written to the scratchpad even when it carries an error, so nothing is
abandoned and every ID returns to its pool. The instruction takes the first
SLVERR or DECERR seen on any of its beats or responses, with SLVERR preferred
when both masters report one in the same cycle. Once an instruction has failed,
the generator emits no further bursts for it, and it finishes when the bursts
already emitted are complete. A failed store can therefore leave part of its
range unwritten, and a load that waited for it finishes with the store's status
without reading (see "Memory order").

Port shim
---------

``dbf_mem_shim`` runs on the ungated clock and is reset only by the cluster
reset. It passes each channel through a two-entry register slice with
registered ``ready``, and counts what it owes: read bursts forwarded without
their last beat, write bursts without their response, and W beats of forwarded
bursts not yet sent. A W beat is taken from the unit only when the burst it
belongs to has been committed to the port, so the port never sees W data of a
burst whose address was dropped.

The slices run on three gated clocks (``dbf_clock_gate``): one for the AR and
AW slices and the queue of burst lengths, one for the W slice, and one for the
R and B slices. A gate is open in reset, while one of its slices holds a beat
or is offered one, while its queue holds a length, and while a slice's
``ready`` is low, as it is in the cycle after reset and during a drain. A
closed gate therefore holds back no change of state, and an idle port clocks
only the shim's counters.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``clk``, ``rst``
     - in
     - always-on clock and cluster reset
   * - ``compute_rst``
     - in
     - compute-domain reset of the unit behind the shim
   * - ``s_axi_*``
     - slave
     - from ``dbf_mem``
   * - ``m_axi_*``
     - master
     - to the cluster port
   * - ``clear``
     - out
     - nothing is owed and no request is held at the port
   * - ``idle``
     - out
     - ``clear``, and no response held and no request offered by the unit

While ``compute_rst`` is high, and after it until ``clear``, the shim takes
nothing from the unit and gives it nothing. Requests held in the slices but not
yet presented at the port are dropped, and a request already presented stays
until it is taken. Every write burst that has been committed is completed with
beats of zero strobe, one every two cycles, and every R beat and B response
that arrives is taken and dropped. New requests pass again in the first cycle
after ``clear`` with ``compute_rst`` low. While ``rst`` is high, ``rready``,
``bready`` and every ``valid`` at the port are low.

Timing
------

Every AXI output is registered. The unit is staged so that no path holds more
than one 16 by 16 product or one carry-propagate addition or comparison of 64
bits, and the 2-D span takes its two 16 by 16 products and two additions in
separate stages. A returning beat looks up its burst in one cycle and is
written to its bank, or joins its segment, in the next. Each bank of the burst
buffer takes its write enable, beat index and slot, and its read enable and
slot, from its own register copy (``dbf_copy_reg``), because one slot address
reaches every macro of the buffer. A finished slot is read from the banks one
cycle after it leaves the queue, and its row is offered a cycle later from the
banks' read registers and a register that is not refilled in the cycle it is
granted, so the scratchpad grant reaches neither the banks nor the beat
collection. Each new entry is compared with the eight
entries of each table in one cycle, one 64-bit comparison deep.

With ``DBF_RAM_MACROS`` defined, ``dbf_ram_1r1w`` maps every array of more
than 4,096 bits to 128 by 64 register-file macros of the platform side by
side, and keeps smaller arrays in flops. The arrays of the unit are listed
below. A write engine needs 128 macros at full size because a whole row is
written in one cycle, although only two of their rows are used.

.. list-table::
   :header-rows: 1

   * - Array
     - Instances
     - Full size
     - Macros
     - Reduced size
     - Macros
   * - burst buffer bank (``dbf_mem_rd``)
     - 16 per read engine
     - 32 by 512
     - 8 each
     - not built
     - none
   * - row buffer (``dbf_mem_wr``)
     - one per write engine
     - 2 by 8,192
     - 128
     - 9 by 512
     - 8
   * - ring fetch buffer (``dbf_mem_ring``)
     - one
     - 16 by 512
     - 8
     - 16 by 512
     - 8

No flop FIFO of the unit holds more than 4,096 bits.

Verification
------------

The unit testbench (``dv/unit/mem``) joins ``dbf_mem``, both shims, an AXI4
slave memory model per master and a behavioural scratchpad. The slave model has
a latency of 200 cycles, random back-pressure on every channel, responses out
of order across IDs, read data interleaved beat by beat across IDs, SLVERR and
DECERR by address range, writes applied to memory only when the B response is
taken and read data sampled when the beat is offered. Expected values come from
the memory image rule, applied to the testbench's own memory and scratchpad
contents. Every done report is checked against the instructions issued before
it: a load may pass an older store and a store an older load, but never an
older instruction of its own stream or one whose range overlaps its own. The
testbench lets one instruction a cycle enter its window, previews each load in
the next cycle and offers it on the issue port from the cycle after that. A
load previewed no later than the cycle after the report of an older
overlapping store that failed must finish with that store's status.

The checkers below are bound in ``dv/checkers/dbf_mem_sva.sv``. The unit
testbench and the top-level testbench both compile that file, so they run in
every ``mem_*`` and every ``top_*`` test.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound to
     - Asserts
   * - ``dbf_mem_sva``
     - ``dbf_mem``
     - nothing is taken in reset, held outputs and scratchpad requests keep their payload until taken, one report per instruction and never ahead of it, only checked modulus records leave, read data returns exactly ``DBF_SPM_RD_LATENCY`` cycles after its grant, and two cover points record a waiting request of each port kept while the turn belongs to the other engine
   * - ``dbf_mem_axi_sva``
     - both masters of ``dbf_mem``, port side of each shim
     - AXI valid and payload held until ready, no valid in the cycle after reset, bursts of at most 16 beats within a 4 KiB page, ``wlast`` on the last beat, at most 32 reads and 16 writes outstanding on the transfer IDs, no transfer ID reused while outstanding, and on the ring IDs at most 16 fetch beats, one record read and four completion writes outstanding, none of them on master 1 of ``dbf_mem``, and no other ID
   * - ``dbf_mem_shim_sva``
     - ``dbf_mem_shim``
     - nothing passes to the unit during reset or drain, a drain ends only when nothing is owed, drain beats carry no strobes, and while a slice clock is closed no beat is taken or held by its slices and none of their registers would change
   * - ``dbf_mem_order_sva``
     - ``dbf_mem_ctrl``
     - a load starts no burst while an older overlapping store is held, a store none while an older overlapping load or store is held, each stream retires in issue order and no entry retires before an older overlapping one, a load poisoned by a failed store in the table or taken with a mark starts no burst and finishes with that status, and the issue port is not ready while a failed store's report waits at the done port
   * - ``dbf_mem_pending_sva``
     - ``dbf_mem_ctrl``
     - from its own model of the preview port and the failed reports, every load enters the load table with the status of the first failed overlapping store whose report came no earlier than the load's window entry, or OK, the issue port is not ready for 6 cycles after a failed report, and no second failed report comes in those cycles
   * - ``dbf_mem_stream_sva``
     - ``dbf_mem_stream``
     - no instruction gets more burst reports than it issued bursts, and none retires with one missing
   * - ``dbf_mem_rd_sva``
     - ``dbf_mem_rd``
     - a slot is never given to a second burst, is freed once, and takes beats only while it is held, no burst is reported done more often than bursts were issued or before every row of it was granted, and with a burst buffer ``rready`` stays high after reset. Seen from the ports, an ``ar`` carries the next descriptor and an ID that no burst holds, every beat is owed, the free pool equals the slots not held (with a burst buffer), a row is offered only for a finished burst and held until granted, each burst is reported done exactly once with its own instruction, a finished row is offered within 4 cycles (3 without a burst buffer), and a descriptor waits at most 1 cycle for its ``ar`` while an ID is free
   * - ``dbf_mem_wr_sva``
     - ``dbf_mem_wr``
     - the rows granted to an engine never run ahead of its W beats by more than its row buffers, an ``aw`` carries the next descriptor and an ID that no burst holds, every response is owed, the free pool equals the IDs not held, each burst is reported done exactly once with its own instruction, and a descriptor waits at most 1 cycle for its ``aw`` while an ID is free

The RAM queues of the ring fetch buffer and the write engines carry the
library checkers of ``dbf_ram_fifo``, and their flag queues those of
``dbf_fifo``, which check order and occupancy in every test that compiles
``dbf_lib_sva``. The unit testbench binds two more checkers from
``dv/unit/mem/tb_mem_queue_sva.sv``, which run in the ``mem_*`` tests only.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound to
     - Asserts
   * - ``tb_mem_ring_queue_sva``
     - ``dbf_mem_ring``
     - no fetched beat meets a full fetch buffer, and the ``rresp`` and ``rlast`` queue holds as many entries as the beat queue
   * - ``tb_mem_wr_queue_sva``
     - ``dbf_mem_wr``
     - no scratchpad row meets a full row buffer, and the last-flag queue holds as many entries as the row queue

The memory order of the two streams is also checked by SymbiYosys on
``dbf_mem_stream`` (``dv/formal/mem_order.sby``). The harness joins a load and
a store stream of two entries each with the report arbiter of
``dbf_mem_ctrl``, and leaves free the entries (4-bit ranges, 0 to 3 bursts),
descriptor acceptance and the burst and error reports, which are limited to
bursts in flight. It asserts that no descriptor is offered for an entry while
an older overlapping entry it waits for is held, that no entry retires with a
burst unreported or before an older overlapping entry, and that a load behind
a failed overlapping store offers no descriptor and finishes failed. The
intake pipeline and its hold of a failed store are not in the harness. The
check is proved without a bound by k-induction (``make
formal-mem_order``), with helper assertions that tie each stream table to
the reference state, and ``make formal-mem_order_cover`` shows that the
proof reaches a load finishing before an older store, a load issuing after
an overlapping store retired and a poisoned load finishing. The helpers also
run in simulation as ``dbf_mem_stream_table_sva`` and
``dbf_mem_order_table_sva``. With the load stream's wait on stores removed,
in a copy, the proof fails.

The ownership rules of the engines are proved without a bound by
``dv/formal/mem_own.sby``, on one read engine with and without a burst
buffer and one write engine, each with two IDs a channel
(``make formal-mem_own_read_full``, ``make formal-mem_own_read_reduced``,
``make formal-mem_own_write_reduced`` and
``make formal-mem_own_write_full``). Their harness and what they leave out
are described in the Dibbler-FHE cluster verification plan, "Formal
proofs".

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Checks
   * - ``mem_full``, ``mem_reduced``
     - 256 lanes and 2,048 rows, 16 lanes and 256 rows
     - the suite below
   * - ``mem_interleave_full``, ``mem_interleave_reduced``
     - as above
     - loads whose read data is interleaved beat by beat across many open bursts, with an error beat, and at full size the rate figure
   * - ``mem_interleave_rate_full``
     - 256 lanes
     - a LOAD of ``2^16`` words at a read latency of 40 cycles, first with whole bursts, then with every beat placed between beats of other bursts whenever another burst is due, timed from issue to report
   * - ``mem_order_full``, ``mem_order_reduced``
     - as above
     - a load that overlaps nothing passes a slow store, an overlapping one waits for its last response, a load behind a store failing with SLVERR or DECERR takes that status and reads nothing, and a load that waits for a free entry behind eight stores, the first of them failing, while the done port takes one report in ten cycles
   * - ``failed_store_queued_full``, ``failed_store_queued_reduced``
     - as above
     - seven loads with read data 4,000 (full) or 3,000 (reduced) cycles late and a store with write responses 600 or 800 cycles late fill the table, the store's first 64 bytes return SLVERR, and a LOAD, a LOAD2D and a MODLOAD of the store's range enter once its first write burst is on the bus. The LOAD must be taken after the store's report, and all three must finish with SLVERR, start no read and write no modulus. A LOAD of the range that enters after the report must read memory and finish OK
   * - ``failed_store_window_full``, ``failed_store_window_reduced``
     - as above
     - a STORE2D of one row failing with SLVERR or DECERR and a LOAD, LOAD2D or MODLOAD of its range whose window entry moves one cycle a round across the store's report, from up to 11 cycles before it to up to 8 after it, with nothing, a younger STORE2D or a younger LOAD2D reporting right behind the failed store. The report is set by holding it at the done port or by holding the write response at the slave. A load that entered no later than the report must finish with the store's status, start no read and write neither its buffer nor a modulus, a later one must read memory and finish OK with its data, and every kind of load must be seen on both sides of the report
   * - ``mem_ring_full``, ``mem_ring_reduced``
     - as above
     - six completion records posted while a STORE holds 16 write bursts on master 0 with write responses 2,000 to 4,000 cycles late, at least four of them sent while all 16 are outstanding and exactly four outstanding at once, then three fetches of 8 beats posted while a LOAD holds 32 read bursts there, at least two of them sent while all 32 are outstanding, and the transfers still at exactly 32 reads and 16 writes per master
   * - ``mem_drain_full``, ``mem_drain_reduced``
     - as above
     - three loads with read bursts open and a store under way, then a compute-domain reset, once after every transfer has finished and once at once, with a load in the first cycle after the reset, no stale scratchpad write and only old or new words in the interrupted store's range

The suite checks, word by word: LOAD and
STORE of every size of the build, four in flight at a time, with the beat after
each stored range unchanged; LOAD2D and STORE2D from 1 to 6 rows with strides
of 1 to 4 KiB and one long transfer; a store followed by an overlapping load
and a load followed by an overlapping store; loads and a store that meet
SLVERR and DECERR ranges, each finishing with the first error seen at the
unit's ports; ring fetches and completion records mixed with the transfers,
checked against memory in order; MODLOAD with a good record, each kind of bad
record and a record read with SLVERR; a compute-domain reset three times and
a cluster reset once in the middle of a 2-D load and store with ring traffic,
with scratchpad reads slowed so that started write bursts are short of data,
followed by a load in the first cycle after the reset, no stale scratchpad
write, only old or new words in the interrupted store's range, and new loads
and stores. Two rounds of stores then run with 30% of scratchpad reads
granted, so that a waiting row read of one write engine meets the other
engine's turn. Last, with no back-pressure, it measures the bursts
outstanding per master. At full size it then repeats a STORE of ``2^16``
words with the scratchpad model granting reads as the arbiter would beside a
higher-ranked client that reads every cycle (a boosted read at once, any
other after 64 cycles of waiting), and fails if the STORE takes more than
1.25 times as long as with the read port free.

.. list-table::
   :header-rows: 1

   * - Figure
     - Full size
     - Reduced size
     - Target
     - Make target
   * - read bursts outstanding per master
     - 32
     - 32
     - 32
     - ``make test-mem_full``, ``make test-mem_reduced``
   * - write bursts outstanding per master
     - 16
     - 16
     - 16
     - ``make test-mem_full``, ``make test-mem_reduced``
   * - scratchpad write grants per loaded row, bursts returned whole
     - 1.00
     - 1.00
     - 1
     - ``make test-mem_full``, ``make test-mem_reduced``
   * - STORE of ``2^16`` words beside a reader of every cycle, cycles
     - 2,267 (2,264 alone)
     - not run
     - at most 1.25 times alone
     - ``make test-mem_full``
   * - LOAD of ``2^16`` words, read data interleaved beat by beat, cycles
     - 2,279 (2,272 with bursts returned whole)
     - not run
     - at most 1.10 times whole (2,499)
     - ``make test-mem_interleave_full``
   * - LOAD of ``2^16`` words at a read latency of 40 cycles, each beat between beats of other bursts, cycles
     - 2,116 (2,112 with bursts returned whole)
     - not run
     - at most 1.05 times whole (2,217)
     - ``make test-mem_interleave_rate_full``

Choices not fixed by the contract
---------------------------------

* Port names on the fetch and completion side are the mirror of the command
  processor's (``s_fetch_req_*``, ``m_fetch_rsp_*``, ``s_cpl_req_*``,
  ``m_cpl_rsp_*``), as the cluster top level connects them.
* Completion records are written at the 64-byte aligned address with the
  16-byte lane chosen by ``wstrb``.
* After an error, no new burst of the failing instruction is issued.
* The shim drops requests it holds but has not yet presented at the port.
* When a load and a store are both ready to report, the reports take turns.
* A load that enters in the cycle a failed overlapping store retires takes
  that store's status, as one that waited for it does.
* The preview port has no ``ready``. A preview in reset is dropped, and the
  load is then taken without a mark.
