Scratchpad
==========

The scratchpad ``dbf_spm`` holds ``L`` lane-interleaved banks of ``D`` 32-bit
words. Bank ``b`` holds lane ``b`` of every row, so row ``r`` is the word at
address ``r`` of each bank. Every bank is one ``dbf_spm_bank`` instance named
``g_bank[b].u_bank``, with one read port and one write port. Eight clients
share the banks through a read arbiter, a write arbiter and two butterfly
networks, one for each direction, and idle banks are put into light sleep.
The file list is ``rtl/spm/spm.f``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Reduced size
     - Meaning
   * - ``LANES``
     - 256
     - 16
     - lanes and banks ``L``
   * - ``BANK_DEPTH``
     - 32,768
     - 256
     - words per bank ``D``
   * - ``LOG_L``, ``ROW_W``
     - 8, 15
     - 4, 8
     - ``log2 L`` and ``log2 D``, derived
   * - ``CLIENTS``
     - 8
     - 8
     - ``DBF_SPM_CLIENTS``

Ports
-----

Client ports are flattened, with client ``c`` at bit offset ``c`` times the
field width. The client number is its rank (``DBF_CLIENT_*``), and rank 0 has
the highest priority.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst``
     - in
     - 1 each
     - clock and synchronous reset
   * - ``sleep_enable``
     - in
     - 1
     - CTRL.SLEEP_ENABLE
   * - ``s_rd_req_valid``, ``s_rd_req_ready``
     - in, out
     - 8 each
     - read request and its grant in the same cycle
   * - ``s_rd_req_row``
     - in
     - 8 ``ROW_W``
     - row address
   * - ``s_rd_req_mode``
     - in
     - 8
     - 0 row, 1 affine
   * - ``s_rd_req_k``, ``s_rd_req_c``
     - in
     - 8 ``LOG_L`` each
     - affine map, output lane ``b`` returns bank ``(k b + c) mod L``
   * - ``s_rd_req_boost``
     - in
     - 8
     - rank this read ahead of every unboosted read
   * - ``m_rd_rsp_valid``
     - out
     - 8
     - read data valid, ``DBF_SPM_RD_LATENCY`` (6) cycles after the grant
   * - ``m_rd_rsp_data``
     - out
     - 8 x 32 ``L``
     - read data, lane ``b`` at bits ``32 b + 31 : 32 b`` of the client's field
   * - ``s_wr_req_valid``, ``s_wr_req_ready``
     - in, out
     - 8 each
     - write request and its grant in the same cycle
   * - ``s_wr_req_row``, ``s_wr_req_mode``, ``s_wr_req_k``, ``s_wr_req_c``
     - in
     - as for reads
     - data lane ``b`` is written to bank ``(k b + c) mod L``
   * - ``s_wr_req_mask``
     - in
     - 8 ``L``
     - lane write enables, indexed by data lane
   * - ``s_wr_req_data``
     - in
     - 8 x 32 ``L``
     - write data
   * - ``s_wake``
     - in
     - 8
     - wake request, every bank is woken and kept awake while a bit is high
   * - ``bank_asleep``
     - out
     - ``L``
     - bank ``b`` is in light sleep

A client holds a request, with every field unchanged, from the cycle it raises
``valid`` until the cycle the scratchpad raises ``ready``. ``ready`` depends
combinationally on ``valid`` and the request fields, so a client must not
derive ``valid`` from ``ready`` in the same cycle. Read responses cannot be
stalled. All eight response fields carry the same data, and only the
``m_rd_rsp_valid`` bit of the client that owns the read is raised.

Access modes
------------

A row access (mode 0) reads or writes lane ``b`` in bank ``b``. An affine
access (mode 1) applies the lane map ``f(b) = (k b + c) mod L``. A read
returns bank ``f(b)`` on output lane ``b``, and a write places data lane
``b`` in bank ``f(b)`` when mask bit ``b`` is set. Both use one row address
for every bank. The map must have odd ``k``. Bit 0 of ``k`` is not used and
is taken as 1, so an even ``k`` behaves as ``k + 1``. A row access is the
affine map with ``k = 1`` and ``c = 0``, and is routed that way.

In a row request ``k`` and ``c`` are reserved and must be zero, for reads and
writes alike. The scratchpad ignores both in row mode.

Arbitration
-----------

