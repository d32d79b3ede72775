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
     - instruction intake, range table and memory order, burst generation, MODLOAD, done reports
   * - ``dbf_mem_rd``
     - one per master, read bursts and collection of beats into row writes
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
``s_cpl_req_ready`` are low.

Instruction flow
----------------

An instruction taken on the issue port passes a five-stage intake pipeline
that works out its burst plan and its byte range, and then enters a table of
four entries. Entries are allocated, generated and retired in issue order. The
issue port is ready while fewer than four instructions are held, counting those
in the intake pipeline.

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

The generator takes the oldest entry that has not been generated, once no older
entry that it waits for (below) is still held, and emits one burst descriptor a
cycle. Descriptors go to the masters in turn, master 0 first, into a queue of
two (reads) or four (writes) in each engine. An instruction is finished when
every burst it emitted has completed, and reports leave in issue order.

Memory order
~~~~~~~~~~~~

When an instruction enters the table, its range is compared with that of every
older entry still held. A load (LOAD, LOAD2D or MODLOAD) waits for an older
overlapping store, and a store waits for any older overlapping load or store.
The result is one wait bit per older entry, which is cleared when that entry
retires. Since an entry retires only after its last response (and, for a load,
after its last scratchpad write is granted), a waiting instruction starts no
burst before the older one is complete in memory. Later instructions wait
behind it, because generation is in order. Two loads never wait for each other.

Read bursts
-----------

Each read engine owns AXI IDs 0 to 31, one per outstanding burst, so at most 32
read bursts are outstanding per master and no ID is reused before its last
beat. A table indexed by ID holds the burst's first row, its instruction and
its beat count, so a returning beat finds its row and lane segment with no
search. Read data of different IDs may interleave beat by beat.

Beats are collected into row writes with one open segment and one output
register per engine. A beat joins the open segment when it belongs to the same
row of the same burst. A beat of another burst closes the open segment, which
is written with only the lanes received so far enabled, and opens a new one. A
segment is also closed by the beat that ends its row. Without interleaving, a
full-size row takes one scratchpad grant. With beat-by-beat interleaving a row
takes up to 16 grants of 16 lanes each, and the only cost of a legal
interleaving is these extra write grants. Any interleaving is handled, because
each segment carries its own row and lane mask. At reduced size every beat is a
whole row and takes one grant. A full-size load of ``2^16`` words takes about
2,300 cycles in the unit testbench when bursts return whole, and about 4,150
cycles when every beat comes from a different burst, because the two read engines then
need two write grants a cycle from one write port.

The two read engines share the unit's scratchpad write port. When both have
a row ready they take turns, and the turn passes after every grant. A request
that is not granted keeps the port, unchanged, until its grant, so the other
engine waits even when the turn is its own. A burst is complete when the
write that holds its last beat is granted. When the write port is slow, the
engine lowers ``rready``, since read data is never buffered beyond one open
segment and one output row.

Write bursts
------------

Each write engine owns AXI IDs 0 to 15, so at most 16 write bursts are
outstanding per master. A descriptor is split between the address queue, which
issues ``aw`` as soon as an ID is free, and the row walker, which reads the
burst's rows from the scratchpad ahead of the W channel. Read data returns
exactly ``DBF_SPM_RD_LATENCY`` cycles after the grant without back-pressure, so
the walker requests a row only while the row buffer has room for it and for
every read still in flight. That count can only fall while a request waits,
so a raised request is never withdrawn. The row buffer holds two rows at
full size and eight at reduced size, where a row drains in one beat. The W
channel sends each row as ``L / 16`` beats with every strobe set and
``wlast`` on the last beat of the burst. A burst is complete when its ``b``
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
placed ahead of transfers there. Their IDs lie above the transfer IDs.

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
processor. A completion record is written as one beat at its address rounded
down to 64 bytes, with the record copied to all four 16-byte lanes and only the
strobes of its own lane set. The W channel of master 0 follows ``aw`` order, so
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
range unwritten.

Port shim
---------

``dbf_mem_shim`` runs on the ungated clock and is reset only by the cluster
reset. It passes each channel through a two-entry register slice with
registered ``ready``, and counts what it owes: read bursts forwarded without
their last beat, write bursts without their response, and W beats of forwarded
bursts not yet sent. A W beat is taken from the unit only when the burst it
belongs to has been committed to the port, so the port never sees W data of a
burst whose address was dropped.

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
separate stages. The unit has not yet been timed on its own by synthesis. A returning beat looks
up its burst in one cycle and joins its segment in the next. The row write of
a read engine is offered from a register that is not refilled in the cycle it
is granted, so the scratchpad grant does not reach the beat-collection logic.

Verification
------------

The unit testbench (``dv/unit/mem``) joins ``dbf_mem``, both shims, an AXI4
slave memory model per master and a behavioural scratchpad. The slave model has
a latency of 200 cycles, random back-pressure on every channel, responses out
of order across IDs, read data interleaved beat by beat across IDs, SLVERR and
DECERR by address range, writes applied to memory only when the B response is
taken and read data sampled when the beat is offered. Expected values come from
the memory image rule, applied to the testbench's own memory and scratchpad
contents. Protocol checkers (``dbf_mem_axi_sva``, ``dbf_mem_sva`` and
``dbf_mem_shim_sva``) are bound to both masters of the unit, to the port side
of each shim, to the unit's own ports and to the shim's drain.
``dbf_mem_sva`` checks that each scratchpad request keeps its row, and a
write its mask and data, until it is granted. Its cover points record a
waiting request of each port kept while the turn belongs to the other
engine.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Checks
   * - ``mem_full``
     - 256 lanes, 2,048 rows
     - as below
   * - ``mem_reduced``
     - 16 lanes, 256 rows
     - as below

Each test runs from random initial state and checks, word by word: LOAD and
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
1.25 times as long as with the read port free. A write engine checker
(``dbf_mem_wr_sva``) asserts that the rows an engine has been granted never
run ahead of its W beats by more than its row buffers.

.. list-table::
   :header-rows: 1

   * - Figure
     - Full size
     - Reduced size
     - Target
   * - read bursts outstanding per master
     - 32
     - 32
     - 32
   * - write bursts outstanding per master
     - 16
     - 16
     - 16
   * - scratchpad write grants per loaded row, bursts returned whole
     - 1.00
     - 1.00
     - 1
   * - STORE of ``2^16`` words beside a reader of every cycle, cycles
     - 2,207 (2,266 alone)
     - not run
     - at most 1.25 times alone

Choices not fixed by the contract
---------------------------------

* Port names on the fetch and completion side are the mirror of the command
  processor's (``s_fetch_req_*``, ``m_fetch_rsp_*``, ``s_cpl_req_*``,
  ``m_cpl_rsp_*``), as the cluster top level connects them.
* Completion records are written at the 64-byte aligned address with the
  16-byte lane chosen by ``wstrb``.
* After an error, no new burst of the failing instruction is issued.
* ``m_wake`` is high while the unit holds an instruction.
* The shim drops requests it holds but has not yet presented at the port.