Reads and writes are arbitrated separately, and each arbiter decides within
the cycle in which the requests are presented. A request is eligible when
every bank it claims is ready, which is when the bank is awake and has
finished waking, except in the one cycle described under "Light sleep". A read claims every bank, so at most one read
is granted per cycle. A row write claims the banks of its mask bits. An
affine write claims every bank whatever its mask, because it needs the one
write network, so it is granted only in a cycle with no other write.

Each client has a read age and a write age, which count the cycles its
request has waited and return to 0 on the grant. A request becomes aged after
``DBF_SPM_AGE_LIMIT`` (64) cycles of waiting. The read arbiter grants the
eligible read that comes first in this order:

1. aged and boosted reads, by rank;
2. aged reads, by rank;
3. boosted reads, by rank;
4. the rest, by rank.

The write arbiter visits the eligible aged writes by rank and then the other
eligible writes by rank, and grants each write whose banks no write granted
before it in the same cycle has claimed. A granted request is served on all
its lanes in the same cycle.

A request that has waited 64 cycles is therefore granted in the next cycle in
which its banks are awake, unless other aged requests rank ahead of it. When
several requests age together each cycle grants at least one of them, so no
request waits more than ``64 + 8 + DBF_WAKE_CYCLES`` cycles. A low-rank
request under constant traffic from one higher-ranked client is granted after
exactly 64 cycles of waiting.

The clients boost their reads as listed below. The memory unit's reads are
bounded by its row buffers to the rate of its AXI write channels, one grant in
eight at full size (doc/mem.rst, "Write bursts"), so a STORE beside a product
or a transform leaves the other client at least seven grants in eight.

.. list-table::
   :header-rows: 1

   * - Client
     - Rank
     - Boosted reads
   * - NTT unit
     - 0
     - none
   * - systolic array
     - 1
     - none
   * - element-wise unit
     - 2
     - reads of a chained consumer
   * - automorphism unit
     - 3
     - none
   * - power-of-two limb unit
     - 4
     - none
   * - exchange unit
     - 5
     - none
   * - key-expansion unit
     - 6
     - none
   * - memory unit
     - 7
     - every row read

Pipelines
---------

Cycle ``G`` is the cycle of the grant. The arbiter's decision and the request
fields are registered at the end of ``G``. Every switch of both networks has
its own setting register, which is loaded in the cycle before its stage from
the map of that cycle.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Read
     - Write
   * - ``G``
     - arbitration
     - arbitration, write fields of every client registered, settings of the
       first write stages picked by the grant from those of every client and
       registered
   * - ``G + 1``
     - row and read valid registered once per group of banks, map registered
     - lanes of the granted writes merged, network stages ``LOG_L - 1`` down
       to ``LOG_L / 2``
   * - ``G + 2``
     - address and read enable registered per tile group, RAM read enable
     - network stages ``LOG_L / 2 - 1`` down to 0
   * - ``G + 3``
     - RAM output, forwarding, registered
     - address, data and write enable registered per tile group, RAM write
       enable
   * - ``G + 4``
     - network stages 0 to ``LOG_L / 2 - 1``
     -
   * - ``G + 5``
     - network stages ``LOG_L / 2`` to ``LOG_L - 1``
     -
   * - ``G + 6``
     - ``m_rd_rsp_valid`` and data
     -

No register drives more than one group of 32 lanes, banks or tile groups,
and every register copy is a ``dbf_copy_reg`` instance, whose ``keep``
attribute stops synthesis from merging the copies back into one register.

The read row and valid reach the RAMs through two register levels. In cycle
``G + 1`` each group of banks has its own copy of the granted row and of a
read valid. A group holds as many banks as have 32 tile groups between them,
so there are 64 copies of 4 banks each at full size and one copy for all 16
banks at the reduced size. In cycle ``G + 2`` every tile group of a bank has
its own address and read enable register (see "Bank tiles"). The group row
copies hold their value between reads.

A write grant is registered before it reaches a lane. The write row, mode,
mask and data of every client are registered at the end of every cycle,
whether or not the client is granted, so that the lanes see in ``G + 1`` the
fields that were sampled at the grant. The grant, the request valid and the
mode of every client are copied once per group of 32 lanes, and the row of
every client once per group. Each lane merges the granted writes from the
copies of its own group in front of the first network half. The merge adds
no cycle, and ``DBF_SPM_RD_LATENCY`` stays at 6.

The settings of the first write half are computed in cycle ``G`` for every
client from its own request, in parallel with arbitration, and a row write
gets those of the identity map (all zero). The write grant then picks the
settings of the granted client with an AND-OR. Only an affine write is
granted alone, so at most one client contributes settings other than zero,
and with no affine write granted the identity remains. The picked settings
are registered at the end of ``G``. The map of the second half is picked in
the same way, registered once per stage and group of 32 switches, and each
copy sets only its own switches in the next cycle. The read pipeline keeps
its map in the same kind of copies for its two halves, held between reads.

Bank tiles
----------

A bank is split into tile groups of ``DBF_SPM_TILE_GROUP_DEPTH`` (4,096)
words, or one tile group where the bank is shallower. Each tile group is its
own ``dbf_ram_1r1w``, named ``g_tile[t].u_ram`` inside the bank, and holds
rows ``4096 t`` to ``4096 t + 4095``. With ``DBF_RAM_MACROS`` the RAM wrapper
builds a tile group from 32 register-file macros of 128 rows, so a full-size
bank has 8 tile groups and 256 macros, and a reduced-size bank has one tile
group of two macros.

.. list-table::
   :header-rows: 1

   * - Register, per tile group
     - Loaded from
     - Cycle
   * - read enable
     - the read valid and the tile-group bits of the group row copy
     - ``G + 2``
   * - read address
     - the row bits of the group row copy below the tile-group bits
     - ``G + 2``
   * - write enable
     - the lane's mask bit at the write network output and the tile-group
       bits of the bank's write row
     - ``G + 3``
   * - write address and data
     - the bank's write row and the lane's word at the write network output
     - ``G + 3``
   * - sleep
     - ``bank_asleep`` of the bank
     - one cycle after ``bank_asleep``

Each of these registers drives the ports of its own 32 macros and the
forwarding compare of its tile group. Only the tile group that the row
selects is enabled, so a read or write spends the power of one tile group.
The RAM sleep pins follow ``bank_asleep`` one cycle later. A bank is awake
for the three cycles after a grant that claims it, and its RAM ports are
enabled two and three cycles after the grant, so the late pin never meets
an enabled port, and a wake still reaches the pins 4 cycles before the
first access.

In the cycle after a read the tile group that was read gates its RAM output
onto an OR tree over the tile groups of the bank, selected by a one-hot
register per tile group that is loaded with the read enables and held
between reads. The select register has one copy per eight data bits
(``u_tile_select``), so each copy reaches the OR gates of eight bits only.
The read latency is unchanged.

A testbench reaches row ``r`` of bank ``b`` as word ``r mod 4096`` of the
model array ``g_bank[b].u_bank.g_tile[r / 4096].u_ram.mem``, with tile group
0 only at the reduced size.

Forwarding
----------

Row writes are merged into one lane vector before the write network, which
then runs as the identity map, so the write network serves every write of the
cycle. A write reaches its bank one cycle after a read of the same grant
cycle, and a read granted in the cycle after the write meets it at the bank in
the same cycle. The RAM returns the old word in that case, so each tile group
compares its read and write address and the written word is forwarded in
place of the RAM output. The outcome is:

* a read granted in the same cycle as a write returns the old word;
* a read granted in any later cycle returns the new word;
* writes to one word take effect in grant order, and writes granted in one
  cycle never share a bank.

Butterfly network
-----------------

Each network has ``LOG_L`` stages. Stage ``s`` pairs the lanes ``p`` and
``p + 2^s`` for every ``p`` with bit ``s`` clear, and exchanges their words
when

``swap_s(p) = bit s of (k (p mod 2^s) + c)``.

The setting depends only on ``k``, ``c`` and ``p mod 2^s``, so stage ``s`` has
``2^s`` distinct settings, each the top bit of a small sum, and no routing
algorithm is needed. The write network applies the stages from ``s = LOG_L -
1`` down to 0, and the read network applies the same settings from ``s = 0``
up to ``LOG_L - 1``.

Conflict freedom of the affine maps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let ``L = 2^n`` and ``f(x) = (k x + c) mod L`` with odd ``k``. The claim is
that the write network moves data lane ``x`` to position ``f(x)`` for every
``x``, and that no switch is ever asked to send both of its words to the same
output.

Before the stage for bit ``s`` (taken in the order ``n - 1`` down to 0), the
word of data lane ``x`` sits at the position whose bits above ``s`` are those
of ``f(x)`` and whose bits ``s`` and below are those of ``x``. This holds
before the first stage, where nothing has moved. Take a switch of stage
``s`` with lower position ``p``. Its lower word comes from a lane ``x`` with
``x mod 2^(s+1) = p mod 2^(s+1)``, and bit ``s`` of ``x`` is clear. Because
``(k x + c) mod 2^(s+1)`` depends only on ``x mod 2^(s+1)``, bit ``s`` of
``f(x)`` equals bit ``s`` of ``k (p mod 2^s) + c``, which is ``swap_s(p)``.
The switch therefore puts the word at the position whose bit ``s`` is that of
``f(x)``. The upper word comes from a lane ``x'`` with ``x' = x + 2^s`` modulo
``2^(s+1)``, so ``f(x') = f(x) + k 2^s`` modulo ``2^(s+1)``. As ``k`` is odd,
``k 2^s`` is ``2^s`` modulo ``2^(s+1)``, and bit ``s`` of ``f(x')`` is the
complement of bit ``s`` of ``f(x)``. The two words want different outputs, and
the one setting sends each where it must go. The invariant then holds for the
next stage, and after the stage for bit 0 every word sits at ``f(x)``.

Every stage exchanges pairs, so it is its own inverse, and running the same
stages in the opposite order realizes ``f^-1``. The read network thus moves
the word of bank ``f(b)`` to output lane ``b``.

Within one request each bank is touched at most once, because ``k`` is a unit
modulo ``2^n`` and ``f`` is a bijection of the lanes. Between requests, the
arbiter grants only requests with disjoint bank sets in each direction, and
each bank has its own read port and write port. The other access patterns of
the cluster reduce to these two modes, as the interface specification shows
for the NTT passes and the automorphisms.

Timing
------

``make synth-unit-full SYN_UNIT=dbf_spm_p0`` synthesizes the full-size
scratchpad module by module from the cluster split and times each module at
the slow corner against the 2.5 ns clock, with the buffer trees of nets over
16 loads and without placement (doc/synthesis.rst). The bank is timed in its
own run with its eight tile groups, whose RAM wrappers hold the
register-file macros, and ``dbf_spm`` is then timed with the extracted
models of the banks and of the sleep controller. The subtree has 3,378,978
leaf cells and meets the clock with no negative slack. The last column
gives the same run before ``bank_ready`` was registered and the first write
settings were picked by the grant.

.. list-table::
   :header-rows: 1

   * - Run
     - Worst slack
     - Worst path
     - Before
   * - ``dbf_spm_sleep``
     - 1,979.4 ps
     - a bank's sleep state to its idle counter
     - 2,081.7 ps
   * - ``dbf_spm_bank``
     - 2,038.4 ps
     - a tile group's read address through the forwarding compare to the
       forwarded word
     - 2,037.4 ps
   * - ``dbf_spm``
     - 985.7 ps
     - ``bank_ready`` of a bank through the write arbiter and the pick of
       the grant to a setting of the first write stage
     - 45.4 ps

The grant settles 1,266 ps after the clock on the worst path, and the pick
and the setting copy add 232 ps. Before the change the same path began at a
group copy of a write mode, ran through the lane merge and the next sleep
state of a bank to ``bank_ready``, and ended with the map select and the
setting sums after the grant.

``make synth-spm_stages`` times the same netlists again and gives the worst
path into each stage of the two pipelines. Its last lines time the request
ports of the scratchpad, as if each came from a client register with no
delay of its own, because the block runs above do not time ports.

.. list-table::
   :header-rows: 1

   * - Stage
     - Worst slack
     - Start of the worst path
     - Before
   * - read arbitration, to the group copies of the read row
     - 1,527.3 ps
     - an age register of the read arbiter
     - 1,256.3 ps
   * - write arbitration, to the grant copies
     - 1,171.8 ps
     - ``bank_ready``
     - 795.0 ps
   * - first write settings and write map
     - 985.7 ps
     - ``bank_ready``
     - 45.4 ps
   * - sleep controller inputs
     - 1,721.8 ps
     - a group copy of a write mode, through the lane merge
     - 1,793.1 ps
   * - write merge and first write half
     - 1,845.7 ps
     - a group copy of the write grant
     - 1,843.1 ps
   * - second write half, into the banks
     - 2,035.2 ps
     - a switch setting of the second write half
     - 2,035.2 ps
   * - read row and valid, into the banks
     - 2,246.7 ps
     - a group copy of the read valid
     - 2,246.7 ps
   * - bank read data, to its register
     - 1,874.6 ps
     - the read data of a bank
     - 1,874.5 ps
   * - first read half
     - 2,131.2 ps
     - a switch setting of the first read half
     - 2,131.2 ps
   * - second read half
     - 2,131.2 ps
     - a switch setting of the second read half
     - 2,131.2 ps
   * - request ports to the grant copies
     - 1,258.3 ps
     - the write mode port of a client
     - not timed
   * - request ports to the first write settings
     - 1,072.2 ps
     - the write mode port of a client
     - not timed

The port line into the read arbitration had not finished when these
figures were recorded.

``make synth-spm`` counts the loads of the module's nets with its RAM
wrappers, networks, arbiters and sleep controller as black boxes
(doc/synthesis.rst). With the tile groups it gave 569,819 cells, of which
237,790 were flip-flops. The largest register net was then the read select
of a tile group with 129 loads, because synthesis builds the OR tree of a
bank from four AO222 gates per data bit, and no other net had more. The
select now has one copy per eight data bits, and ``make synth-spm`` has not
been run since. The buffering step of ``make synth-unit-full
SYN_UNIT=dbf_spm_p0`` counts the register loads of each module before it
builds the trees. There the largest register net of the bank has 64 loads
(``forward_hit_reg``), so no copy of the read select has more, and the
largest of ``dbf_spm`` has 64 (a group copy of a write mode).

Light sleep
-----------

Each bank has an idle counter and a sleep state. A bank is claimed in a cycle
when a granted request claims it. With ``sleep_enable`` set, a bank enters
light sleep after ``DBF_SLEEP_IDLE_CYCLES`` (1,024) consecutive cycles in
which it is not claimed, every ``s_wake`` bit is low and ``sleep_enable`` is
high. A bank last claimed in cycle ``t`` shows ``bank_asleep`` from cycle
``t + 1025``, and a cycle with ``sleep_enable`` low counts as a claim.

A sleeping bank starts to wake in a cycle in which an ``s_wake`` bit is
high, a pending request claims it, or ``sleep_enable`` is low. A wake
started in cycle ``t`` clears ``bank_asleep`` in cycle ``t + 1``, and the bank
may be granted from cycle ``t + DBF_WAKE_CYCLES`` (``t + 4``). A request that
meets a sleeping bank is therefore granted 4 cycles after it is first
presented, and a wake raised 4 or more cycles ahead hides the wake time. A
wake to awake banks restarts their idle count. Sleep changes timing only.
The RAM keeps its contents, and no RAM port is enabled while its bank
sleeps.

The sleep controller takes every input from a register loaded in the cycle
before: ``sleep_enable``, the OR of the ``s_wake`` bits, the read claim and
the pending reads once per group of 32 banks, and the write claim and the
pending writes of each bank from the lane merge. Each bank keeps its state
one cycle behind and drives ``bank_asleep`` from its next state, so the
timing above holds as stated.

``bank_ready``, which both arbiters read, is a register per bank, loaded
from the next state with the ready value of the following cycle. The
arbiters therefore see no logic of the sleep controller. Because the
register is loaded before the grants of its cycle are known, it takes every
bank at its last idle cycle as going to sleep. Such a bank is not ready in
the next cycle even when the last idle cycle claims or wakes it. The claim
or wake still reaches the next state in that cycle, so the bank stays awake
for the access (design-review finding DR-30) and is ready again one cycle
later. A request presented in that cycle is granted one cycle later than it
would be otherwise.

In the cluster, client ``c`` raises ``s_wake[c]`` while either of two
signals that the command processor keeps for its unit is set. These are the
signals that also drive the unit clock enables.

.. list-table::
   :header-rows: 1

   * - Signal
     - Set while
     - Requests it covers
   * - ``unit_lookahead``
     - an instruction for the unit waits at the head of its window queue,
       from at least three cycles before issue
     - the first requests of an instruction
   * - ``unit_busy``
     - an instruction of the unit is between its selection for issue and the
       done report that the command processor takes
     - every later request, however long the unit waits between requests

The two signals overlap at issue, so the banks are held awake from at least
three cycles before an instruction is issued until its done report. This
covers the long waits inside an instruction. A SEND waits up to XCH_TIMEOUT
cycles for its clear-to-send before its first read, a RECV writes only when
data packets from the neighbour arrive, and a LOAD or a STORE depends on the
latency and back-pressure of the memory behind it.

Reset
-----

``rst`` clears the arbiters' ages, the pipeline valid and write-enable bits,
the forwarding flags and every bank's sleep state and idle counter, so every
bank is awake after reset and the last cycle with ``rst`` high counts as a
claim. No request is granted while ``rst`` is high, and a request
presented in the first cycle after it can be granted in that cycle. Let cycle
``R`` be the first with ``rst`` high. Reads granted in cycles ``R - 5`` to
``R - 1`` get no response, and writes granted in cycles ``R - 3`` to ``R - 1``
are dropped. The RAM enables are held low while ``rst`` is high, so registers
that have not yet been reset cannot write a bank. The contents still count as
undefined after a reset, as the interface specification states. The datapath
registers, the tile-group addresses and the read select are not reset.

Verification
------------

The unit testbench keeps its own memory model, which applies each granted
write and computes each granted read directly from the lane map, taking reads
before the writes of the same cycle. Every response is compared with it at
exactly 6 cycles after its grant, and at the end every word of every bank is
compared through the ``mem`` arrays of its tile groups. At a reset the model takes
back the writes granted in the three cycles before it, and every bank is
compared with it in the same way. In random traffic the testbench also
recomputes each cycle's grants from the arbitration rules above and compares
them with ``ready``. Every register starts from a random value.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Content
   * - ``spm``
     - reduced size
     - every odd ``k`` and every ``c`` for affine reads and writes with whole and random masks;
       a write followed by a read of the same row 0 to 3 cycles later, in both modes;
       grant order by rank, disjoint masks granted together, an affine write alone, boosted reads first;
       a rank-7 request under constant rank-0 traffic, for reads and writes;
       sleep after 1,024 idle cycles, requests meeting sleeping banks, a masked write that wakes only its banks,
       a wake pulse, sleep disabled;
       a read and then a masked write granted in the last idle cycle of their banks, with those banks
       awake for the next cycles, the other banks asleep and the written words read back;
       a read presented in the cycle after the first of these, granted exactly one cycle later;
       a rank-0 and a rank-7 read presented as a reset ends, with rank 0 granted first and rank 7 after
       exactly 64 cycles of waiting under rank-0 traffic;
       a reset with sleep enabled, with every bank awake for the next 1,024 cycles and masked writes in
       the first two cycles granted without a wake;
       20,000 cycles of random traffic from all eight clients with the grant check,
       5,000 cycles of saturating traffic with the grant check,
       10,000 cycles of light traffic with sleep and wake pulses;
       a reset under random traffic with requests held through it, and a read and a write presented in
       the first cycle after it, followed by 5,000 random cycles
   * - ``spm_full``
     - full size
     - the same sequence, with all 32,768 affine maps and 4,000, 1,000, 2,000 and 1,000 random cycles

The mutant that sets every bit of the aged-grant default in
``dbf_spm_wr_arb`` cannot change a grant, because the loop after the default
assigns every bit before reading it. ``make eqy-spm-row4`` proves it equal to
the real arbiter with eqy at the reduced size.

The mutant that sets every bit of the idle count's reset value in
``dbf_spm_sleep`` cannot change an output either. The reset copy of
``sleep_enable`` holds the enable low in the first cycle after a reset, which
counts as a claim and clears the count before it is compared. ``make
sby-spm-row7`` proves the mutated controller equal to the real one, both
behind that copy, with abc pdr at 2 banks and 16 idle cycles.

The checker ``dbf_spm_sva`` is bound into every ``dbf_spm``, in the unit
testbench and in the top-level testbench, and asserts:

* a grant only to a valid request, at most one read grant per cycle, and no
  grant in reset;
* no two writes granted in one cycle claim the same bank, and no grant claims
  a bank that is asleep or waking;
* a read response exactly 6 cycles after each read grant and at no other time;
* a request stays valid with unchanged fields until its grant, an affine
  request has odd ``k``, and a row request has ``k`` and ``c`` zero;
* no request waits more than ``64 + 8 + DBF_WAKE_CYCLES`` cycles;
* no bank sleeps while ``sleep_enable`` is low, or within three cycles after
  a grant that claims it;
* every group copy of the read row and valid equals the grant of the cycle
  before.

The checker ``dbf_spm_bank_sva`` is bound into every bank and asserts:

* no RAM port is enabled in reset, while the bank sleeps or while the sleep
  pin of any of its tile groups is high;
* the read and write enables of the tile groups are the decode of the bank's
  valid and row of the cycle before, at most one per port;
* the address of an enabled tile group equals the low bits of that row.

The checker ``dbf_copy_reg_sva`` of the library, compiled into both unit
builds, asserts for every register copy of the scratchpad that it equals its
source of the cycle before.

The cover points record a forwarded word, granted affine reads and writes, a
granted boosted read, all eight writes granted in one cycle, and reads,
writes and wake pulses that meet a sleeping bank.
