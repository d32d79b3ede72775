Dibbler-FHE cluster verification plan
=====================================

The top-level testbench joins two cluster instances (``dbf_cluster``) and
surrounds them with behavioral models of everything outside the cluster. A
host model per cluster programs the registers, writes the command rings and
reads the completion ring. Expected values come from the transaction-level
reference model, called through DPI-C, and never from the design. Each test
is a make target that builds one simulator per size and runs it with a fixed
seed, random initial state (``--x-initial unique``, ``--x-assign unique``,
``+verilator+rand+reset+2``) and every bound checker enabled.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Component
     - Behaviour
   * - memory model
     - One memory behind all four AXI4 masters of both clusters. Read data
       leaves 200 cycles after the address at the earliest and write
       responses 200 cycles after the last beat. Every channel has random
       back-pressure. Responses of different IDs return out of order and read
       beats of different IDs interleave, while each ID stays in order. SLVERR
       and DECERR are injected by address range. A write changes memory when
       its response is sent and a read samples memory when its beat is sent,
       so a missing memory-order rule in the design shows as wrong data.
   * - host model
     - Programs the registers over AXI4-Lite, builds four command rings and
       the completion ring in memory, rings doorbells, polls or takes the
       interrupt, reads completion records by their PHASE bit, advances
       CPL_HEAD and restarts halted rings with RING_RESUME.
   * - exchange ring
     - Cluster 0 sends to cluster 1 and cluster 1 back to cluster 0. The link
       from cluster 1 to cluster 0 stands for clusters 2 and 3. It absorbs
       packets addressed to them and injects packets from them, with random
       back-pressure on both links.
   * - power controller
     - Drives ``qreqn`` per cluster and models the power switch, which
       follows ``pwr_down_req`` on ``pwr_down_ack`` after 24 cycles. From the
       rise of ``pwr_down_req`` until ``pwr_down_ack`` has fallen again it
       forces every net from ``u_core`` to ``u_aon`` to new random values in
       each cycle. While ``pwr_iso_req`` is high it counts the cycles in which
       a clamp output differs from its clamp value, the held ring positions
       differ from those of the first isolated cycle, or an output of either
       memory master changes or offers a request. In the first cycle after
       isolation ends it checks the retained ring positions and that every
       other compute-domain output is at its reset value.
   * - scratchpad backdoor
     - A module bound into ``dbf_spm`` reads each row a test compares from
       the tile group of its bank that holds it
       (``g_bank[b].u_bank.g_tile[t].u_ram.mem``).
   * - clock-gate probe
     - A module bound into every ``dbf_clock_gate`` records, under the gate's
       instance path below the cluster (``u_aon.u_cluster_gate`` or
       ``u_core.g_unit_gate[u].u_gate`` for unit number ``u``), the cycles in which
       its ``enable`` input is high while a test asks for it.
   * - route probe
     - A module bound into ``dbf_stream_switch`` counts the cycles in which a
       producer or consumer route queue is full.
   * - sleep probe
     - A module bound into ``dbf_spm`` watches ``bank_asleep``, the wake pulses
       and the request and grant bits. It records the idle cycles before each
       bank falls asleep, every request presented while a bank it claims is
       asleep or still waking and the cycles that request waits for its grant,
       and the wake pulses that find sleeping banks.
   * - issue monitor
     - A module bound into ``dbf_cp`` notes, from the issue and done ports of
       the array and the power-of-two unit, when the first BCONV or MATMUL is
       taken, when the last one reports, and how many power-of-two
       instructions have been taken and reported.

Checking by replay
~~~~~~~~~~~~~~~~~~

Instructions of different rings interleave freely and an error cancels only
the younger instructions of its ring that had not issued, so the testbench
does not predict the record stream. At the end of each phase of a test the
host waits until every ring has drained or halted and the window is empty,
then checks the records it collected:

* Each record matches, by ring and INDEX, one instruction written to that ring
  and not yet answered, with equal TAG and OPCODE, so none is lost or
  repeated. A halted ring has a record for every instruction before HEAD.
* Sorted by SEQ, the records of each ring follow ring order, because
  instructions of one ring enter the window in ring order. Records
  themselves arrive in completion order.
* SEQ values are unique and dense.
* CANCELLED appears only after an older failure of the same ring.
* Sorted by SEQ and without the CANCELLED records, the instructions are run
  on the reference model one at a time. Every status must equal the model's.
  A chained producer is held by the model and its status is compared with the
  consumer's call.
* The scratchpad rows the test names and the memory image of the cluster's
  own address region are compared with the model wherever the model holds a
  defined value.

The two clusters use disjoint memory regions, each with its own model.
The UNITS register must read the units whose file lists ``rtl/dbf_cluster.f``
includes, which the make flow passes to the testbench as ``DBF_TB_UNITS``.

Bound checkers
--------------

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound to
     - Properties
   * - ``dbf_axi4_sva``
     - both masters of every cluster
     - valid held until ready and payload stable while stalled, size 6,
       INCR and cache 4'b0011, at most 16 beats, no 4 KiB crossing, WLAST on
       the last beat of each burst as set by AWLEN, at most 32 reads and 16
       writes outstanding on the transfer IDs (below 32 and 16), at most 17
       read beats and four writes outstanding on the IDs above them on master
       0 and none on master 1, no response without a request, no valid while
       in reset
   * - ``dbf_axil_sva``
     - the register port
     - request and response hold rules, OKAY on every response, no response
       without a request, no ready or response while in reset
   * - ``dbf_axis_sva``
     - both exchange ports
     - hold rule, TID and TDEST constant within a packet, no ready (input)
       or valid (output) while in reset
   * - ``dbf_qchannel_sva``
     - the Q-channel and power-switch ports
     - AMBA Q-channel handshake order, accept and deny exclusive, isolation
       then retention then power-off and the reverse, no AXI activity while
       the accept is held
   * - ``dbf_invariants_sva``
     - the issue and done ports of ``dbf_cp``
     - two instructions with a RAW, WAR or WAW conflict on a buffer are never
       issued and unfinished at once (the spans of ROWLOAD, BCONV and MATMUL
       follow their K and M, and a power-of-two instruction at beta 0 touches
       no buffer), both halves of a chained pair are taken
       in the same cycle, a MODLOAD runs alone, no slot is issued twice, every
       report matches an issued slot, and each unit reports in issue order.
       The memory unit is held to the weaker rule of the contract: its loads
       report in issue order, its stores too, and a transfer never reports
       ahead of an older one whose memory range overlaps its own
   * - ``dbf_residue_sva``
     - ``dbf_ewu``, ``dbf_ntt`` and ``dbf_aut``
     - every word written to the scratchpad or streamed to a chained consumer
       lies in ``[0, q)`` of the instruction's modulus. The rows of a chained
       producer are counted against it until all have been taken, because its
       done report may come while its last rows wait in its output skid buffer
   * - ``dbf_spm_sva``
     - ``dbf_spm``
     - the scratchpad's own checks, listed in the scratchpad document,
       including zero ``k`` and ``c`` on every row request of every client
   * - ``dbf_cluster_sva``
     - ``dbf_cluster``
     - every scratchpad request of a client made while the client's wake bit
       is up, and the cover points of completion status, full window, full
       completion ring and resets in traffic
   * - ``dbf_reset_tree_sva``
     - ``dbf_cluster_aon``
     - every reset copy at every edge: the cluster copies equal the
       synchronizer output, every compute-domain copy equals ``rst`` or the
       soft or power-up reset register, and every retained copy ``rst`` or
       the soft reset or power-up clear register
   * - ``dbf_aut_sva``
     - ``dbf_aut``
     - the unit's own checks, listed in the automorphism unit document
   * - ``dbf_p2u_sva``
     - ``dbf_p2u``
     - the unit's own checks, listed in the power-of-two limb unit document,
       including every result word below its prime or below ``2^beta``
   * - ``dbf_mem_sva`` and the checkers bound with it
     - ``dbf_mem`` and its modules, both port shims
     - the unit's own checks, listed in the memory unit document, including
       the start of each burst after every older overlapping transfer and the
       status of a load behind a failed store
   * - ``dbf_cp_sva``, ``dbf_cp_queue_sva``, ``dbf_cp_issue_sva`` and
       ``dbf_cp_window_sva``
     - ``dbf_cp``, its unit queues, issue stage and window
     - the fetch, completion and issue hold rules, one report taken a cycle,
       chain routes between present units, the window count, nothing offered
       in reset, the queue order, and the issue-stage and window rules of the
       ``cp_issue`` and ``cp_window`` proofs with the three wait bounds
   * - ``dbf_ntt_sva`` and ``dbf_ntt_queue_sva``
     - ``dbf_ntt`` and its queues
     - every result below ``q``, the hold rules, no issue or modulus entry
       taken while the tables are built, no queue overflow, beats of a pass in
       order, every tag leaving the pipe in order, and the lane and bank copies
   * - ``dbf_ewu_sva``
     - ``dbf_ewu``
     - every result below ``q``, the hold rules, read data only for a granted
       read, held multiplier inputs while idle, room in the result queue, no
       row written while a read of it by the same instruction waits
       (``a_write_after_read``) and no chained row left once every
       instruction is reported (``a_chain_empty``)
   * - ``dbf_pmr_sva``
     - ``dbf_pmr``
     - the register port and the Q-channel and power-switch rules listed in
       the power manager document, including the Q-channel through a cluster
       reset and across its last edge, and the compute-domain reset copy of
       the clock-gate block against the reset registers

The two halves of a chained pair are the producer (``chain_out``) and the
consumer (``chain_in``) taken in the same cycle, and they are not checked
against each other. A half taken alone is an error, and it is then paired
with the next opposite half so that later checks stay meaningful.
Memory order is not part of this checker, because a load may issue once the
older store has received its last response, before the store reports. It is
checked by data instead: the memory model applies a write only when its
response is sent, so a load that overtakes an overlapping store reads old
data and differs from the model. The 72-bit
accumulator bound is checked inside the array by its own checker, not at
the top level.

The reset checks allow one cycle after ``rst`` rises for registered outputs
to clear, because every output is registered and the synchronizer asserts at
once.

The bind statement of a unit checker sits at the end of the checker's own
file, so a unit testbench and the top-level testbench bind it with the same
parameters and connections. ``dv/top/dbf_tb_unit_binds.sv`` keeps only the
checkers and monitors that the top level alone uses.

Unit testbench files
--------------------

The unit testbenches of the array, element-wise, automorphism,
power-of-two, key-expansion and exchange units share the files below, which
``dv/unit/common/tb_unit.f`` lists in compile order. The Montgomery and
Barrett multiplier tests use the package alone.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/unit/common/tb_unit_pkg.sv``
     - package ``tb_unit_pkg``: the check function and its counts, the
       modulus table fill (the four corner moduli, then odd numbers or primes
       from three ranges in turn), ``-q^-1 mod 2^32``, ``2^64 mod q`` and the
       Barrett constant, and for the multiplier tests the corner operands,
       the random moduli and the expected pipeline that advances on enabled
       edges only
   * - ``dv/unit/common/tb_unit_if.sv``
     - interface ``tb_unit_if`` with the client ports of a unit (issue, done,
       scratchpad reads and writes, chained rows in and out, modulus table
       lookup), with a modport for the driver, the chained rows and the
       scratchpad
   * - ``dv/unit/common/tb_unit_spm.sv``
     - module ``tb_unit_spm``, the scratchpad: one word per lane and row,
       reads through the affine lane map returned ``DBF_SPM_RD_LATENCY``
       cycles after their grant and dropped by a reset on the way, writes
       through the same map with the lane mask, and read and write grants
       drawn each cycle at a set percentage
   * - ``dv/unit/common/tb_unit_driver.sv``
     - module ``tb_unit_driver``, the command processor's side of the issue
       and done ports: slots numbered 0 to 63 in issue order, an offer held
       until it is taken and withdrawn by reset, ``m_done_ready`` drawn each
       cycle at a set percentage, and every done report checked in issue
       order against its slot and, where the test gives one, its status
   * - ``dv/unit/common/tb_unit_chain.sv``
     - module ``tb_unit_chain``, both ends of the chained rows: input rows
       offered at a set percentage, output rows taken at a set percentage and
       compared in order with their last flag, and the chain-hold phase
       (``hold_last``), which refuses the last row of one chained
       instruction for a set number of cycles and checks that the row stays
       offered, that no done report is taken before it leaves and that the
       expected number of rows left
   * - ``dv/unit/common/tb_unit_ports.svh``
     - macros that connect the issue and done ports, the scratchpad client
       ports, the chained rows and the Montgomery modulus lookup of a unit by
       name to a ``tb_unit_if``

The scratchpad model, the driver and the chained rows have no blocks of
their own. Each test calls their edge tasks on every rising edge from a block
of the test, because Verilator runs the blocks of an instantiated module
after those of the test, and the random draws would then take other values
of the seeded sequence and change the traffic of every seed. The model reads a row at its grant and
holds the last granted row on its data output while no response is valid.

The element-wise and power-of-two testbenches call ``hold_last`` with the
unit's clock stopped whenever the driver has nothing in flight, as the
cluster's gate stops it. With the power-of-two writer changed in a copy to finish a chained
instruction when its last row is offered rather than taken,
``test-p2u_reduced`` reported ``chained instruction reported while its last
row was held`` from this phase.

A test that must offer an instruction in the first cycle after a reset sets
the driver's ``hold_offer`` while it makes the offer during the reset. The
test keeps its own list of instructions in flight for the checks that only
it can make (rows written, chained rows, the destination compared at the
report) and clears the lists of the driver and the chained rows when it
applies a reset.

The exchange testbench joins two units, each behind a ``tb_unit_if`` whose
reset is that side's compute reset, with a driver on each. It keeps its own
scratchpad model, which returns X for a row never written and counts the
writes of every row, and it offers each instruction from a task that waits
until the offer is taken. Its offers stand through a compute reset of their
side.

Tests
-----

Reduced-size tests run with 16 lanes and a bank depth of 256 words (log2 N
from 5 to 8). Full-size tests run with 256 lanes (log2 N from 13 to 16).
Unless stated, each test runs on both clusters at once with the same
program and different data.

.. list-table::
   :header-rows: 1

   * - Target
     - Size
     - What it checks
   * - ``top_registers``
     - reduced
     - reset value of every register, CONFIG against the build, field masks of
       the base registers, clamping of the size registers, a RING_SIZE write
       clearing TAIL, partial byte strobes, an unlisted offset, the
       IRQ_ENABLE mask and W1C, and configuration frozen while fetching
   * - ``top_smoke``
     - full
     - MODLOAD, two LOADs, two NTTs, MUL, INTT and STORE at 2^16 through the
       rings, with completion records and the interrupt on both clusters
   * - ``top_smoke_reduced``
     - reduced
     - the same program at the largest reduced size
   * - ``top_ewise``
     - reduced
     - ADD, SUB, MUL, MAC, SMUL, RESCALE and KSIP with and without ACC at every
       size, on random moduli and data, spread over four rings
   * - ``top_ntt``
     - reduced
     - NTT and INTT at every size over three moduli, in place and out of
       place
   * - ``top_chain``
     - reduced
     - NTT into MUL (CSEL 0) and INTT into ADD (CSEL 1), SMUL into INTT in
       place, MAC into NTT, a producer that ends a fetch burst of 16, a
       producer written before its consumer, and an illegal pair (CHAIN and
       CHAIN_PARTNER) followed by RING_RESUME
   * - ``top_chain_backlog``
     - reduced
     - 12 NTT-into-MUL pairs of 2^6 behind a KSIP of 2^8, then 12
       SMUL-into-INTT pairs behind an NTT of 2^8, all in one ring each,
       checked against the model; a route queue must have been full at some
       point, and ``dbf_chain_route_sva`` asserts that no route is sent to a
       full queue
   * - ``top_random1`` to ``top_random3``
     - reduced
     - 300 random instructions on seeds 11 to 13 over four rings, mixing
       LOAD, STORE, NTT, INTT and the element-wise operations at every size
       with two moduli, and memory back-pressure at 50 to 60%
   * - ``top_decode_errors``
     - reduced
     - ILLEGAL_OPCODE, ILLEGAL_FIELD (reserved bits, misaligned LOAD and
       MODLOAD, an even modulus, SMUL immediate equal to q), BUFFER_RANGE,
       LOGN_RANGE above and below, MOD_NOT_LOADED for MOD and for RESCALE's
       AUX, MOD_ROOT at one size beyond the modulus, OVERLAP of KSIP
       destinations and of AUTO in place, ILLEGAL_FIELD for AUTO with an even
       ``k``, BETA_RANGE, the array and exchange opcodes, and two illegal pairs (NTT into NTT, unequal sizes) that must
       end as CHAIN and CHAIN_PARTNER; each halts its ring with the code and
       index in RING_STATUS and raises IRQ_STATUS.ERROR, and the ring resumes
       after it
   * - ``top_axi_errors``
     - reduced
     - SLVERR on the last burst of a LOAD with a younger independent
       instruction that issues and a younger reader that is cancelled, the
       other rings going on, POISONED on a reader in another ring, RING_RESUME
       at the failed LOAD, DECERR on a STORE, and an SLVERR on a ring fetch
       giving one FETCH_ERROR record
   * - ``top_corner_moduli``
     - full
     - NTT and INTT at 2^16 with 786,433 and 1,179,649, 65,537 accepted at 2^15
       and rejected with MOD_ROOT at 2^16
   * - ``top_memory_order``
     - reduced
     - STORE then an overlapping LOAD in the same ring and in other rings,
       then a STORE over the same range, with 400-cycle write responses
   * - ``top_mem_failed_store``
     - reduced
     - a STORE on ring 0 meets SLVERR in its last beat, with 1,500-cycle write
       responses. A younger LOAD on ring 1 overlaps the STORE's range but not
       the error beat. It must read no memory (no read burst in its range at
       the ports), be reported by the memory unit after the STORE, finish with
       AXI_SLVERR, poison its buffer and halt ring 1, and its NTT is
       cancelled. A LOAD on ring 2 goes on, and a STORE on ring 3 that reads
       the poisoned buffer fails with POISONED. The model is told that the
       LOAD waited
   * - ``top_mem_overtake``
     - reduced
     - a STORE with 2,000-cycle write responses, then a LOAD that overlaps
       nothing and a LOAD of the STORE's range on two other rings. On the
       memory unit's done port the first LOAD must be reported before the
       STORE and the second after it, and the second LOAD's first read burst
       must follow the STORE's last write response. Both buffers and the
       memory image are checked. Records are not checked for order, because
       finished instructions leave the window in any order
   * - ``top_mem_load_overtakes``, ``top_mem_load_overtakes_full``
     - reduced, full
     - a STORE of the smallest limb with write responses 2,000 cycles late
       (1,500 at the full size), and right behind it on the same ring a LOAD
       of the smallest limb from another range with a read latency of 10
       cycles. The LOAD's completion record must be written, at master 0,
       before the STORE's first write response, and the LOAD must be reported
       by the memory unit before the STORE. The loaded buffer and the memory
       image are checked against the model
   * - ``top_mem_poisoned_load``, ``top_mem_poisoned_load_full``
     - reduced, full
     - a STORE of the smallest limb on ring 0 whose write response for its
       first 64 bytes is SLVERR (reads of that range answer OKAY), with
       write responses 1,500 cycles late (1,000 at the full size), a LOAD of
       the same range on ring 1 and a SMUL of the LOAD's buffer on ring 2.
       The LOAD must send no read burst, be reported after the STORE and
       finish with AXI_SLVERR, and the SMUL must fail with POISONED. Every
       status is also checked against the model, which is told that the
       LOAD waited
   * - ``top_mem_failed_store_queued``, ``top_mem_failed_store_queued_full``
     - reduced, full
     - seven LOADs of the smallest limb on ring 0 from ranges whose reads are
       answered 3,000 cycles late (7,000 at the full size), then a STORE of
       the smallest limb whose write responses come 800 cycles late (2,400 at
       the full size) and whose response for its first 64 bytes is SLVERR. The
       eight fill the memory unit's table. Once the STORE's first write burst
       is at the port, a LOAD of the STORE's range enters from ring 1 and
       waits in front of the memory unit, an independent NTT on ring 3 serves
       as a marker, and a SMUL of the LOAD's buffer follows on ring 2. The SEQ
       fields must show the LOAD entering after the STORE and before the
       marker, and the marker's record must be written before the STORE's
       last write response, so the LOAD entered the window before the STORE
       left it. The LOAD must send no read burst in its range and finish with
       AXI_SLVERR, and the SMUL must fail with POISONED. The same case is run
       again with a LOAD2D of the range (two rows 1,024 bytes apart at the
       reduced size, the limb's rows at the full size). Between the two, a
       LOAD of the first STORE's range that enters after that STORE's record
       was collected must read memory and finish OK. Every status and buffer
       is checked against the model, which is told that the waiting loads
       entered in time
   * - ``top_mem_late_entry``, ``top_mem_late_entry_full``
     - reduced, full
     - a STORE2D of one row on ring 0 whose write response for its first 64
       bytes is SLVERR, and right behind it a STORE2D of one row to a range
       that nothing else uses. The younger STORE2D's write is answered at
       once, so it has finished when the failed one reports, every other
       burst is answered 10 cycles late, and the slave holds no handshake
       back. Once the first STORE2D's write
       burst is at the port, a LOAD of the smallest limb over its range enters
       from ring 1, and a STORE2D of the LOAD's first row follows on ring 2.
       Each round takes new ranges and answers the failed write one cycle
       later than the round before, from 10 cycles after its last W beat at
       the reduced size and from 0 at the full size, until the LOAD has
       entered no later than the failed report in ten rounds (80 rounds at
       most). The command processor's monitor, which logs every memory-unit
       report, also logs each preview, and gives each round's window entry
       (the cycle before the LOAD's preview) and the cycle in which the failed
       report was taken. A LOAD that entered no later than the report
       must send no read burst, finish with AXI_SLVERR and poison its buffer,
       so the STORE2D of its row fails with POISONED. A later LOAD must read
       memory and finish OK. The younger STORE2D must finish OK and its row
       must be in memory. The model is told in each round whether the LOAD
       entered in time, and every status, the loaded buffer and the stored
       rows are checked against it. The sweep is run again with a LOAD2D of
       one row. The test prints how many rounds fell on each side of the
       report and fails when either side has none, or when no LOAD entered
       in the five cycles up to the report
   * - ``top_mem_reset_drain``
     - reduced
     - SOFT_RESET while at least two read bursts of four LOADs are
       outstanding, with a doorbell written during the reset and taken when
       it ends, then clean loads and a store. Then a Q-channel request with
       at least two read bursts outstanding, which must be accepted with no
       burst left, the drained LOADs checked, and after power-down a doorbell
       written while the domain comes back, whose LOAD is checked
   * - ``top_ksip_poison``
     - reduced
     - at 2^5 and 2^8, eight clean limbs, then a LOAD into one limb from an
       address that answers DECERR, which halts the ring and is resumed past.
       A KSIP with ACC whose DST0, then DST1, is that limb must fail with
       POISONED, alone and fed by a chained NTT (which ends with
       CHAIN_PARTNER), leave its other destination unchanged and the limb
       poisoned, and a later STORE of the limb fails with POISONED. A KSIP
       with ACC clear over the poisoned DST0 runs and clears the poison
   * - ``top_full_rings``
     - reduced
     - a completion ring of 16 records left unread holds finished work in the
       window, CPL_TAIL stops one short of CPL_HEAD, the window fills to its
       depth and never exceeds it, and every record arrives once the host
       reads
   * - ``top_reset``
     - reduced
     - ``rst`` on cluster 0 alone in the middle of loads, transforms and
       stores, a register read in the first cycle after the reset, then clean
       traffic checked against a reset model; cluster 1 runs ``top_ntt``
       meanwhile
   * - ``top_soft_reset``
     - reduced
     - SOFT_RESET on cluster 0 in mid-traffic, STATUS.COMPUTE_RESET and
       CTRL.SOFT_RESET read as 1 during it, a doorbell written during it held
       until it ends, then clean traffic; cluster 1 runs ``top_ewise``
   * - ``top_qchannel``
     - reduced
     - a request made while loads are in flight, accept with an empty window,
       power-down and PM_STATUS off, power-up, retained scratchpad and modulus
       table used without reload, deny when Q_TIMEOUT is too short, and deny
       with Q_ENABLE clear
   * - ``top_qchannel_reset``
     - reduced
     - on both clusters, ``rst`` with ``qreqn`` held low, first while a request
       drains with reads in flight and then after an accept with the domain
       off. The testbench switch is reset with the cluster, so both resets
       end with power on. ``qacceptn`` must stay low until the domain is off
       again, PM_STATUS must read off, and after ``qreqn`` rises an NTT and
       its loads are checked against a reset model
   * - ``top_exchange``
     - reduced
     - packets from cluster 2 to cluster 3 pass both clusters unchanged and in
       order, also while cluster 0 is in SOFT_RESET and while it is quiesced
   * - ``top_ntt_throughput``
     - full
     - stated target, see below
   * - ``top_size_change``
     - full
     - stated target, see below
   * - ``top_outstanding``
     - full
     - four LOADs and four STOREs of 2^16 limbs with no back-pressure, and the
       peak number of outstanding transfer bursts per master, counted over
       the transfer IDs, so that ring traffic on master 0 is not counted
   * - ``top_outstanding_reduced``
     - reduced
     - 64 LOADs and 64 STOREs of the smallest limbs with no back-pressure,
       checked against the model, with the peak outstanding bursts per master
       printed but not checked, because the target is set for the full size
   * - ``top_keyexp``
     - reduced
     - KEYEXP with moduli 65,537, 2^31 - 1, 2^30 + 3 and a random prime, keys,
       digits and limbs of zero, all ones and random, at the smallest and largest
       size; the first eight words of row 1 (the second row of pair 0) of one
       limb against Python's
       ``hashlib.shake_128``, computed by ``dv/top/keyexp_shake.py`` before the
       simulator starts, for both the design and the model; KEYEXP chained into
       KSIP (CSEL 1) with the other key half loaded from memory, ACC clear then
       set, at both sizes with memory back-pressure at 50 to 60%
   * - ``top_auto``
     - reduced
     - AUTO with k of 1, 3, 5, 2N - 1 and three random odd values, in both forms,
       at the smallest and largest size, spread over four rings; even k and k of
       2N rejected with ILLEGAL_FIELD, a destination equal to or partly over the
       source rejected with OVERLAP; NTT of AUTO form 0 compared word for word
       with AUTO form 1 of the NTT at both sizes
   * - ``top_xch_transfer``
     - reduced
     - SEND and RECV between the two clusters at every size in both directions,
       two transfers in flight, with random ring back-pressure; a
       redistribution in which each cluster sends two of four limbs to the
       other at once, followed on each cluster by ROWLOAD and a BCONV of the
       four limbs onto two moduli; the cases of the exchange protocol model: a RECV that
       times out, a SEND that takes its stale clear-to-send and whose rows the
       retried RECV ignores, and a later SEND that completes the retry; a retry
       whose clear-to-send replaces the stale one, and a second SEND of the same
       tag that waits for a new receive; a newer clear-to-send of another tag
       replacing the kept one, so that a SEND of the old tag times out; a RECV
       timing out with XCH_TIMEOUT, its destination poisoned and a reader
       failing with POISONED until the buffer is reloaded; a SEND timing out; a
       limb of another size failing the RECV with XCH_PROTOCOL; SOFT_RESET of
       the receiver after three rows of a transfer, the cut SEND still ending
       OK and the reissued RECV taking only the rows of a new SEND; SOFT_RESET
       of the sender after three rows, the RECV timing out, and a second reset
       of the sender after a clear-to-send has reached it, the kept
       clear-to-send serving the SEND issued after the reset; a doorbell held
       through each reset and taken in its first cycle; a SEND from cluster 0
       to itself with its RECV behind it in the same ring, the received limb
       checked against the model, and the same SEND alone ending with
       XCH_TIMEOUT; packets from cluster 2 to cluster 3 passing both clusters
       unchanged and in order throughout
   * - ``top_xch_transfer_late_reset``
     - reduced
     - the same cases with the receiver's reset moved after the sender's resets
       and the clean transfers
   * - ``top_gate_share_reduced``
     - reduced
     - the gate-share figure below at the reduced size
   * - ``top_gate_share``
     - full
     - stated target, see below
   * - ``top_qchannel_drain``
     - reduced
     - a request made while loads are in flight, accepted only once no burst
       is outstanding and every record is written; isolation, retention and
       power-off raised one cycle apart after the accept, and dropped in the
       reverse order after ``pwr_down_ack`` falls on power-up; ring HEADs,
       a halted ring's RING_STATUS, a poisoned buffer and scratchpad rows kept
       through power-down, with the poisoned buffer failing its reader and the
       retained rows and modulus table serving NTT and MUL without a reload; a
       drain that outlasts Q_TIMEOUT denied with PM_STATUS reading denied, and
       the work finishing after the request is withdrawn; while the cluster is
       off, the domain's outputs driven with random values and none of them
       reaching the clamps, the register file or the memory ports, twelve ring
       beats forwarded through cluster 0 unchanged, and a doorbell that raises
       ``qactive`` and fetches nothing until power-up, after which its NTT
       runs
   * - ``top_power_retain``
     - reduced
     - two power-downs in which the testbench switch gives random values to
       the modulus table's load sequence, the twiddle-table builder outside
       its retained entry, the row register leaves, the window's leave stage
       and the fetch and pair stages, with their write strobes set (Known
       issues, "Compute-domain state at power-up in simulation"); at least
       one power-down meets a twiddle-table build that the closed NTT clock
       gate has frozen, and the NTT unit completes it from its retained entry
       after the power-up; after each power-up the ring
       positions and halt status are unchanged, NTT or INTT with the three
       retained moduli and MATMUL from the retained row registers match the
       model, a transform with a modulus never loaded fails with
       MOD_NOT_LOADED, a poisoned limb fails its reader, and the records of a
       16-entry completion ring that wraps keep their order and SEQ
   * - ``top_power_size``
     - reduced
     - four FENCEs on ring 0, then RING_SIZE and CPL_SIZE of ring 0 written
       once while the cluster is off and once during the power-up reset; HEAD,
       TAIL, CPL_HEAD and CPL_TAIL read 0 after the write and after the wake,
       ``qactive`` stays low, and the next records are written from slot 0
       with phase 1
   * - ``top_bank_sleep``
     - reduced
     - every bank asleep after 1,300 idle cycles, each one after 1,024 to 1,026
       cycles without a claim; MUL, NTT, a LOAD, and AUTO with P2LIFT after
       sleep, checked against the model, with no request presented while a
       bank it claims is asleep or still waking and at least one wake started
       ahead of use; a SEND whose clear-to-send arrives 1,300 cycles after
       issue, with its reads finding every bank awake; no bank asleep with
       CTRL.SLEEP_ENABLE clear
   * - ``top_array``
     - reduced
     - weights staged by LOAD2D and two ROWLOADs at different AUX offsets,
       then BCONV at K = 1, 7, 8, 12 and 15 with SPLIT clear and set, each with
       more outputs than the array has rows (or half rows when split), at the
       largest size at which its limbs fit; MATMUL at K = 64 and at the largest
       K whose rows fit (248 at the reduced size, standing for 256 and 4,608)
       in both modes, each once with LOGN 0 and once with LOGN in the range,
       which MATMUL ignores; signed weights up to the declared Bmax, including
       -2^31, and data up to Amax
   * - ``top_array_errors``
     - reduced
     - a MATMUL at the largest K that fits, run with ``K Amax Bmax`` one step
       below 2^71 and rejected with OVERFLOW_BOUND at it, with LOGN 0 and in
       the range; K_RANGE for BCONV K
       of 0 and 16, MATMUL K of 63 and weights beyond the row register file;
       MATMUL K of 4,609 (BUFFER_RANGE at this size, because range checks come
       first); OVERLAP of BCONV and MATMUL results with their sources;
       ILLEGAL_FIELD for M of 0, moduli past the table and ROWLOAD counts and
       offsets; MOD_NOT_LOADED and LOGN_RANGE; an SLVERR load whose buffer
       then makes BCONV, ROWLOAD and MATMUL fail with POISONED; and a BCONV
       after the load is repeated
   * - ``top_array_errors_full``
     - full
     - the same at the full size, where the bound is met at K = 4,608 and K of
       4,609 fails with K_RANGE
   * - ``top_array_order``
     - reduced
     - a BCONV of an NTT result over an older ADD result, then a MUL over its
       source, an SMUL and an INTT of its outputs; a MATMUL over rows written by
       SUBs, read by an INTT and overwritten by an NTT; a ROWLOAD of a MUL
       result overwritten by a SUB before the next BCONV; once in one ring and
       once spread over three rings
   * - ``top_p2u``
     - reduced
     - P2LIFT and P2RECOVER at beta 0, 1, 30 and 31 and at log2 N of 5 and 8,
       the recovery of the lifted limbs and of random residues, beta 0 leaving
       loaded destinations unchanged; products of two power-of-two limbs
       through lift, NTT, MUL, INTT and recovery on one to three scratch
       primes; BETA_RANGE at beta 32, ILLEGAL_FIELD and MOD_NOT_LOADED for the
       scratch moduli; P2LIFT into NTT and INTT or NTT into P2RECOVER while
       loads and stores run at 30 to 40% memory readiness; pairs at beta 0 and
       on two scratch primes failing as CHAIN and CHAIN_PARTNER; SOFT_RESET
       while 16 lifts run, a doorbell held to the end of the reset, and lifts
       after it; P2LIFT with SRC0 at DST0 and at its last limb and P2RECOVER
       with DST0 at SRC0, at beta 15 (log2 N of 5) and 31 (log2 N of 8), then
       the recovery of the first lift over its own first limb
   * - ``top_p2u_in_place``
     - full (long)
     - the in-place cases of ``top_p2u`` at log2 N of 13, beta 15 and 31 (two
       and three scratch primes between 2^30 and 2^31), where a limb of 32
       rows is longer than the lane pipeline; written and not yet run
   * - ``top_p2u_overlap``, ``top_p2u_overlap_full``
     - reduced, full
     - P2LIFT and P2RECOVER at beta 31 (three scratch primes between 2^30 and
       2^31) on a limb of two buffers (log2 N of 6 and 14). P2LIFT with DST0
       one buffer above and one below SRC0, and P2RECOVER with DST0 one
       buffer above and one below SRC0, must fail with OVERLAP, halt their
       ring and leave every buffer they name unchanged, and the ring is
       resumed after each. P2LIFT with SRC0 on destination limb 0, 1 and 2 and
       just above the destination, and P2RECOVER with DST0 on source limb 0, 1
       and 2 and just above the sources, must be accepted. Their destinations
       are stored and checked with the memory image against the model
   * - ``top_random_chains1``, ``top_random_chains2``
     - reduced
     - 200 random steps on seeds 51 and 52 over four rings and three moduli
       at every size, each step a LOAD, a STORE, a transform, an element-wise
       operation or a chained pair of one of the five kinds (NTT or INTT into
       an element-wise consumer, including RESCALE fed on SRC1; element-wise
       into NTT or INTT; KEYEXP into an element-wise consumer; P2LIFT into
       NTT; NTT or INTT into P2RECOVER, both at beta 1 to the largest that
       keeps one scratch prime), with memory back-pressure at 50 to 60%.
       About 3% of the steps are LOADs of an image whose last line answers
       SLVERR and 2% are STOREs to a region that answers DECERR. Every 20 steps
       the rings drain, each halted ring is resumed after its failed
       instruction (after both halves of a failed pair) until none is halted,
       poisoned limbs are reloaded, and every limb and the memory image are
       compared with the model. The test fails if no error was injected, and
       it prints the number of pairs of each kind
   * - ``top_chain_contention``
     - reduced
     - at the largest and smallest size, three rounds of six chained pairs
       out of place (NTT into MUL, INTT into ADD on SRC1, SMUL into NTT, MAC
       into INTT, INTT into KSIP on SRC2, SUB into INTT) on one ring and six
       in place (``x = MUL(NTT(x), y)``, ``x = INTT(SUB(x, y))``,
       ``x = INTT(SMUL(x))``, ``x = ADD(y, INTT(x))``, KSIP with ACC writing
       the limb streamed from NTT, ``x = NTT(MAC(y, z, x))``) on another,
       while a third ring loads four limbs and a fourth stores four others
       with the memory always ready, all 16 limbs and the memory image checked
   * - ``top_keyswitch``
     - reduced
     - the key-switch inner product of four limbs over three digits at the
       largest size and five digits at the smallest. Per limb and digit a
       LOAD brings the digit and one key half, KEYEXP (key 0x4b53, the digit
       and limb as its index) is chained into KSIP on SRC2 for even limbs and
       SRC1 for odd ones, ACC is clear for the first digit only, and the
       digit and key buffers alternate so that the next LOADs overlap the
       current KSIP. Two limbs run at once on two rings with memory
       back-pressure at 35 to 45%, and both accumulators are checked and
       stored
   * - ``top_rescale``
     - reduced
     - a two-polynomial ciphertext in evaluation form rescaled by its last
       modulus, 5 limbs at the largest size and 8 at the smallest: INTT of
       the last limb, then per remaining limb INTT chained into RESCALE and a
       separate NTT for the first polynomial, and a separate INTT and RESCALE
       chained into NTT for the second, all in place with IMM the inverse of
       the dropped modulus; every limb is checked, then the rescaled limbs
       are stored under memory back-pressure at 50 to 60% and the memory
       image is checked
   * - ``top_chain_rescale``
     - reduced
     - RESCALE chained into NTT, and into INTT, with ``q`` of 14,889,473 and
       a dropped modulus above ``1.5 x 2^30``, then the same with the two
       moduli swapped, three pairs of each at the largest and smallest size,
       every result limb checked
   * - ``top_chain_inplace_ksip``
     - reduced
     - four rounds of ``x = INTT(x)`` chained into KSIP with ACC on SRC2, with
       SRC0, SRC1, SRC2 and DST0 all ``x`` and DST1 another limb, behind zero
       to three older transforms of a third limb that hold the NTT so that
       the element-wise unit starts first; all three limbs are checked
   * - ``top_ksip_busy``
     - reduced
     - KSIP with SRC2 equal to DST0, ACC clear and set, at the largest and
       smallest size, issued just behind a split MATMUL (K = 74, M = 12) and
       behind three transforms of other limbs, both of which rank ahead of
       the element-wise unit at the read port; DST1 is stored, and every
       limb, the product rows and the memory image are checked
   * - ``top_chain_gated``
     - reduced
     - 120 chained pairs at random sizes over two rings, two moduli and a few
       shared limbs, with the unit clock gates enabled and memory
       back-pressure at 50 to 60%, posted in rounds. A round has one to
       three lead pairs (P2LIFT into NTT, NTT or INTT into P2RECOVER, KEYEXP
       into SMUL, ADD into NTT or INTT), the last of them an ADD into a
       transform at the largest size. A P2LIFT into NTT (beta 1 to 10) on
       limbs of the other modulus follows, then one to three KEYEXP into
       SMUL or ADD into a transform pairs. The next round is posted once the
       records of the P2LIFT pair have been read, and a pair that has no
       record within 40,000 cycles fails the test. A FENCE on each ring ends
       it. The window must drain and every limb is checked. The power-of-two
       clock gate must close between pairs, at least once while the
       element-wise gate is open, and the test prints both counts
   * - ``top_matmul_util``, ``top_matmul_util_reduced``
     - full, reduced
     - stated target, see below
   * - ``top_bconv_util``, ``top_bconv_util_reduced``
     - full, reduced
     - stated target, see below
   * - ``top_kxu_rate``, ``top_kxu_rate_long``, ``top_kxu_rate_reduced``
     - full, reduced
     - stated target, see below

Memory unit tests
~~~~~~~~~~~~~~~~~

The memory unit's testbench (``dv/unit/mem``) has one simulator per size,
and each test below runs it with its own ``+test`` argument. The default
suite (``mem_full``, ``mem_reduced``) is described in the memory unit
document. The testbench takes done reports in any order the contract allows
and stops at any other: loads report in issue order, stores too, and no
transfer reports ahead of an older one whose memory range overlaps its own.
A load taken on the issue port no later than the report of an older
overlapping store that failed must finish with that store's status.
For these tests the slave model can give an error response to one beat
rather than to a whole burst, and it counts, per master, the bursts returned
ahead of an older one, the beats that switch to another open burst and the
most bursts open at once.

.. list-table::
   :header-rows: 1

   * - Target
     - Size
     - What it checks
   * - ``mem_interleave_reduced``, ``mem_interleave_full``
     - reduced, full
     - read data returned beat by beat from any open burst and out of
       order, with 40% scratchpad write grants so that the unit lowers
       ``rready``, and SLVERR on one beat. At the full size one LOAD of
       2^16 words, at the reduced size a LOAD2D of 128 one-beat bursts beside
       three LOADs of one 16-beat burst each. The instruction with the error
       beat must finish with AXI_SLVERR and the others with OK, and every
       word of every destination row is checked, except the 16 words of the
       error beat. Each master must reach 32 read bursts outstanding and
       return bursts out of order, and beats must switch between open bursts.
       At the full size it then measures the stated target below
   * - ``mem_order_reduced``, ``mem_order_full``
     - reduced, full
     - a STORE of the largest limb with 4% scratchpad read grants and a
       LOAD that overlaps nothing, which must send its first read burst
       before the STORE reports and report first. A slow STORE followed by a
       LOAD of part of its range, a LOAD that overlaps nothing and a second
       STORE. Both LOADs must send no read burst before the STORE's last
       write response. A STORE whose last beat gets SLVERR, and then DECERR,
       followed by a LOAD of its first part and a LOAD elsewhere. The first
       LOAD must send no read burst and report the STORE's status, and the
       second must finish OK with its data. Eight STOREs, the first with
       SLVERR on its first beat, and a LOAD of the first one's range that
       waits for a free entry while the done port takes about one report in
       ten cycles. The LOAD entered the window before the failed report and
       must report AXI_SLVERR with no read burst. Then the store-load and
       load-store pairs of the default suite, twice
   * - ``failed_store_queued_reduced``, ``failed_store_queued_full``
     - reduced, full
     - seven LOADs of one limb with read data 3,000 (reduced) or 4,000 (full)
       cycles late and a STORE of one limb with write responses 800 or 600
       cycles late fill the memory unit's table, with SLVERR on the STORE's
       first 64 bytes. A LOAD, a LOAD2D and a MODLOAD of the STORE's range
       enter once its first write burst is on the bus. The LOAD must be taken
       after the STORE's report, and all three must report AXI_SLVERR with no
       read burst and no modulus written. A LOAD of the same range that
       enters after the report must read memory and finish OK
   * - ``failed_store_window_reduced``, ``failed_store_window_full``
     - reduced, full
     - a STORE2D of one row that fails with SLVERR or DECERR, and a LOAD,
       LOAD2D or MODLOAD of its range whose window entry moves one cycle a
       round, from 9 or 11 cycles before the store's report to 6 or 8 after
       it, 324 rounds in all. Nothing, a younger STORE2D or a younger LOAD2D
       reports right behind the failed store. The report time is set by
       holding it at the done port, or by holding the write response at the
       slave with the load offered at once or only after the report. A load
       that entered no later than the report must finish with the store's
       status, start no read and write neither its buffer nor the modulus
       table. A later one must read memory and finish OK with its data
       checked, and the younger instruction must finish OK with its own data.
       Every kind of load must be seen on both sides of the report, at every
       entry from 8 cycles before it to 2 after (from 1 before where the load
       is offered at once, because a load taken before the store finishes
       holds the report until the intake is empty)
   * - ``mem_interleave_rate_full``
     - full
     - a LOAD of 2^16 words at a read latency of 40 cycles with every channel
       always ready, first with bursts returned whole, then with each beat
       taken from a burst other than that of the previous beat whenever
       another is due. At least 90% of the beats on each master must follow
       a beat of another open burst, and both loads are checked word by word
   * - ``mem_drain_reduced``, ``mem_drain_full``
     - reduced, full
     - three loads and a STORE with ring traffic (at the reduced size the
       first load is a LOAD2D of 64 one-beat bursts), until each master has at
       least eight read bursts outstanding and a burst is part returned (two
       on each master at the full size, so burst-buffer slots are held).
       First no new work is given, every transfer must finish within 100,000
       cycles with the unit and both shims idle, and every word is checked,
       then the compute domain is reset for 16 cycles as at the end of
       quiescence. Second the compute domain is reset at once for 16 cycles.
       Each time a LOAD is issued in the first cycle after the reset and
       checked, no row of an interrupted load may change after the reset,
       the interrupted store may leave only old or new words, and new loads
       and stores follow
   * - ``mem_report_order``
     - none
     - a simulator of its own that holds ``dbf_invariants_sva`` alone and
       feeds it issues of LOAD, STORE, LOAD2D and STORE2D to the memory unit
       and their done reports in 14 orders. Nine break the ordering rules of
       the cluster interface: an overlapping load or store reported ahead of
       its older transfer (by the byte ranges of the memory unit document,
       so also a load between the rows of a STORE2D), loads or stores out of
       order among themselves, and a load reported ahead of an overlapping
       STORE that waits behind a free one. Five keep them: adjacent ranges,
       transfers elsewhere and an overlapping pair in order. Each case names
       the report on which the order rule must fire, and the test fails if
       the rule's flag rises on another report or stays low on that one, or
       if any other rule of the checker fires. Verilator's error limit is
       raised so that the run goes on after each expected firing
   * - ``mem_ring_reduced``, ``mem_ring_full``
     - reduced, full
     - a STORE that holds 16 write bursts on master 0 (a STORE2D of 128
       one-beat rows at the reduced size) with write responses 2,000 to
       4,000 cycles late, and six completion records posted once it does. At
       least four records must be sent while the 16 transfer writes are
       outstanding, and exactly four completion writes may be outstanding at
       once. Then a LOAD that holds 32 read bursts there, with a read latency
       of 4,000 cycles, and three fetches of 8 beats, of which at least two
       must be sent while the 32 transfer reads are outstanding. Both
       transfers and every record and fetched beat are checked, and the
       transfers must reach exactly 32 reads and 16 writes on each master

On a copy of ``dbf_invariants_sva`` in which a load and a store never
overlap, ``mem_report_order`` fails the six cases that depend on an overlap
of the two, and on a copy that holds every memory-unit report to issue order
it fails the four allowed cases that finish out of issue order.

Stated targets
--------------

Each target is printed as a ``FIGURE`` line and also checked.

.. list-table::
   :header-rows: 1

   * - Target
     - Test
     - Measurement
   * - NTT throughput at least 95% of one 2^16 limb per 512 cycles
     - ``top_ntt_throughput``
     - 32 back-to-back limbs, NTT and INTT alternating over three moduli,
       timed from the first issue to the last report on the NTT unit's ports
   * - at most 16 cycles lost per size change
     - ``top_size_change``
     - 32 limbs alternating 2^13 and 2^16 against the same limbs sorted by
       size, the difference divided by the 30 extra changes
   * - 32 reads and 16 writes outstanding per master
     - ``top_outstanding``
     - peak outstanding bursts on the transfer IDs seen by the memory model
       on each master
   * - read data of different IDs interleaved beat by beat without loss of
       rate, taken as at most 1.10 times the time with bursts returned whole
     - ``mem_interleave_full``
     - a LOAD of 2^16 words with every channel always ready, once with each
       beat drawn from any open burst and once with bursts returned whole,
       timed from the issue to the done report
   * - the same, taken as at most 1.05 times the time with bursts returned
       whole at a read latency of 40 cycles
     - ``mem_interleave_rate_full``
     - as above, with each beat taken from a burst other than that of the
       previous beat whenever another is due
   * - array, automorphism, key-expansion and power-of-two units clock-enabled
       on under 1% of cycles during an NTT-only stream
     - ``top_gate_share``
     - the ``enable`` inputs of the gates of the array, automorphism,
       key-expansion and power-of-two units over 32 limbs of 2^16, NTT and INTT alternating over
       three moduli, from the doorbell to the last report of the NTT unit
   * - MAC utilization at least 85% on a 128 x 256 by 256 x 65,536 product
     - ``top_matmul_util`` (8 column blocks), ``util-matmul-full`` (all 256)
     - weights loaded once by ROWLOAD, then per block of 256 columns one LOAD
       of the block's 256 x 256 words, one MATMUL (K = 256, M = 128) and one
       STORE of its 128 result rows, over ``S = 4`` buffer sets in one ring.
       The LOAD of block ``b + S - 1`` is posted after the MATMUL of block
       ``b`` and ahead of its STORE.
   * - MAC utilization at least 70% on base conversion from 12 to 24 limbs at
       2^16 in split mode
     - ``top_bconv_util``
     - inputs and weights loaded first, then four BCONVs (K = 12, M = 24,
       SPLIT) of the same inputs into four sets of outputs
   * - key expansion at least 32 words per cycle for every loaded modulus
     - ``top_kxu_rate`` (2 KEYEXPs per modulus), ``top_kxu_rate_long`` (8)
     - one stream of back-to-back KEYEXPs at 2^16 into the scratchpad for each
       of ``q`` = 65,537 and ``2^31 - 1`` (the smallest and largest that
       MODLOAD accepts), ``2^30 + 3`` and 1,908,874,355 (the lowest kept
       fraction, 8/9), every limb checked against the model

MAC utilization is the useful multiply-accumulates (``M K L`` for a MATMUL,
``M K N`` for a BCONV) divided by ``ARRAY_ROWS ARRAY_COLS`` times the cycle
span. The span runs from the cycle in which the array takes the first BCONV
or MATMUL of the stream to the cycle in which it reports the last one, both
seen on the command processor's issue and done ports. The ROWLOAD of the
weights comes before the span. The reduced-size runs use the same shapes
scaled to the build (a 32 x 64 by 64 x 128 product on 2 buffer sets, and two
conversions from 12 to 24 limbs at 2^6, the largest size at which 36 limbs
fit). They print their figure labelled as reduced and do not check it,
because the targets are set for the full size and split mode runs at half
rate where one scratchpad row cannot feed both row groups.

The key-expansion rate is the words written (``N`` per KEYEXP) divided by the
cycle span from the cycle in which the key-expansion unit takes the first
KEYEXP of a stream to the cycle in which it reports the last one, both seen
on the command processor's issue and done ports. The span includes the seed
read and pipeline latency of the first KEYEXP, so a short stream reads low.
``top_kxu_rate_reduced`` runs the same streams at 2^8 and prints its figures
labelled as reduced without checking them.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
   * - 32 reads and 16 writes outstanding on a master
     - ``dbf_axi4_sva`` (``c_reads_full``, ``c_writes_full``)
   * - write data ahead of its address, stalled address
     - ``dbf_axi4_sva`` (``c_w_before_aw``, ``c_aw_stall``)
   * - stalled register write, register read
     - ``dbf_axil_sva`` (``c_write_stall``, ``c_read``)
   * - multi-beat exchange packet, stalled beat
     - ``dbf_axis_sva`` (``c_multi_beat``, ``c_stall``)
   * - Q-channel accept, deny and power-off
     - ``dbf_qchannel_sva`` (``c_accept``, ``c_deny``, ``c_power_off``)
   * - chained pair issued, two instructions in flight
     - ``dbf_invariants_sva`` (``c_pair``, ``c_overlap``)
   * - two chained pairs in flight at once, a unit reporting an error while
       other instructions are in flight
     - ``dbf_invariants_sva`` (``c_pairs_back_to_back``,
       ``c_error_beside_work``)
   * - every status code of the status table that this build can produce,
       seen in a completion record
     - ``dbf_cluster_sva`` (``c_status_ok`` to ``c_status_fetch_error``,
       all but UNIT_ABSENT, which needs a build without a unit);
       ``top_decode_errors``, ``top_axi_errors``, ``top_chain``
   * - a full window, a full completion ring holding finished work
     - ``dbf_cluster_sva`` (``c_window_full``, ``c_completion_ring_full``),
       ``top_full_rings``
   * - the cluster reset and the compute-domain reset each raised while work
       is in the window, and a register access waiting in the first cycle
       after each ends
     - ``dbf_cluster_sva`` (``c_reset_in_traffic``,
       ``c_soft_reset_in_traffic``, ``c_access_after_reset``,
       ``c_access_after_soft_reset``), ``top_reset``, ``top_soft_reset``
   * - every element-wise opcode and both transforms at every size
     - ``top_ewise``, ``top_ntt``
   * - every source of an element-wise instruction on each of its own
       destinations, with scratchpad read grants withheld for up to 40 cycles
     - ``ewu_alias``, ``dbf_ewu_sva`` (``a_write_after_read``)
   * - AUTO in both forms with k of 1 and 2N - 1, KEYEXP at both ends of the
       modulus range, KEYEXP chained into KSIP
     - ``top_auto``, ``top_keyexp``
   * - XCH_TIMEOUT on a SEND and on a RECV, a stale clear-to-send, a transfer
       cut by a compute-domain reset
     - ``top_xch_transfer``
   * - a first row and a clear-to-send at the last cycle that is taken and
       the first that times out, for XCH_TIMEOUT from 0 to 65,539
     - ``xch_reduced``, ``xch_full``
   * - a SEND to the cluster itself beside its RECV, and alone
     - ``xch_reduced``, ``xch_full``, ``top_xch_transfer``
   * - bank sleep entered, a request meeting a sleeping bank, a wake pulse
       ahead of use
     - sleep probe, ``top_bank_sleep``, ``dbf_spm_sva``
       (``c_read_meets_sleep``, ``c_write_meets_sleep``, ``c_wake_asleep``)
   * - a read served by write forwarding, a granted affine read and write,
       an aged read, every write client granted in one cycle
     - ``dbf_spm_bank_sva`` (``c_forward_hit``), ``dbf_spm_sva``
       (``c_read_mode``, ``c_write_mode``, ``c_read_boost``,
       ``c_all_writes_granted``), ``spm``
   * - a waiting scratchpad request of the memory unit kept on each port
       while the turn belongs to the other engine
     - ``dbf_mem_sva`` (``c_write_held_over_turn``, ``c_read_held_over_turn``),
       ``mem_reduced``
   * - an NTT row read held and one granted while the pipe stalls
     - ``dbf_ntt_sva`` (``c_read_held_in_stall``, ``c_read_granted_in_stall``),
       ``ntt``
   * - both exchange engines busy at once, a clear-to-send between data rows
     - ``dbf_xch_sva`` (``c_both_engines``, ``c_cts_between_rows``)
   * - BCONV at K of 1 and 15, MATMUL at K of 64 and the largest K that fits,
       each in both modes and with more outputs than row groups
     - ``top_array``
   * - K_RANGE, OVERFLOW_BOUND, OVERLAP and POISONED on the array opcodes
     - ``top_array_errors``
   * - an array instruction held by each of RAW, WAR and WAW against the NTT
       and element-wise units
     - ``top_array_order``, ``dbf_invariants_sva``
   * - beta of 0, 1, 30 and 31, one and three scratch primes, both power-of-two
       chain paths, BETA_RANGE and CHAIN at beta 0
     - ``top_p2u``
   * - power-of-two destinations over a source limb on two and three scratch
       primes, at both sizes
     - ``top_p2u``, ``p2u_reduced``, ``p2u_full``
   * - the five kinds of chain path mixed with SLVERR on loads, DECERR on
       stores and POISONED readers
     - ``top_random_chains1``, ``top_random_chains2``
   * - in-place and out-of-place pairs in both directions beside loads and
       stores, KEYEXP chained into KSIP on SRC1 and SRC2 with ACC, RESCALE
       as consumer and as producer
     - ``top_chain_contention``, ``top_keyswitch``, ``top_rescale``
   * - a chained RESCALE whose two moduli differ widely in size, and an
       in-place INTT chained into KSIP on SRC2 while the NTT is busy
     - ``top_chain_rescale``, ``top_chain_inplace_ksip``
   * - KSIP with SRC2 equal to DST0 while a client ranked ahead holds the
       read port
     - ``top_ksip_busy``, ``ewu_busy_read``, ``ewu_full``
   * - a chained producer whose unit clock gates between pairs, and no
       chained row left in a unit that has reported every instruction
     - ``top_chain_gated``, ``dbf_ewu_sva``, ``dbf_p2u_sva``,
       ``dbf_kxu_sva``, ``dbf_ntt_sva``

Coverage
--------

Code and cover-point coverage come from the same simulators and runs as the
tests. ``make test COVERAGE=1`` builds every reduced-size simulator of the
test target with Verilator line and user coverage (``--coverage-line
--coverage-user``, no toggle coverage) and runs the tests as usual. The
full-size simulators stay plain, because their instrumented builds were the
longest of the test stage. ``dv/coverage/testbench.vlt`` turns coverage off
in the testbench files under ``dv/top`` and ``dv/unit``, whose lines are not
counted, and leaves it on in the bound checkers, whose cover points are.
Each run of a simulator writes its own data file into ``build/coverage``,
named after the test and the time of the run. A run that fails stops without
writing one, so only passing runs count, and the test target empties the
folder before it starts. A change of ``COVERAGE`` between
two invocations rebuilds every simulator that it affects.

``make coverage`` then merges the data files with ``verilator_coverage
--write`` into ``merged.dat``, writes the annotated sources of every file that
has a missed point into ``annotated`` (``--annotate-min 1``), and checks the
merged data with ``scripts/coverage.py``, which also writes ``report.txt``
with the figures, every cover point and every missed code point. The target
fails unless each of the following holds:

* line coverage of the files under ``rtl/`` is at least 90% after exclusions;
* branch coverage of the same files is at least 90% after exclusions;
* every labelled ``cover property`` in ``dv/checkers`` appears in the data
  and was hit at least once, and no cover property there is unlabelled;
* no excluded point was hit, and every exclusion matches at least one point.

What is counted
~~~~~~~~~~~~~~~

Verilator 5.052 places the points as follows, and ``verilator_coverage``
reports the two kinds separately, which the script does too.

.. list-table::
   :header-rows: 1

   * - Kind
     - Points
   * - line
     - one per statement block (the body of an ``always`` or ``initial``
       block, of each branch and of each loop) and one per ``case`` item,
       ``default`` included
   * - branch
     - the two arms of every ``if``, with an implied ``else`` where the
       source has none, and the two arms of every conditional operator,
       also in continuous assignments
   * - user
     - one per ``cover property``, counted in every cycle its expression
       holds

Continuous assignments without a conditional operator carry no point, and
neither does code inside a generate branch that no instrumented build
elaborates. The figures therefore say nothing about a generate branch that
only the full size takes. A point is identified by its file, line, column,
kind and comment, and the counts of all instances and all runs are summed,
so a line of the lane module counts once however many lanes the build has. A
point is covered when its sum is at least one.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one region a line, written as
``file:first-last`` (or ``file:line``, or the file alone) and followed by the
reason. Every line and branch point in the region is left out of the figures.
Only code that no legal stimulus can reach is excluded, such as a defensive
default that legal operation never selects or a function that runs only
during elaboration. Code that a test could reach is covered by a test
instead, and a branch that only the full size takes is covered by the
instrumented full-size unit tests.

The file excludes five functions that are called only to compute the
localparams of generate loops (the Keccak rho and pi tables and the
bit-reversal helpers of the NTT input, layer and output stages), which
therefore never run in simulation, and three defensive defaults of ``case``
statements that legal operation never selects. The default arm of the
operand select in ``dbf_ewu_lane`` is not excluded, because it runs in the
first cycles after power-up, while a lane's registered copy of the select
still holds its power-up value.

Results
~~~~~~~

The table gives the figures of the coverage stage of one ``.ci/run`` on the
released RTL, merged again by ``make coverage`` after the exclusion of the
element-wise operand-select default was dropped (see above): every test of
the test target on the instrumented reduced-size simulators, the reduced-size
top level and the reduced-size unit testbenches, 89 runs in all. The
full-size unit simulators are not instrumented. Each figure is covered points
over points, after exclusions.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``rtl/aut``
     - 24 of 24 (100.00%)
     - 64 of 64 (100.00%)
   * - ``rtl/common``
     - 35 of 35 (100.00%)
     - 82 of 82 (100.00%)
   * - ``rtl/cp``
     - 151 of 151 (100.00%)
     - 353 of 354 (99.72%)
   * - ``rtl/ewu``
     - 78 of 78 (100.00%)
     - 122 of 122 (100.00%)
   * - ``rtl/kxu``
     - 126 of 126 (100.00%)
     - 122 of 122 (100.00%)
   * - ``rtl/mem``
     - 106 of 106 (100.00%)
     - 223 of 226 (98.67%)
   * - ``rtl/msa``
     - 113 of 114 (99.12%)
     - 253 of 254 (99.61%)
   * - ``rtl/ntt``
     - 84 of 84 (100.00%)
     - 186 of 186 (100.00%)
   * - ``rtl/p2u``
     - 97 of 97 (100.00%)
     - 192 of 192 (100.00%)
   * - ``rtl/pmr``
     - 110 of 110 (100.00%)
     - 107 of 108 (99.07%)
   * - ``rtl/spm``
     - 37 of 37 (100.00%)
     - 67 of 68 (98.53%)
   * - ``rtl/tcu``
     - 34 of 34 (100.00%)
     - 54 of 54 (100.00%)
   * - ``rtl/top``
     - 22 of 22 (100.00%)
     - 28 of 28 (100.00%)
   * - ``rtl/xch``
     - 39 of 39 (100.00%)
     - 84 of 86 (97.67%)
   * - all of ``rtl/``
     - 1,056 of 1,057 (99.91%)
     - 1,937 of 1,946 (99.54%)

Every cover point of the test plan was hit. ``c_reads_full`` and
``c_writes_full`` at the reduced size are reached by ``mem_reduced``, where
``dbf_axi4_sva`` watches the port side of both shims, and ``c_reads_full`` also by
the reduced top level.

The points still missed are listed below. None is excluded, because a test
can reach each of them. Five are reached only at the full size, where a row
takes several AXI or exchange beats or the array has two column halves, and
the full-size unit simulators are not instrumented.

.. list-table::
   :header-rows: 1

   * - Point
     - What reaches it
   * - ``dbf_cp_decode.v`` line 300, ``else`` arm
     - a modulus index past the table, possible only in the layout build
       with 16 moduli
   * - ``dbf_mem_ctrl.v`` line 395, ``else`` arm
     - a MODLOAD record read held by back-pressure
   * - ``dbf_mem_rd.v`` line 293
     - a read beat merged into an open row segment (full size)
   * - ``dbf_mem_wr.v`` line 277, ``else`` arm
     - a W beat that does not end its row (full size)
   * - ``dbf_msa_feed.v`` line 192
     - a last tile that ends the first half of a pass without ending the
       pass
   * - ``dbf_msa_seq.v`` line 139, ``else`` arm
     - the operand select of an array with two column halves (full size)
   * - ``dbf_pmr_power.v`` line 183, ``else`` arm
     - a drain that runs for 2^32 - 1 cycles, which saturates the counter
   * - ``dbf_spm_rd_arb.v`` line 32, ``then`` arm
     - a boosted read that has waited past the age limit
   * - ``dbf_xch_recv.v`` line 168 and ``dbf_xch_send.v`` line 204,
       ``else`` arms
     - an exchange beat that does not end its row (full size)

Cost and arrangement
~~~~~~~~~~~~~~~~~~~~

The cost of the instrumentation was measured on the shared eight-core machine
with ``JOBS=2``, the compiler cache off (``OBJCACHE=``) and a load average
between 20 and 35 from other work, so the wall times vary widely and the CPU
times (user and system) are the better guide.

.. list-table::
   :header-rows: 1

   * - Step
     - Plain
     - Instrumented
   * - build of the reduced-size top-level simulator
     - not finished (see below)
     - 3,530 s CPU (2,424 s user, 1,106 s system), 91 minutes wall
   * - ``test-top_ntt`` on it
     - not run
     - 3.3 s CPU, 15.5 s wall
   * - build of ``ewu_reduced``
     - 59 s CPU, 142 s wall
     - 68 s CPU, 113 s wall
   * - ``test-ewu_reduced`` (eight seeds)
     - 1.95 s CPU, 8.4 s wall
     - 2.03 s CPU, 4.7 s wall

The plain top-level build was started for comparison but had not finished
its C++ compilation when these figures were recorded, so the top-level cost
is not measured. Instrumentation makes the generated C++ of the top level 15%
larger (59.9 MB against 52.1 MB). For the unit testbench it adds about 15% to
the build and 4% to the run. Every reduced-size top-level test ran in under one minute of wall
time instrumented, and all 29 of them together took about four minutes with
three in parallel, so the top-level simulator is dominated by its build.

Because the runs cost almost nothing more, CI builds the test simulators
instrumented once and uses them for both stages, so the test suite runs once.
Its test stage is ``make test COVERAGE=1``, the simulator pre-build passes
``COVERAGE=1`` as well (otherwise the mode change rebuilds the simulator), and
the coverage stage is ``make coverage``, which only merges and checks. The
mutant runs build their own copies without ``COVERAGE`` and are not
affected.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the library FIFO and skid buffer, the two
scratchpad arbiters, the chain-stream switch, the command window with its
pair stage, the issue stage of the command processor, the power sequencer
of the power manager, the exchange unit with its forwarder, and the read and
write engines and the two stream tables of the memory unit, each at the
smallest size at which requests collide. Each module sits in a small
SystemVerilog harness in ``dv/formal`` that starts in reset, drives every
input freely (reset included, so it may rise in any later cycle) and compares
the module with a reference written from its description: a queue of words
for the FIFO, the skid buffer and the switch outputs, route queues for the
switch, wait counters for the arbiters and the bounds, and shadow state for
the window, the issue stage, the power sequencer, the exchange unit and the
memory engines. Registers without reset start at arbitrary values. The
harnesses use immediate assertions, because the slang front end of Yosys
passes only those and single-expression property assertions to the prover.
The prover takes no derived clock, so the exchange proofs read an open clock
gate (``dv/formal/dbf_clock_gate_formal.v``) in place of the wrapper and
cover the forwarder as if its slices were clocked in every cycle. That a
closed gate of the forwarder holds back no change is asserted in simulation
by its bound checker.

The library, arbiter, switch and memory-engine proofs use the PDR engine of
ABC. The
window, issue, power, exchange and memory-order proofs use k-induction through ``smtbmc``
with Bitwuzla, because PDR did not converge on the window's range compares or on
the 32-bit time-out counters within the time limit, nor on the two stream
tables of the memory order after ten minutes. A pass
of either method holds in every reachable state and has no depth. For
k-induction the harness ties the design's own state to its shadow with
further assertions (valid, age, dependency, queued, issued, finished and
status bits of each slot, the free-slot choice and the record RAM contents,
the contents and age order of the unit queues, select stages and issue
queues, the instruction copies, and likewise the engine states and the kept clear-to-send table),
so that the rules are inductive at the depth given. In the memory-order
harness they tie each stream table to the entry order: the head, tail and
generator pointers, the ranges, one wait bit for each older overlapping entry
still held and no other, the bursts issued against those reported, owed by
an engine or still offered, and the status and idle generator of a load
poisoned by a failed store. With them the order rules are inductive at a
depth of 1. The cover task of the same harness (``make formal-mem_order_cover``,
in ``make formal``) reaches a load that finishes before an older store (step 4),
a load that sends a burst after an overlapping store retired (step 6) and a
load poisoned by a failed store that finishes (step 8), so the assumptions
leave these cases open. The wait bounds get
helper assertions of their own: a waiting queue head lets nothing new into
its units, so their issue queues drain one entry a cycle, and the RECV
counter stays within the beats received times XCH_TIMEOUT + 2, plus the
engine's time-out counter. The issue harness is mapped to gates before the prover, so that
the instruction bits that no rule reads drop out. A proof is stopped after
300 seconds and an undecided or failed proof fails the target. The wall times
below are the range over several runs of each proof on a shared machine under
a load of 17 to 25 on eight cores, where ``make formal`` with two jobs took 104
seconds before the memory-engine proofs were added. With them it took 281 and
133 seconds, at loads of 18 to 23 and of 14 to 21. The three memory-engine
proofs in ``make formal`` take 31 seconds of processor time together, and
their wall times grow with the load more than those of the other proofs.
``cp_issue_units3`` is left out of ``make formal`` for its run time and is
run by ``make formal-cp_issue_units3``. ``mem_own_write_full`` is left out
too, because the write engine's ID logic is the same at both sizes and only
its row walker differs. It is run by ``make formal-mem_own_write_full``.

.. list-table::
   :header-rows: 1

   * - Proof
     - Size
     - Property
     - Method
     - Result
   * - ``fifo_depth1``, ``fifo_depth3``, ``fifo_depth4``
     - ``WIDTH`` 2, ``DEPTH`` 1, 3 and 4
     - The output word is always the oldest word accepted and not yet taken,
       so no word is lost, repeated or reordered. ``count`` equals the words
       held, ``s_ready`` is low exactly when ``DEPTH`` words are held and
       ``m_valid`` is high exactly when one is held.
     - PDR, unbounded
     - pass, 1, 2 and 2 s
   * - ``skid``
     - ``WIDTH`` 2
     - The same order rule over two slots. ``s_ready`` is low exactly when
       both slots are full and in the first cycle after reset.
     - PDR, unbounded
     - pass, 1 s
   * - ``spm_wr_arb``
     - ``CLIENTS`` 3, ``LANES`` 2, ``AGE_LIMIT`` 2
     - No grant in reset. A grant goes only to a valid request whose banks
       are all awake, and no two grants share a bank. A client is aged
       exactly when it has waited ``AGE_LIMIT`` cycles. A request whose banks
       stay awake is granted within ``AGE_LIMIT + CLIENTS - 1`` cycles.
     - PDR, unbounded
     - pass, 2 s
   * - ``spm_rd_arb``
     - ``CLIENTS`` 3, ``AGE_LIMIT`` 2
     - At most one grant, none in reset, and only to a valid request while
       every bank is awake. Aging and the wait bound as for writes, with
       boosted and plain requests mixed freely.
     - PDR, unbounded
     - pass, 1 s
   * - ``stream_switch``
     - ``LANES`` 1, ``ROUTE_DEPTH`` 2
     - A producer is ready exactly when its oldest route names a consumer
       whose oldest route names it back and whose output has room. Each
       consumer puts out exactly the rows handed to it, in order, with their
       ``last`` bits, and a row goes to no other consumer. ``route_overflow``
       is raised exactly when a route meets a full queue.
     - PDR, unbounded
     - pass, 16 s
   * - ``cp_window``
     - ``dbf_cp_pair`` and ``dbf_cp_window``, ``WINDOW_DEPTH`` 4, ``RANGE_W``
       3, four rings, units 1 to 3 present
     - An entry takes only free slots, the two halves of a pair take two
       different slots, and ``window_count`` equals the slots held. A slot is
       ready only if it runs (it entered OK, with an OK partner, outside a
       halted ring), has not been chosen, is not cancelled, and no older slot
       still in the window writes a buffer it reads, reads or writes a buffer
       it writes, or is a FENCE or MODLOAD (a FENCE or MODLOAD waits for
       every older slot). A slot being cancelled is never chosen. A slot
       leaves only while held, out of its queue and finished, after its unit
       reported or it was poisoned, with its partner finished, and its record
       carries its own SEQ. A slot that may leave does so within
       ``WINDOW_DEPTH + 1`` cycles while ``cpl_room`` is 2. The slot fields
       read by issue match the entry, each running slot is pushed into the
       queue of its own present unit with its partner, and a finish holds
       until the slot leaves.
     - k-induction, depth 4
     - pass, 11 to 27 s
   * - ``cp_issue``
     - ``dbf_cp_issue`` with its unit queues, ``WINDOW_DEPTH`` 4,
       ``RANGE_W`` 3, units 1 and 2 present
     - Issue chooses only a queued, ready slot of an unblocked ring, and a
       pair only with its consumer, and pops only what it chooses or what has
       finished. Poison falls only on a chosen slot not yet sent, and on both
       halves of a pair. Each chosen slot that is not poisoned goes to its
       own unit once, with the instruction written at its entry, and the
       halves of a pair go in the same cycle with their chain flags. A slot
       goes only when no older slot of its unit is still queued, or chosen
       and neither sent nor poisoned, so each unit gets its slots in window
       order. Each
       unit report reaches the window once, with the unit's slot and status,
       after waiting at most ``P - 1`` cycles for ``P`` present units. A
       queue head that may go is chosen after at most ``P + 2`` cycles, and a
       chosen slot reaches its unit at most 3 cycles after its choice is
       registered.
     - k-induction, depth 2
     - pass, 41 to 79 s
   * - ``cp_issue_units3``
     - as ``cp_issue``, units 1 to 3 present
     - The rules of ``cp_issue``.
     - k-induction, depth 5
     - pass, 119 to 142 s
   * - ``pmr_power``
     - ``dbf_pmr_power``
     - ``qacceptn`` and ``qdeny`` are never active together. ``qacceptn``
       falls only on a request and only after a cycle in which the command
       processor was idle, both AXI masters had nothing outstanding and no
       soft reset was open or starting. ``qdeny`` rises only on a request
       and falls only after ``qreqn`` rises. With Q_TIMEOUT held, the request
       is answered within ``max(Q_TIMEOUT, 4) + 2`` cycles. Isolation rises
       only after the accept, retention only with isolation and power-down
       only with retention, each one cycle after the one before. Power-down
       falls only after the acknowledge and a wake-up, retention only after
       the acknowledge has fallen and the compute reset has ended, and
       isolation only after retention. ``qacceptn`` rises only after
       isolation and the acknowledge have fallen. While the acknowledge is
       high, isolation and retention are requested and, except in the first
       cycle after a reset, the cluster gate is closed. Isolation falls only
       after a clocked compute reset with the switch on, and ``qacceptn`` is
       high only after a clocked retained reset with the switch on since the
       last cluster reset. The Q-channel rules hold in every cycle of a
       cluster reset and across its last edge as well, and after each edge of
       the reset ``qdeny`` is low and ``qacceptn`` equals ``qreqn`` from before
       the edge, or is low if the switch reported the domain off or
       ``pwr_down_req`` was high before it. A reset copy, modeled as ``rst``
       or the hold term of the last edge, equals ``rst`` or the soft and
       power-up reset registers in every cycle, for both domain resets.
     - k-induction, depth 8
     - pass, 2 to 3 s
   * - ``xch``
     - ``dbf_xch`` and ``dbf_xch_fwd``, ``LANES`` 16, ``BANK_DEPTH`` 64,
       four peers, one to eight rows a limb
     - A SEND takes a clear-to-send only while it waits for one, only for its
       own peer and tag, and only the one its peer sent last, and every data
       beat of the SEND carries that receive number, its tag and its peer. A
       RECV posts one clear-to-send with its peer, tag and the next receive
       number, and takes a data beat only after that, only while it runs and
       only with the same source, tag and number. Each SEND and RECV is
       reported once with its own slot, and a RECV ends OK, with
       ``XCH_TIMEOUT`` or with ``XCH_PROTOCOL``. A SEND reports OK only when
       none of its beats is left inside the unit, and a RECV that took a
       matching beat with the cut bit ends with ``XCH_PROTOCOL``. The
       forwarder's kept clear-to-send table matches the last one from each
       peer.
     - k-induction, depth 6
     - pass, 9 to 22 s
   * - ``xch_recv_lanes16``, ``xch_recv_lanes32``
     - as ``xch``, at ``LANES`` 16 and 32 (one and two beats a row),
       XCH_TIMEOUT from 0 to 3
     - The rules of ``xch``. A RECV of ``R`` rows of ``B`` beats ends within
       ``R B (XCH_TIMEOUT + 2)`` cycles of its clear-to-send leaving, not
       counting cycles in which its row write waits for the scratchpad.
     - k-induction, depth 8
     - pass, 12 to 28 s
   * - ``mem_order``
     - two ``dbf_mem_stream`` tables (loads and stores) of two entries each,
       at most two entries held in all, 4-bit ranges, 0 to 3 bursts an entry
     - A load offers no burst while an older overlapping store is held, and a
       store none while an older overlapping load or store is held. No entry
       retires with a burst unreported or before an older overlapping entry.
       A load behind a failed overlapping store offers no burst and finishes
       failed.
     - k-induction, depth 2
     - pass, 2 to 3 s
   * - ``mem_order_cover``
     - as ``mem_order``
     - The three cases named above are reached, each in one trace from reset.
     - cover, ``smtbmc`` with Bitwuzla, up to 16 cycles
     - pass, 4 to 7 s
   * - ``mem_own_read_full``
     - ``dbf_mem_rd`` with its burst buffer (``LANES`` 256), two read IDs,
       ``BANK_DEPTH`` 16, 1-bit instruction tags
     - An ``ar`` carries the length of the oldest descriptor not yet sent
       and an ID whose slot no burst holds, so a slot and its ID belong to
       one burst at a time. The free pool of the engine equals the slots
       not held, a slot being taken at its ``ar`` and freed in the cycle of
       its row's write grant, so every slot taken is freed exactly once. A
       row is offered only while a finished burst waits, is held until
       granted, and carries the row and beat mask of the burst whose last
       beat arrived first. Every grant is reported done exactly once, in the
       next cycle, with the instruction of its burst, and every SLVERR or
       DECERR beat once as an error with its instruction and response. A
       finished burst's row is offered within 4 cycles, a descriptor waits
       at most 1 cycle for its ``ar`` while an ID and the ``ar`` register
       are free, and ``rready`` stays high after reset.
     - PDR, unbounded
     - pass, 27 to 131 s
   * - ``mem_own_read_reduced``
     - as ``mem_own_read_full`` at ``LANES`` 16, one beat a row and no
       burst buffer
     - The ``ar`` rule as above, with an ID held until its last beat
       arrives. Each row write holds one beat, in the order the beats
       arrived, and is reported done exactly once, in the next cycle, when
       it holds the last beat of a burst, with that burst's instruction.
       Error beats as above. The row of a taken beat is offered within 3
       cycles, and a descriptor waits at most 1 cycle for its ``ar`` while
       an ID and the ``ar`` register are free and every taken beat has been
       written.
     - PDR, unbounded
     - pass, 9 to 66 s
   * - ``mem_own_write_full``, ``mem_own_write_reduced``
     - ``dbf_mem_wr`` at ``LANES`` 256 and 16, two write IDs,
       ``BANK_DEPTH`` 16, 1-bit instruction tags
     - An ``aw`` carries the length of the oldest descriptor not yet sent
       and an ID that no burst holds. The free pool equals the IDs not
       held, an ID being taken at its ``aw`` and freed at its ``b``
       response, so every ID issued is retired exactly once. Every response
       is reported done exactly once, in the next cycle, with the
       instruction of its burst, and as an error with its response when it
       is SLVERR or DECERR. A descriptor waits at most 1 cycle for its
       ``aw`` while an ID and the ``aw`` register are free.
     - PDR, unbounded
     - pass, 7 to 14 s and 7 to 29 s

The same rules are written as concurrent assertions for simulation. The
FIFO and skid rules extend ``dbf_fifo_sva`` and ``dbf_skid_sva``, which every
unit test that loads the library checker runs. The arbiter rules are in
``dbf_spm_wr_arb_sva`` and ``dbf_spm_rd_arb_sva``, run by the scratchpad
tests, and the switch rules are in ``dbf_stream_switch_sva``, run by
``stream_switch``. The window rules are in ``dbf_cp_window_sva``, bound in
every command processor and top-level test, which checks the buffer order at the choice of
each slot rather than at every ready bit, to keep the simulation fast. The transfer
rules that the window proof takes from the issue stage are in
``dbf_cp_issue_sva``: a chosen slot is ready and its ring is not blocked, a
pair is chosen whole, each slot goes to its unit once, after its choice and
never after poison, and the halves of a pair go in the same cycle. The same
checker holds the other rules of ``cp_issue``: choices come from the
queues, pops take only what is chosen or finished, poison falls only on a
chosen slot before it is sent and on both halves, each unit report is
passed on once as it came, and each slot reaches its own unit in window
order with the instruction written at its entry and its chain flags. The three wait bounds
are there as well, with ``P`` counted from ``UNITS_PRESENT``. The two rules
added to the window proof (pushes into the queue of the slot's own unit,
and a finish held until the slot leaves) are in ``dbf_cp_window_sva``. The
RECV bound is ``a_recv_finish`` of ``dbf_xch_sva`` in the form
``R B (XCH_TIMEOUT + 2)``, the bound proved at 16 and 32 lanes. The accept and deny rules are in ``dbf_pmr_sva``, run by ``pmr`` and every
top-level test, and the rules of a cluster reset while the switch is off by
``pmr_reset_off`` as well. The switch order
in ``dbf_qchannel_sva`` at the top level. The exchange rules are in
``dbf_xch_sva`` and ``dbf_xch_fwd_sva``, bound in the exchange unit tests and
every top-level test. The memory-order rules are in ``dbf_mem_order_sva``,
and the status of loads that entered the window before a failed store's
report in ``dbf_mem_pending_sva``, both bound in every memory-unit and
top-level test. With these checkers ``cp_directed``, ``cp_random``,
``cp_reset``, ``pmr``, ``xch_reduced``, ``top_qchannel``,
``top_qchannel_drain``, ``top_soft_reset`` and ``top_exchange`` pass. On a
copy of the window with the write-after-read compare removed, ``cp_random``
stops at the order check of ``dbf_cp_window_sva``, and ``make formal-cp_window``
fails. With these rules and bounds added, ``cp_directed``, ``cp_random``,
``cp_reset``, ``cp_random_full``, ``xch_reduced`` and ``xch_full`` pass. The
top-level tests have not been run with them. On a copy of the issue
checker with both limits at 0, ``cp_random`` stops at the send bound, and
with only the choice limit at 0 it stops at the choice bound, so both
counters run in that test. With the age compare of the order check inverted
it stops at that check. On a copy of ``dbf_xch_sva`` whose limit is the
time-out alone, ``xch_reduced`` stops at ``a_recv_finish``.

The ownership rules of the memory engines are in ``dbf_mem_rd_sva``
(``a_ar_planned``, ``a_read_id_free``, ``a_read_pool``, ``a_row_owned``,
``a_read_report``, ``a_offer_wait``, ``a_read_load_wait``) and
``dbf_mem_wr_sva`` (``a_aw_planned``, ``a_write_id_free``,
``a_write_pool``, ``a_write_report``, ``a_write_load_wait``). They are bound
to every engine in the memory-unit and top-level testbenches, with the
shipped pools of 32 read and 16 write IDs. There ``a_beat_owed`` and
``a_response_owed`` check of the port shim and the memory model what the
harnesses assume of the slave. The eight memory-unit tests pass with them,
and no top-level test has been run with them.

The issue harness leaves the window out. The window's slot outputs are free
inputs held to the rules that ``cp_window`` proves of the window: entry only
into free slots, one push per running slot into the queue of its own present
unit with its partner, slot fields that match the entry while the slot is
held, ready only for a held, running, unchosen and unfinished slot, the
finish of a chosen slot when its report or poison has passed, the halves of
an unchosen pair finishing together, a finish that holds until the slot
leaves, and a leave only of a finished slot outside its queue whose partner
has finished. The window proof in turn assumes of the issue stage only what
``cp_issue`` proves, so the two proofs cover the window and the issue stage
joined by assume-guarantee over that interface. The joined design is not
given to one prover. Unit reports are free but name only a slot sent to that
unit and not yet reported, never with CANCELLED, the result of the poison
check is free, and only the two low bits of each instruction word are
compared.

Joined this way the proofs show the order rules of the scoreboard. A slot is
chosen only while it is ready, ready means that no older slot still in the
window writes a buffer it reads or reads or writes a buffer it writes, and
no older slot can enter after it, so the rule still holds when the slot
reaches its unit. A chosen slot goes to its unit at most once and never
after poison, a cancelled slot is never chosen, each unit gets its slots in
window order, the halves of a pair go in one cycle, the window takes entries
only into free slots, and each record
carries the SEQ of the slot that leaves. A slot leaves at most once. That it
leaves at all rests on the bounds of both proofs, which hold while the
units are ready and the completion queue has room, and on its unit
reporting, which is outside them.

The choice and send bounds hold while the units that the slot needs stay
ready. These are the clock-gate ready and issue ready of its unit and, for a
pair, of the consumer's unit and the chain rooms of both, and the issue
ready of the partner of a pair half waiting at the head of either issue
queue. A queue head may go when it is ready, its ring is not blocked, and
for a producer when its consumer is ready at the head of its own queue.
``P + 2`` is the wait of a pair while four older entries leave its units
and the other ``P - 2`` units are chosen once each, and 3 is the wait of a
chosen slot behind three older entries in its issue queue. Together they
put an instruction whose hazards are clear on its unit's issue port at most
``P + 6`` cycles after the first cycle in which it may go (8 cycles with two
units present, 14 with eight). The RECV bound
counts from the cycle after the clear-to-send has left, and the harness
keeps XCH_TIMEOUT below 4 and steady while the RECV runs.

The window harness stands in for the fetch, the decode and the issue stage,
and holds their free inputs to the behavior that the window relies on:

* an instruction enters the pair stage only while ``window_count`` plus the
  instructions between decode and the window leaves a slot free, as the fetch
  reserves slots;
* the unit number is below 9, an absent unit is flagged, only a FENCE goes to
  the command processor with an OK status, a MODLOAD goes to the memory unit,
  and a consumer follows a held producer of its ring on another unit, neither
  of them a FENCE or MODLOAD;
* issue chooses only a queued, ready slot of an unblocked ring, and a pair
  with its consumer, pops what it chooses or what has finished, reports a
  slot done once, only after choosing it and with any status but
  ``CANCELLED``, and poisons only chosen slots, with ``POISONED`` or
  ``CHAIN_PARTNER``.

Sequence numbers enter through three free bits, which is enough to tell the
four slots apart, so a record read from another slot shows. Ranges are free
over buffers 0 to 7.

The exchange harness drives the instruction fields that the unit reads
(opcode, LOGN, buffer, tag and peer) and the ring input of the forwarder
freely, keeps the cluster identity fixed, and answers only scratchpad reads
that were granted. Data words are left out, because no rule reads them.

The power harness lets ``qreqn`` change only as the Q-channel allows and
makes ``pwr_down_ack`` follow ``pwr_down_req`` in four phases, both also
during the cluster reset, because neither the controller nor the switch is
reset with the cluster. It has the controller withdraw a denied request
before a reset, keeps Q_TIMEOUT steady while a request waits, and holds the
cluster reset for at least two cycles, as the reset synchronizer does. The
reset may come in any power state.

The memory-engine harnesses compile the harness and the engine as one
compilation unit, in which a harness include sets ``DBF_AXI_MAX_READS`` and
``DBF_AXI_MAX_WRITES`` to 2, so the engine's own RTL runs with two IDs a
channel, the fewest at which two bursts compete for a slot and an ID. The
descriptors (length, row, tag and address), ``arready``, ``awready``,
``wready``, the response codes and the scratchpad grants are free. The
slave returns an R beat only for an accepted ``ar`` with beats left, with
``rlast`` on its last beat, and may interleave the beats of both IDs in any
order. It returns a ``b`` response only for an accepted ``aw``, at any time
after it, so the W data of the burst need not have been sent. Scratchpad
read data returns ``DBF_SPM_RD_LATENCY`` cycles after each read grant. When
reset rises the harness forgets every outstanding burst, as the port shim
drops their responses. The shadow state holds the descriptors not yet sent,
and for each ID whether it is held, its beats still owed and its burst's
length, row and tag, and the finished bursts (with a burst buffer) or the
taken beats (without one) in arrival order. The pool comparison reads the
engine's ``id_free_reg`` through the hierarchy, and a helper assertion ties
the count of descriptors not yet sent to the engine's descriptor queue. A
1-bit tag is enough to tell any two bursts apart, so a report given to the
wrong burst shows whenever the two tags differ. The 4-cycle and 3-cycle
offer bounds and the 1-cycle load bound are exact. With any of them one
lower, in a copy of the harness, the proof fails.

The stream harness of ``mem_order`` assumes that the engines report a burst
only while it is in flight and only once. The engine proofs show that each
accepted descriptor is reported done exactly once with its own tag, so the
two cover the streams and the engines by assume-guarantee over the report
interface. The wiring of the reports between them in ``dbf_mem`` is in
neither proof.

The helper assertions of ``mem_order`` run in simulation as
``dbf_mem_stream_table_sva``, bound in each stream (``a_table_queue``,
``a_table_generated``, ``a_table_active``, ``a_table_count``,
``a_table_started``), and ``dbf_mem_order_table_sva``, bound in
``dbf_mem_ctrl`` (``a_table_held``, ``a_table_ranges``, ``a_table_age``,
``a_table_wait``, ``a_table_poisoned``). These keep their own entry order and
count the bursts and modulus reads that the engines owe from the descriptor
and report ports, in place of the harness's reference. Two helper assertions
state facts of the harness's inputs (no entry is a modulus read, and an entry
has at most three bursts) and have no simulation form. With both checkers
bound, the nine memory-unit tests of both sizes pass, and mutant rows 18 to
21 are killed. On copies of the tree with a
planted fault, ``mem_order_reduced`` stops at ``a_table_wait`` where a store
does not wait for an older overlapping load and at ``a_table_poisoned`` where
a load behind a failed store finishes OK. Where a load does not wait for an
older overlapping store it stops at ``a_load_after_store`` of
``dbf_mem_order_sva``, and with the error limit raised ``a_table_started``
fires in the same cycles. The top-level tests have not been run with the two
checkers.

Faults planted in copies of the tree show that the proofs catch a fault of
each kind. Each fault is one changed line, and each copy ran its proof
target through SymbiYosys. The line numbers are those of this release.

.. list-table::
   :header-rows: 1

   * - Fault
     - Changed line
     - Target
     - Result
   * - a slot taken twice
     - ``dbf_mem_rd.v`` line 177, ``id_free_reg[free_slot] <= 1'b1;``
     - ``make formal-mem_own_read_full``, ``make formal-mem_own_read_reduced``
     - fail at step 3 (pool) at full size and at step 4 (ID held) at
       reduced size
   * - a write ID reused
     - ``dbf_mem_wr.v`` line 128, ``aw_load`` without ``free_any``
     - ``make formal-mem_own_write_reduced``
     - fail at step 6 (ID held)
   * - a read ID freed at its first beat
     - ``dbf_mem_rd.v`` line 461, ``assign row_free = r_take;``
     - ``make formal-mem_own_read_reduced``
     - fail at step 8 (ID held)
   * - a done sent twice
     - ``dbf_mem_rd.v`` line 340, ``done_reg <= out_valid_reg;``
     - ``make formal-mem_own_read_full``
     - fail at step 10 (report)
   * - a done sent twice without a burst buffer
     - ``dbf_mem_rd.v`` line 427, ``m_wr_ready`` dropped
     - ``make formal-mem_own_read_reduced``
     - fail at step 10 (report)
   * - a read slot never freed
     - ``dbf_mem_rd.v`` line 180, ``id_free_reg[row_free_slot] <= 1'b0;``
     - ``make formal-mem_own_read_full``
     - fail at step 10 (pool), and at step 12 (load bound) with the pool
       comparison removed
   * - a write ID never freed
     - ``dbf_mem_wr.v`` line 147, ``id_free_reg[b_slot] <= 1'b0;``
     - ``make formal-mem_own_write_full``
     - fail at step 5 (pool), and at step 8 (load bound) with the pool
       comparison removed
   * - a done lost on an error response
     - ``dbf_mem_wr.v`` line 175, ``done_reg <= b_fire && !s_axi_bresp[1];``
     - ``make formal-mem_own_write_full``
     - fail at step 5 (report)
   * - a load that does not wait for an older overlapping store
     - ``dbf_mem_stream.v`` line 133, ``(STORE == 0) ||`` ahead of the
       other-stream wait
     - ``make formal-mem_order``
     - fail (induction), and at step 4 (retire order) in a 16-cycle base case
   * - a load behind a failed store that finishes OK
     - ``dbf_mem_stream.v`` line 221, ``error_status[e] = `DBF_ST_OK;``
     - ``make formal-mem_order``
     - fail (induction), and at step 7 (poisoned status) in a 16-cycle base
       case
   * - a store that does not wait for an older overlapping store
     - ``dbf_mem_stream.v`` line 98, ``(STORE == 2)`` for ``(STORE != 0)``
     - ``make formal-mem_order``
     - fail (induction), and at step 3 (wait bits) in a 16-cycle base case
   * - a store that does not wait for an older overlapping load
     - ``dbf_mem_stream.v`` line 106, no other-stream wait bits for stores
     - ``make formal-mem_order``
     - fail (induction), and at step 3 (wait bits) in a 16-cycle base case
   * - an entry retired with a burst unreported
     - ``dbf_mem_stream.v`` line 305, ``>=`` for ``==`` in ``m_finished``
     - ``make formal-mem_order``
     - fail (induction), and at step 5 (retire with a report owed) in a
       16-cycle base case

With the pool comparison removed from the harness, the slot taken twice
still fails at step 4 on the rule that an ``ar`` carries no held ID. In
simulation the reused write ID stops ``mem_reduced`` at ``a_write_id_free``,
and the second done without a burst buffer stops it at the older
early-report check of ``dbf_mem_rd_sva``, or at ``a_read_report`` when that
check is removed.

The 16-cycle base case of the memory-order faults is the proof's own harness
with its depth raised in the copy, so each failure there is a trace from
reset. Three of them stop first at a helper assertion. With the helper
assertions also removed from the copy's harness, the five copies fail on the
order rules themselves, at step 4 (a load retires before an older overlapping
store), step 8 (a poisoned load finishes OK), step 5 (a store offers a burst
while an older overlapping store is held), step 4 (a store retires before an
older overlapping load) and step 5 (a load retires with a report owed).

The arbiter bound needs ``AGE_LIMIT`` of at least ``CLIENTS - 1``, because
otherwise a lower client can be granted, age again and win once more while a
higher client waits at the aged rank. With ``AGE_LIMIT`` 1 and three clients
both arbiter proofs fail the wait bound. The shipped values (64 and 8) meet
the condition.

The following is not proved:

* Any size other than those in the table. The full-size modules are checked
  only by the concurrent assertions in simulation.
* The wait of a request whose banks do not wake. That depends on the sleep
  controller and is bounded in simulation only, by the scratchpad-level wait
  check of ``dbf_spm_sva``.
* Progress through the switch. Consumer ``ready`` is free, so only the exact
  ``s_chain_ready`` rule ties a waiting row to a free output.
* Routes naming a unit that is not on the switch. The harness excludes them,
  and the simulation checker flags them as an error.
* The issue stage with more than three units or four slots. The bound
  ``P + 2`` for eight units is checked only in simulation.
* Progress while a unit is not ready, and progress of a consumer head, which
  waits for its producer. The wait for a unit's report is outside the
  proofs.
* The memory engines with more than two IDs a channel. The shipped pools
  of 32 and 16 IDs are checked in simulation only.
* The memory order with more than two entries held, and with MODLOAD
  entries, whose modulus read the harness never starts. The shipped tables
  of eight entries and MODLOAD are checked by the bound assertions in
  simulation only.
* The ring traffic of master 0 (IDs 32 and 33) and its merge with the
  transfers in ``dbf_mem_ring``, the port shim, and the connection of the
  engines to the streams and the scratchpad ports in ``dbf_mem``.
* The scratchpad row of each beat without a burst buffer, the data words,
  and the W channel of the write engine (its beats and ``wlast`` against
  the ``aw``).
* Progress of a burst whose beats or response the slave does not return,
  and of a row whose write grant does not come. The bounds start once the
  beat or the free ID is there.
* The wait of a RECV's clear-to-send to leave the cluster. The
  specification gives it no time-out, and it waits behind forwarded traffic.
  The RECV bound is proved at 16 and 32 lanes (one and two beats a row)
  only.
* The power manager outside ``dbf_pmr_power``.
* The power sequencer's outputs during the cluster reset itself.
* The scratchpad as a whole, the fetch, decode and completion stages of the
  command processor, and the datapath units.

Mutants
-------

The mutant table ``dv/mutants.tsv`` holds one-line faults, each with its
file, line, old text, new text and the test that must catch it.
``scripts/mutants.py run`` applies each row to its own copy of the tree,
lints the mutated module, builds the row's test without coverage and runs it.
A row whose last column reads ``equivalent: make TARGET`` runs that target
instead of its test. ``make mutants`` runs every row of the table, and it is
the CI stage ``mutants``. ``--ids`` and unit names select rows for a run by
hand.

.. list-table::
   :header-rows: 1

   * - Verdict
     - Meaning
     - Stage result
   * - killed
     - the test failed, by a check, a bound assertion or the cycle watchdog
     - pass
   * - proved equivalent
     - the row's proof target passed
     - pass
   * - waived
     - the test passed and the row carries ``waived:`` with its reason
     - pass, for at most two rows of the table
   * - known survivors
     - the row survived with the reason that ``dv/known_failures.txt`` lists
       for ``mutant-ID`` (see "Known failures")
     - pass
   * - survived
     - the test passed, or the proof target failed, with neither of the above
     - fail
   * - line gone
     - the row's line no longer holds its old text
     - fail
   * - no build
     - the mutated module does not lint, or the row's simulator does not
       build within 1,800 s
     - fail
   * - time-out
     - the test ran for more than 1,800 s of wall time after its build
     - fail
   * - could not run
     - the script met an error before a verdict, for example a copy or a
       write that failed on a full disk
     - fail

The simulator of a test row is built before its test runs, so that a build
that fails (for example on a full disk, or killed for lack of memory) is
reported as such and never counted as a kill. The script prints one line per
row with its verdict and wall time, then one count line over the rows run,
which names the whole table when every row was run. It fails on every row in a failing verdict and when more than two rows
of the table are waived, whichever rows were run. The line of a killed row
quotes the first line of its log that reports the failure (a failed check,
a bound assertion or the watchdog), and the line of a failed proof quotes the
line that says why it failed.

The copy of the tree and the build of a row are deleted when the row ends,
whatever its verdict. The stage keeps only the log of each row, as
``BUILD/mutants/ID.log``, with the lint, build and test output of a test
row or the output of a proof target. The script holds this output in memory
until the row ends, so the reason on a row's line survives a disk too full
for the log. A proof target keeps its own work
folder under ``BUILD/eqy`` or ``BUILD/formal``, which it clears when it
starts again.

Six rows are proved equivalent. Each proof target takes the row's fault
from the table or checks that the line still holds it, and a proof that
fails, stops undecided or cannot run fails the target. Every eqy and sby
target prints one verdict line and keeps the proof's log beside its work
folder. When the proof fails, the target also prints the log lines that
report an error or a failed partition or property (at most eight, or else
the last eight lines) and the free space on the disk of the log.

.. list-table::
   :header-rows: 1

   * - Row
     - Target
     - Design and size
     - What is proved
     - Method
   * - 4
     - ``make eqy-spm-row4``
     - ``dbf_spm_wr_arb`` at 16 lanes
     - every output and register of the mutated arbiter equals the original
     - eqy, bit partitions, SAT induction
   * - 9
     - ``make sby-ntt-row9``
     - ``dbf_ntt_tables`` at 16 lanes, two moduli, the multiplier product
       free, starting in reset, ``retained_rst`` only with ``rst``
     - for every index whose build has ended since its MODLOAD, the
       position row that the mutant's writes leave equals the original's
     - SymbiYosys, 2-induction
   * - 35
     - ``make eqy-msa-row35``
     - ``dbf_msa_skew`` at four columns, skew and deskew
     - both outputs equal the original
     - eqy, bit partitions, SAT induction
   * - 36
     - ``make eqy-kxu-row36``
     - the read-request field lines of ``dbf_kxu.v``, with and without the
       fault, on the key-expansion client of ``dbf_spm`` at 4 lanes and
       4 rows, banks as black boxes
     - every scratchpad output, register and bank input equals the original
     - eqy, joined partitions, SAT induction or PDR
   * - 44
     - ``make eqy-xch-row44``
     - the same, for ``dbf_xch.v`` on the exchange client
     - the same
     - the same
   * - 39
     - ``make eqy-p2u-row39``
     - ``dbf_p2u_setup``, which has no parameters
     - every output and register equals the original
     - eqy, PDR after SAT sweeping

Every eqy proof matches the registers of the two designs by name and proves
each partition for any equal values of its matched inputs, so the two
designs agree in every cycle from any common state, with no depth bound. Row 9 is equivalent only at the table
contents that a transform can read. The mutant raises ``pos_wr_en`` in more
cycles, and the rows differ while a build is under way or after one that was
cut short. The NTT holds issue while the tables are busy, so no transform
reads them then, but this is read from the RTL and is not part of the proof.
For rows 36 and 44 the unit's three field lines are constants, and the
cluster wires them only to the scratchpad, which is also read from the RTL.
A copy of the row 36 setup in which the unit drives an affine read with
``k`` and ``c`` set fails, so the proof does see the offset where the
scratchpad uses it.

Each proof target was run on its own, and then the six rows were run through
``python3 scripts/mutants.py run --jobs 2 --ids 4 9 35 36 39 44``, on the
shared machine at a load average of about 27. Every run passed.

.. list-table::
   :header-rows: 1

   * - Row
     - Target
     - Alone, wall time
     - Through the script, wall time
   * - 4
     - ``make eqy-spm-row4``
     - 38 s
     - 103 s
   * - 9
     - ``make sby-ntt-row9``
     - 3 s
     - 17 s
   * - 35
     - ``make eqy-msa-row35``
     - 25 s
     - 91 s
   * - 36
     - ``make eqy-kxu-row36``
     - 233 s
     - 284 s
   * - 39
     - ``make eqy-p2u-row39``
     - 741 s
     - 288 s
   * - 44
     - ``make eqy-xch-row44``
     - 248 s
     - 156 s

The script printed ``mutants, 6 of 46 rows: 0 killed, 6 proved equivalent,
0 waived, 0 known survivors, 0 survived, 0 line gone, 0 no build, 0
time-out`` and took 543 s.

Every row but 38 was then run with ``--jobs 2`` on the same machine, in
2,351 s. Row 38 was left out because its test, ``kxu_full``, is a full-size
build. The log of every killed row was searched for its cause, and each
shows a failed check or bound assertion of its test and no build error. The
script printed
``mutants, 45 of 46 rows: 39 killed, 6 proved equivalent, 0 waived, 0 known
survivors, 0 survived, 0 line gone, 0 no build, 0 time-out``.

The table was drawn three times, with rows 1 to 30, 31 to 43 and 44 to 46.
Since then no row has been redrawn, no old or new text has changed and no row
has left the table, so none was added back. Rows 6, 8, 16, 22, 24, 25, 30,
31, 35, 36, 37, 41, 42 and 43 followed their unchanged text to new line
numbers, and each of those texts occurs once in its file. The test column
changed for three rows. Row 15 moved from ``cp_random`` to ``cp_directed``
when a check that ``cp_idle`` stays low between an instruction's fetch beat
and its first record was added to kill it. Row 37 moved from ``kxu_full`` to
``kxu_reduced``, which kills it, with no record of its result against
``kxu_full``. Row 36 moved from ``kxu_full`` to ``kxu_reduced``. The last
column changed for six rows. Rows 4 and 35 gained their proofs. Row 9 was
waived by argument and later proved. Row 39 was listed as a known survivor
and later proved. Row 36 was waived and row 44 listed as a known survivor,
and both were then counted as killed by the row-request rule of the
scratchpad, which had been added after they survived (doc/known_issues.rst,
"Mutants"). They now rest on their own proofs.

Elaboration
-----------

``make elab`` reads the whole cluster into Yosys at both sizes, converts the
processes (``proc``) and removes unused logic. It then fails on any latch
cell (``$dlatch``, ``$adlatch``, ``$sr`` or ``$dlatchsr``) and on every
problem that ``check -assert`` reports: a combinational loop, an undriven
net or a net with more than one driver. The clock-gate wrapper
``dbf_clock_gate`` holds the only intended latch and is read as a black box.

.. list-table::
   :header-rows: 1

   * - Target
     - Front end
     - Checks
   * - ``make elab-reduced``
     - ``read_slang --keep-hierarchy`` at the reduced parameters
     - every module of the hierarchy, then the flattened netlist, which is
       where a loop through several modules shows
   * - ``make elab-full``
     - the Verilog front end of Yosys (``read_verilog -defer``, then
       ``hierarchy``) at the full parameters
     - every module, derived once per parameter set

The full size is not flattened, so a loop that crosses module boundaries is
found only at the reduced size, which has the same structure. Read by slang
with hierarchy kept, the full size gave one module for every instance (each
bank and each lane of each unit), took about 20 minutes and needed about
6 GB, which is why it goes through the Verilog front end instead.

The Verilog front end prints three kinds of warning that are expected. It
replaces small register arrays by lists of registers. It reports a range
select out of bounds on ``low_valid`` and ``high_valid`` in
``dbf_kxu_sampler.v`` (lines 308 and 326), whose index is used only when
``j + (1 << width) < CANDIDATES``. It infers latches for the ``integer``
loop index ``wr_lane`` of the write merge in ``dbf_spm.v``, which nothing
reads after the loop is unrolled, so ``opt_clean`` removes them before the
latch check.

Build cost
----------

Both top-level simulators are converted with ``--output-groups 0`` and
compiled file by file (see "Build times on this tree"). Verilator only
converts them, and ``top.mk`` then runs the makefile that Verilator wrote in
a make of its own, because Verilator keeps the whole conversion in memory
until its own build has linked (5.8 GB at the full size). Under a calling
make that compile, and the C++ build of every unit simulator, takes its job
slots from the caller's jobserver, so every simulator build of the test
stage shares the one budget of ``JOBS`` slots. Outside a calling make the
top-level compile runs ``JOBS`` jobs. The line ``C++ build: Walltime`` at
the end of ``build/top_SIZE.build.log`` gives its wall time.

The hot code of every simulator is compiled at -O1. The code that runs once
(constructors and initial values, Verilator's slow code) is compiled without
optimization, which is Verilator's default for it. Verilator inlines every test task
of the top-level testbench module into two coroutines of about 10 MB of C++
each. ``--output-split`` cannot split a coroutine, and Verilator 5.052 keeps
no task out of line that uses the module's own signals (the IMPURE error), so
``dv/top/sim_compile.mk`` has the two files compiled like the slow code
instead. On the shared machine, at a load average of about 25, the two
compiles took 1,326 s and 1,340 s of wall time at -O1, and 79 s of CPU time
together, link included, without optimization. Four reduced-size top-level
tests (``top_random1``, ``top_chain``, ``top_array`` and
``top_random_chains1``) took the same CPU time on both simulators, within
0.3 s.

Most of Verilator's conversion time goes to its gate pass, which removes
intermediate nets. A conversion of the reduced-size top level alone (plain,
``--stats``, two jobs, on the shared machine at a load average of about 27)
took 2,192 s of wall time and 390 s of CPU time, 1,888 s of the wall time in
the gate pass. With ``-fno-gate`` the same conversion took 113 s of wall
time and 34 s of CPU time. The full-size simulator is therefore converted
with ``-fno-gate`` (``TB_TOP_FULL_CONVERT`` in ``dv/top/top.mk``), and the
reduced one, which is not on the longest path of CI, is converted as before.
Verilator warns that ``-fno-gate`` can upset its ordering. To check this, a
reduced-size simulator was built with ``-fno-gate`` and C++ without
optimization (156 s of wall time), and every reduced-size top-level test of
the test target (39) ran on it and passed.

The full-size build was timed before the change, with two jobs at low
priority. Beside other full-size jobs on the shared machine it was stopped
by the kernel for lack of memory after 3,818 s of wall time and 905 s of CPU
time, still in the conversion, at a peak of 4.1 GB. The full-size build
with ``-fno-gate`` was then started in the same way. Its conversion ended
after 1,358 s of wall time and 467 s of CPU time, with 386 C++ files, and
its C++ compile was stopped unfinished to free the machine. Later full-size
builds with ``-fno-gate`` and the tests on them are given in "Full-size top
level on the CI path". At the reduced size the
generated C++ grew from 59.6 MB to 61.9 MB without the gate pass.

Before the array was added, the full-size simulator ran
``top_ntt_throughput`` (35,662 cycles) in 642 s of CPU time, about 55 cycles
a second. The full-size measurements of ``make long`` and
``util-matmul-full`` are too long for CI for that reason.

The array and key-expansion measurements of ``make long`` therefore run
on a second full-size simulator
(``make sim-full-opt``, in ``build/top_full_opt``) whose C++ is compiled at
-O1 like the reduced one. On
the same machine under a load of 15 to 28 runnable jobs, its conversion by
Verilator took 28 minutes and its C++ about 50 more, including one compile
that was killed for memory beside other builds and run again. It ran
``top_bconv_util`` (142,297 cycles) at 163 cycles a second and
``top_matmul_util`` (85,345 cycles) at 91 cycles a second of wall time, with
about half a core each. A later build under a load of 10 to 22 took 4,422 s
(1,919 s of conversion), and its testbench class file alone compiled for
about 35 minutes. That simulator ran ``top_matmul_util`` at 174 cycles a
second and ``top_kxu_rate_long`` at 976. Every top-level test prints its own
speed on a ``simulation speed`` line at the end, and ``+progress=CYCLES``
adds a flushed progress line every ``CYCLES`` cycles.

``make util-matmul-full`` runs on a third full-size simulator (in
``build/top_full_mt``), built like the second but with its model split over
``UTIL_THREADS`` threads (4 by default). Built with four C++ jobs beside a
full-size synthesis, it ran the whole product (1,081,651 cycles, with
staging) in 3 h 26 min at a peak of 5.9 GB, between about 120 and 165
cycles a second as the machine's load changed.

Unit testbench builds
~~~~~~~~~~~~~~~~~~~~~

Verilator copies a task or function of a testbench module into every place
that calls it, and it unrolls a loop of up to 64 passes with constant bounds.
In ``tb_ewu`` the loops of the alias, reset, chaining, corner and
measurement phases call ``random_instr``, whose copies made the main initial
block one coroutine of 348,001 lines of C++. A task that uses the module's
own variables cannot be kept out of line in Verilator 5.052 (the IMPURE
error), so each loop that calls the generator carries
``/*verilator unroll_disable*/`` instead. The generated C++ of
``ewu_reduced`` fell from 59.1 MB in 51 files to 4.9 MB in 27, and its
largest file from 27.0 MB to 1.4 MB.

The builds were timed with ``/usr/bin/time -v`` around
``make build/ewu_reduced/sim`` (``build/ewu_full/sim`` for the full size)
with the compiler cache off (``OBJCACHE=``), on the shared machine at a load
average of 20 to 32. The CPU time is user and system time over all
processes of the build. Before the change nearly all of it went to the one
compile of the 27.0 MB file. Built with and without the change, the plain
simulator ran seed 1 of ``test-ewu_reduced`` with the same 126,748 checks.
``make test-ewu_full`` passed on the full-size simulator with 11,685,742
checks in 38 s of wall time.

.. list-table::
   :header-rows: 1

   * - Build
     - CPU time
     - Wall time
     - Peak memory of one process
   * - ``ewu_reduced`` before the change, plain
     - 2,591 s
     - 5,242 s
     - 2,373 MB
   * - ``ewu_reduced``, plain
     - 53 s
     - 120 s
     - 405 MB
   * - ``ewu_reduced``, ``COVERAGE=1``
     - 57 s
     - 125 s
     - 391 MB
   * - ``ewu_full``, ``COVERAGE=1``
     - 64 s
     - 104 s
     - 472 MB

The C++ of the other unit testbenches was generated without compiling it,
and its longest function measured. Three more testbenches have main initial
blocks of this kind, and they have not been changed (doc/known_issues.rst).

.. list-table::
   :header-rows: 1

   * - Simulator
     - Longest coroutine
     - Build in the last ``.ci/run``, wall time
   * - ``cp_reduced``, ``cp_random_full``
     - 106,063 and 105,074 lines
     - 106 s and 148 s
   * - ``mem_reduced``, ``mem_full``
     - 64,076 and 134,110 lines
     - 49 s and 220 s
   * - ``pmr``
     - 50,608 lines
     - 85 s

Most of the memory-unit coroutine consists of copies of the memory-image
functions of ``tb_mem_pkg``, which use the package's image and so cannot be
kept out of line either. In every other unit testbench at the reduced size
the longest function is below 24,000 lines, and in the scratchpad, array,
key-expansion and stream-switch testbenches it is the design's own clocked
logic. The
conversion of ``spm_full`` and ``ntt_full`` took about 60 s each in the
last run, against 7 s or less for every other unit simulator but the
element-wise ones, so their builds are long because of the design at 256
lanes.

CI run
------

``make ci`` runs every stage as a job of one make with one job slot per core
(``JOBS``, the core count by default). The Verilator builds, the tests, the
mutant rows and the lint targets inside the stages take their slots from the
same jobserver, so the slots of a stage that ends early pass to the others.
The stages start in this order:

.. list-table::
   :header-rows: 1

   * - Stage
     - Contents
   * - test
     - every test in ``TESTS``, each after its own simulator
   * - elab-full
     - Yosys at the full size, on one core for its whole run
   * - mutants
     - every row of the mutant table
   * - lint, elab-reduced, formal
     - the shorter checks
   * - coverage
     - the merge and check of the test stage's coverage data

Each test's simulator is a prerequisite of its result, so the test stage
starts every simulator build at once and a test starts as soon as its own
simulator is built. The tests start in the order of ``TEST_FIRST`` in the
Makefile: the full-size two-cluster tests, longest first
(``top_kxu_rate``), with one reduced-size two-cluster test among them (which
starts the other top-level build), then the full-size unit tests. Every
test that is not listed there starts after them, so a full-size
two-cluster test left out of the list waits behind the reduced-size and unit
tests that are ready when the full-size simulator is built.
Each test line carries the wall time of its run, and the summary lists every
simulator build with its wall time, longest first (for a top-level
simulator, Verilator's report plus the C++ build that follows it). Each stage
prints a ``STAGE`` line with its wall time, its CPU time (user and system,
over all its processes) and its status, as the stage ends and again in
start order at the end of the run. A failed stage does not stop the others.

A stage that dies gives the signal that ended it and the free space on its
``STAGE`` line, which reaches the console even when the disk is too full to
keep it. Each failed stage is followed by the lines of its output that tell
of a killed process, a full disk or a lack of memory, and a run whose test
stage wrote no count line says so before the fallback count. The last lines
before the count give the disk use of the build folder, sampled every 30 s
and at the end of every stage, as its peak and its size at the end, the free
space on its disk, and the hits and size of the compiler cache against its
limit.

A mutant row lints only its mutated module, at the reduced size where the
module takes the size parameters, and builds its simulator without coverage.
Every row builds in its own copy of the tree, which is deleted with its
build when the row ends, and ``CCACHE_BASEDIR`` makes the compiler cache
hash the paths inside the tree as relative ones, so rows of one unit share
the objects that the mutation does not change. The cache is limited to 4 GB
(``CCACHE_MAXSIZE`` in the Makefile). The objects and precompiled headers of
one simulator, compressed as the cache keeps them, measured 23 MB to 27 MB
for eight unit simulators and 41 MB for the reduced-size top level, so the
32 simulators and 39 test rows of a run need an estimated 2.2 GB. The
full-size top level was not measured, and the end of every run prints the
real figure. Rows
against full-size tests start first, and each row line carries its wall time.

This arrangement has not been measured end to end. Its parts were measured
on the shared eight-core machine at a load average of 20 to 30 from other
builds, so their wall times are several times those of an idle machine.

.. list-table::
   :header-rows: 1

   * - Part
     - Wall time
     - CPU time
     - Result
   * - every unit simulator built and every unit test run (``JOBS=4``,
       ``COVERAGE=1``, full-size unit simulators plain)
     - 2,106 s
     - 2,433 s
     - 34 passed, none failed
   * - reduced-size top-level simulator, instrumented, testbench module
       at -O1
     - 1,658 s
     - 1,681 s
     - built
   * - the same two testbench compile units and the link, without
       optimization
     - 69 s
     - 79 s
     - built

The full-size unit simulators built plain in 130 s (``aut_full``) to
1,092 s (``ntt_full``) of wall time at that load.

Build times on this tree
~~~~~~~~~~~~~~~~~~~~~~~~

The two top-level simulators and ``spm_full`` were built alone with
``JOBS=2`` on the shared eight-core machine, whose load average rose from
about 3 to between 25 and 57 during the top-level builds because other
simulator builds ran beside them. The wall times are therefore several times
those of an idle machine, and the CPU times (user and system) are the better
guide. Neither top-level build was run to its end. The Verilator process of
the full-size one was killed by the kernel's out-of-memory handler while the
C++ compiled, because Verilator keeps its 5.9 GB while its make runs, and the
rest of that compile and the reduced-size compile were stopped to free the
machine.

.. list-table::
   :header-rows: 1

   * - Part
     - CPU time
     - Wall time
     - Load average
   * - full size, Verilator conversion with ``-fno-gate`` (peak 5.9 GB)
     - 540 s
     - 740 s
     - 3 to 28
   * - full size, precompiled header of the slow code (290 MB); the one of
       the fast code, built beside it, was stopped after as long unfinished
     - about 860 s
     - 63 min
     - 25 to 57
   * - reduced size instrumented, Verilator conversion
     - 587 s
     - 42 min
     - 28 to 57
   * - ``spm_full``, plain, whole build (55 s conversion, 186 s C++)
     - 383 s
     - 246 s
     - 13 to 15

The full-size conversion wrote 444 MB of C++ in 276 files. The class of
``dbf_cluster``, which both clusters share, has a header of 17.5 MB (137,334
lines), and 41,496 of its lines belong to the 256 scratchpad bank wrappers
that Verilator inlines into it. The symbol table header adds 13.8 MB. No
part of the generated C++ is compiled before both precompiled headers are
built, so on an idle machine the full-size chain of the test stage takes at
least the conversion, one header and the longest full-size test
(``top_kxu_rate``, 601 s in the latest ``.ci/run``), about 2,000 s, before
the compile of the generated C++ and the link. In ``spm_full`` Verilator
keeps the bank wrapper as a class of its own, and a build with ``no_inline``
on it gave the same 94.7 MB of C++, so the unit build shows nothing of what
that setting would save at the top level.

The headers that make up the precompiled header were also read alone by
gcc with ``-fsyntax-only`` at a load average of about 14. All of them
together took 154 s of CPU time, ``dbf_cluster``'s header alone 48 s, and
the root and testbench headers about 1 s each. Reading the headers, as far
as ``-fsyntax-only`` reads them, therefore takes less than a fifth of the
time of the precompiled header.

Verilator puts its generated files into as many compile units as ``JOBS``.
At the reduced size, with two jobs, the unit that holds the six files of the
testbench module's coroutines (45.9 MB in 20 files) was compiled at -O1,
because ``dv/top/sim_compile.mk`` names the coroutine objects, which do not
exist once the files are grouped. It had used 335 s of CPU time when it was
stopped, against 243 s for the other unit (49.5 MB in 82 files). The
reduced-size simulator is therefore converted with ``--output-groups 0``.
The same four lines of ``dv/top/sim_compile.mk`` were tried on a small
design converted that way with two jobs, and the named objects were then
compiled with the flags and precompiled header of the slow code. The
reduced-size top-level simulator has not been built with the setting.

Full-size top level on the CI path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the latest ``.ci/run`` (idle eight-core machine, 2,128 s) the test stage
took 2,107 s, and its longest chain was the full-size two-cluster simulator
and the tests on it. Its build took 1,140 s (13 s of elaboration, 634 s of
conversion, 472 s of C++ build, in Verilator's report), and the longest
tests on it then ran for 964 s (``top_ntt_throughput``) and 957 s
(``top_size_change``). The other full-size top-level tests took 106 s to
536 s. All of them ran beside each other, each on one core, so the chain
ended with the test stage. The full-size tests ran for about 3,900 s
between them, against 9,473 s of CPU time for the whole stage.

That simulator was compiled without optimization throughout. Its conversion
of this tree, with the settings of that run (``JOBS=4``), wrote 699 MB of
C++ in 594 files and 34 MB of headers in 66. The largest parts are:

.. list-table::
   :header-rows: 1

   * - Class
     - C++
     - Files
   * - ``dbf_cluster`` (both clusters)
     - 260.8 MB
     - 196
   * - root (the scheduling functions)
     - 158.8 MB
     - 35
   * - ``dbf_msa_pe``
     - 37.9 MB
     - 36
   * - testbench module
     - 27.3 MB
     - 10
   * - ``dbf_mod_sub``, ``dbf_mod_add``, ``dbf_mont_mul``
     - 26.2, 22.6 and 21.5 MB
     - 55
   * - symbol table constructor and destructor
     - 44.2 MB
     - 44

The headers of ``dbf_cluster`` (17.6 MB) and of the symbol table (13.9 MB,
with 46,993 lines of scope entries) go into both precompiled headers. The
modules named ``no_inline`` in ``dv/top/dbf_tb.vlt`` do not share code at the
top level: Verilator replaces the ports of each instance by the signals that
drive them, so every instance gets functions of its own. For example, the
4,096 array cells have 37,930 functions and the 4,608 modular subtracters
31,206. The same conversion without ``no_inline`` has not been tried.

Under ``make ci`` Verilator grouped the files of the module classes into one
fast and one slow compile unit per job slot, and both precompiled headers
had to be built before any of them. The compiler cache starts empty in CI, and no other
build compiles these files, so it gives the full-size top level no hits.
In a build of this tree with the settings of that run (``JOBS=4``,
compiler cache off, load average 15 to 21 on the shared machine) the
conversion took 16 minutes. The two precompiled headers had each used 8.7
minutes of CPU time and were still unfinished after 16.6 minutes of wall
time, when the kernel's out-of-memory handler killed Verilator, which was
holding 5.8 GB while it waited for its own build. The build was then
stopped. No other figure of it was measured.

The full-size top level is now converted with ``--output-groups 0`` and
compiled like the reduced one, its hot code at -O1 and its slow code and
testbench coroutines without optimization (``dv/top/top.mk``,
``dv/top/sim_compile.mk``). The effect of the optimization level was measured
on the full-size NTT unit testbench (``ntt_full``), built with ``JOBS=2`` and
the compiler cache off at a load average of 10 to 20, and run with seed 1:

.. list-table::
   :header-rows: 1

   * - ``ntt_full``
     - Build, CPU (wall)
     - Peak memory of the build
     - Run, CPU
   * - hot code at -O1
     - 319 s (388 s)
     - 1.8 GB
     - 48.7 s
   * - without optimization (``-CFLAGS -O0``)
     - 152 s (117 s)
     - 1.4 GB
     - 171.6 s

Both runs passed the same 22,968 checks with the same figures. The
reduced-size top level was built with the split conversion and compile on
the same machine (``COVERAGE=1``, ``JOBS=2``, compiler cache off, load
average 11 to 20). Its conversion took 512 s, and its C++ compile took
459 s of wall time, 464 s of CPU time and at most 1.8 GB. On it
``top_smoke_reduced``, ``top_ntt``, ``top_chain``, ``top_random1``,
``top_array``, ``top_random_chains1``, ``top_reset`` and ``top_ewise``
passed.

The full-size top level was then built with the new settings, alone under
``/usr/bin/time -v`` (``make JOBS=4 OBJCACHE= build/top_full/sim``), at a
load average of 5 to 21 from other work on the shared machine:

.. list-table::
   :header-rows: 1

   * - Part
     - Wall time
     - CPU time
   * - Verilator conversion (13 s of elaboration), 699 MB of C++ in 594 files
     - 634 s
     - 650 s
   * - C++ compile and link, four jobs
     - 896 s
     - about 2,850 s
   * - whole build, peak 5.9 GB (the conversion)
     - 1,532 s
     - 3,499 s

Both precompiled headers (291 MB each) were built in about 5.5 minutes,
beside each other, and the 594 files then took about 9 minutes on four
jobs. The CPU time of the compile is
the whole build's less the conversion's. The old settings were not timed on
the same machine state, because that build was stopped (see above).

The full-size top-level tests of the test target then ran on it, four at a
time (``JOBS=4 scripts/run_tests.sh`` with the eight tests below), at a load
average of about 6. They printed the same figures as in the latest
``.ci/run``, and ``top_mem_load_overtakes_full`` failed with its listed
message only.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Run at -O1, wall time
     - Latest ``.ci/run``, unoptimized, wall time
   * - ``top_size_change``
     - 29,334
     - 213.1 s
     - 957 s
   * - ``top_ntt_throughput``
     - 31,518
     - 210.4 s
     - 964 s
   * - ``top_kxu_rate``
     - 24,199
     - 112.5 s
     - 536 s
   * - ``top_outstanding``
     - 19,177
     - 98.3 s
     - 486 s
   * - ``top_corner_moduli``
     - 16,170
     - 91.1 s
     - 411 s
   * - ``top_smoke``
     - 11,936
     - 74.9 s
     - 329 s
   * - ``top_mem_poisoned_load_full``
     - 4,840
     - 23.2 s
     - 106 s
   * - ``top_mem_load_overtakes_full`` (then a known failure)
     - 5,674
     - 22.7 s
     - 126 s

Together the eight runs took 846 s, each on one core, against about 3,900 s
in the CI run. The simulator prints the wall time of its run, and its CPU
time was within 1 s of it for every test that passed. The two columns come from
different machine states, the CI run from an idle machine with every core
busy, so they compare only roughly. On this machine the chain of the build
and the longest test took 1,532 s and 213 s with four jobs, against 1,140 s
and 964 s with eight in the latest ``.ci/run``. The CPU time of the old
full-size build was not measured, so the change in the whole run's CPU time,
which decides the run on two cores, is not known beyond the 3,000 s or so
that the tests save.

The whole ``.ci/run`` was then made with the change, on the tree of this
release, in a fresh clone with an empty HOME and compiler cache on an
otherwise idle eight-core machine. It took 1,803 s, and ``make ci`` 1,792 s.
The full-size build took 1,529 s (810 s of conversion, 681 s of C++), the
reduced-size build with coverage 1,057 s, and the longest full-size tests
ran for 256 s (``top_ntt_throughput``), 232 s (``top_size_change``) and
150 s (``top_kxu_rate``). The test stage took 1,787 s of wall time and
8,776 s of CPU time, and the mutants 962 s and 3,034 s. All 106 tests
passed, and the whole run missed the 30 minutes by 3 s. The top-level
simulators of that run bind ``dbf_mem_stream_table_sva`` and
``dbf_mem_order_table_sva`` with the other memory-unit checkers, and none
of their rules fired.

Hierarchical verilation, ``--threads`` for the model, other
``--output-split`` sizes and a change to the ``no_inline`` list have not
been tried.

Known failures
~~~~~~~~~~~~~~

A test that fails for a known reason stays in the test target and is listed
in ``dv/known_failures.txt`` and in the known issues. Each line of the file
holds a test name, white space and a failure message, which is fixed text
copied from the test's log (without the simulation time). A test can have
several lines, one per message. Blank lines are ignored. A line with a name
but no message cannot be checked, so ``scripts/run_tests.sh`` and
``scripts/mutants.py`` report it with its line number and fail, and it
excuses nothing.

A failed test is excused only when every listed message of the test is in
its log and every failure line of the log contains one of them. Otherwise
the test fails the run, and its line names the failure lines that are not
listed and the messages that were not seen. A failure line is a line that
contains any of the following:

* ``FAIL``, ``%Error``, ``%Fatal``, ``Assertion``, ``mismatch``,
  ``watchdog``, ``Traceback`` or the ``***`` of make
* the word error or fatal
* a count above zero of errors, failures or failed checks (``3 errors``,
  ``failed 2``, ``checks failed``, ``too many failures``)
* ``timed out``, ``timeout with`` or ``time-out``

A test stopped by the runner's limit of ``TEST_TIMEOUT`` seconds gets the
line ``time-out after TEST_TIMEOUT s`` in its log.

The lines that end every failed run are not failure lines of their own:
Verilator's ``Verilog $stop`` and ``Aborting...``, the ``Error`` line of
make, and the top-level testbench's verdict (``test NAME FAILED``) and check
count, because that testbench prints every failed check on a line of its
own. The unit testbenches stop printing failed checks after ten or twenty,
so their closing count is a failure line, and it is listed with its count
(for example ``41986 checks, 319 errors``), which fixes how many checks
may fail. A listed test that passes is counted as passed, and its line says
that it is still listed.

A mutant row is a known survivor only when its reason contains every message
listed for ``mutant-ID``. A row whose test passed has the reason
``test-NAME passed on the mutated copy``, and a row whose proof failed
quotes the failure, so a line for one never excuses the other.

Results
-------

The ``.ci/run`` of this release was made on its RTL and tests, in a fresh
clone with an empty ``HOME`` and an empty compiler cache, on eight cores,
with another simulator build finishing its C++ compile during the first ten
minutes. It passed in 1,806 s. Elab-reduced (102 s), formal (159 s), lint
(241 s), elab-full (463 s) and the mutants (808 s, 39 rows killed and 7
proved equivalent) passed. The test stage took 1,788 s and 8,623 s of CPU
time, and the full-size two-cluster simulator took 1,425 s of it to build
(622 s of conversion). All 116 tests passed, among them
``failed_store_window_reduced``, ``failed_store_window_full``,
``top_mem_late_entry``, ``top_mem_late_entry_full`` (61 s),
``top_mem_failed_store_queued_full`` (341 s) and ``top_p2u_overlap_full``
(227 s). Coverage was 99.81% of lines and 99.50% of branches, with every
labelled cover point hit. After the run the late-entry test was moved onto the command processor's monitor, and only ``top_mem_late_entry`` at both sizes and the reduced top-level memory tests were run again, all passing.

The run before it was made on the merged tree of the previous release, in a
fresh clone with an empty ``HOME`` and an empty compiler cache, on eight
cores with no other build on the machine. It took 2,128 s. Elab-reduced (59
s), formal (137 s), lint (204 s), elab-full (401 s) and the mutants (729 s,
39 rows killed and 7 proved equivalent) passed. The test stage took 2,107 s
and 9,473 s of CPU time, and the full-size two-cluster simulator took 1,140 s
of it to build. Of its 103 tests 100 passed, ``top_power_retain`` and
``top_chain_gated`` failed with their listed messages, and
``top_mem_load_overtakes_full`` failed at its check that the LOAD's record
is written before the STORE's first write response (Known issues, "Failing
tests"). The coverage stage failed because two exclusions named lines that
had moved. With the exclusions moved to the defaults they describe, ``make
coverage`` on the data of that run gives 99.81% of lines and 99.45% of
branches with every labelled cover point hit. The listed failure of
``top_mem_load_overtakes_full`` and the moved exclusions came after the run,
so no whole ``.ci/run`` has been made on the final tree.

The run before it was made on the tree of this release one commit
before the element-wise testbench change below, in a fresh clone with an
empty ``HOME`` and an empty compiler cache, on eight cores, while other
simulator builds shared the machine. Lint (222 s), elab-reduced (66 s),
formal (115 s, with the issue-stage, RECV and memory-order proofs) and
elab-full (520 s) passed. The mutant stage failed after 2,272 s: 36 rows
were killed and 7 proved equivalent, and the three element-wise rows (22 to
24) ran into the wall-clock limit of 1,800 s, which is not a kill. Their
testbench went on through every later phase after a unit failed to drain,
up to its cycle watchdog of 2,000,000 cycles per seed, which takes about
20 s at the simulator's speed of about 100,000 cycles a second, so nearly
all of the limit went to the build and its wait for job slots (see below). The testbench now stops at the
first drain that exceeds its limit, so a hung unit ends the run within
400,000 cycles. The test stage passed all 90 tests in 3,319 s, its longest
path the element-wise unit testbench's C++ build (doc/known_issues.rst). It
printed 99.04% NTT throughput and 0 cycles per size change
(``make test-top_ntt_throughput``, ``make test-top_size_change``), 32 and 16
bursts outstanding on both masters (``make test-top_outstanding``), and
93.58% on the reduced-size matrix product
(``make test-top_matmul_util_reduced``). The coverage stage then failed,
because two exclusions still named the old lines of functions that had
moved. With the two lines corrected, ``make coverage`` on the same data
passed: 99.81% of lines and 99.50% of branches over 104 runs, every
labelled cover point hit. The whole run took 3,321 s.

The three element-wise rows ran into the limit, which covers the row's
build. In that run the test stage's build of ``ewu_reduced`` took 1,981 s,
nearly all of it in the C++ compiler, and the three rows built the same
testbench without coverage beside it. After the change of "Unit testbench
builds", rows
22 to 24 and row 36 were run again with
``python3 scripts/mutants.py run --jobs 1 --ids 22 23 24 36`` in a fresh
clone, one row at a time to keep within two build jobs on the shared machine.

.. list-table::
   :header-rows: 1

   * - Row
     - Result
     - Caught or proved by
     - Wall time
   * - 22
     - killed
     - the write data check of ``tb_ewu`` (``test-ewu_reduced``)
     - 99 s
   * - 23
     - killed
     - the drain check of ``tb_ewu`` after 400,000 cycles
     - 79 s
   * - 24
     - killed
     - the write data check of ``tb_ewu``
     - 63 s
   * - 36
     - proved equivalent
     - ``make eqy-kxu-row36``
     - 301 s

The script printed ``mutants, 4 of 46 rows: 3 killed, 1 proved equivalent,
0 waived, 0 known survivors, 0 survived, 0 line gone, 0 no build, 0
time-out, 0 could not run``, and it left the four row logs (3.7 kB) and no
copy of the tree. With the build folder on an 8 MB tmpfs, row 24 ended as
``no build`` after 19 s, because its simulator could not be written, and
was not counted as killed, and row 36 ended as ``survived`` with the reason
``make eqy-kxu-row36 failed (OSError: [Errno 28] No space left on device)``
on its line.

In the CI run row 36 failed after 22 s, and no reason was printed because
the script discarded the output of proof targets. ``make eqy-kxu-row36``
passed in a fresh clone under ``env -i`` with an empty ``HOME``, in 523 s of
wall time, 131 s of CPU time and at most 185 MB. With the build folder on an
8 MB tmpfs it failed after 160 s, when eqy could not write its strategy file
(``OSError: [Errno 28] No space left on device``). The build folder of the CI
run is not available, so a full disk is not confirmed as the cause there. It
would also explain the other gaps of that run: a row that raised ended the
mutant script before its later row lines and its count line, and the test
stage wrote no count line and five simulator builds left no time. Every row
then kept its copy of the tree and its build, and a simulator build folder
takes 150 MB to 340 MB on this machine.

The run before it, on the previous release, passed every stage in 1,038 s:

.. list-table::
   :header-rows: 1

   * - Stage
     - Wall (CPU)
   * - lint
     - 208 s (169 s)
   * - elab-reduced
     - 63 s (50 s)
   * - formal
     - 58 s (44 s)
   * - elab-full
     - 372 s (300 s)
   * - mutants
     - 581 s (1,829 s)
   * - test
     - 1,022 s (4,097 s)
   * - coverage
     - 1 s (1 s)
   * - whole run, with the installation
     - 1,038 s

The two runs before those:

Two full ``.ci/run`` runs were made on the released RTL, each in a fresh
clone with an empty ``HOME`` and an empty compiler cache, on eight cores.

.. list-table::
   :header-rows: 1

   * - Stage
     - First run, wall (CPU)
     - Second run, wall (CPU)
   * - lint
     - 225 s (226 s)
     - 218 s (225 s)
   * - elab-reduced
     - 82 s (76 s)
     - 76 s (79 s)
   * - formal
     - 15 s (14 s)
     - 16 s (17 s)
   * - elab-full
     - 710 s (642 s)
     - 645 s (621 s)
   * - mutants
     - 889 s (2,478 s)
     - 795 s (2,657 s)
   * - test
     - 1,939 s (6,670 s)
     - 1,730 s (6,453 s)
   * - coverage
     - 3 s, failed
     - 2 s (2 s)
   * - whole run, with the installation
     - 1,962 s
     - 1,747 s

The first run passed every stage but coverage, with 79 tests passed and none
failed, 42 of 46 mutant rows killed and the other four proved equivalent
(rows 36 and 44 among the killed, by the row-request rule that no longer
counts as their kill, see "Mutants"),
and every formal proof passed. Its coverage stage failed because the
excluded default arm of the element-wise operand select was hit (see
"Exclusions"), and the exclusion was dropped. The second run was made on
the tree with that change. It passed every stage in 1,747 s, with 79 tests passed and
none failed, the same mutant and formal results, and the coverage figures
below. In both runs a build of the optimized full-size simulator ran beside
CI at a lower scheduling priority for part of the time, so the wall times
are somewhat above those of an idle machine, and the two runs differ by
215 s.

``make test-top_matmul_util`` was run on the released RTL after the second
run, on the optimized full-size simulator, and passed with 911 checks and
89.53% (49,597 cycles at 166 cycles a second). Its eight products per
cluster took 4,276 to 5,028 cycles each, and each of the last three or four
was issued 165 to 669 cycles after the one before it finished.

The test stage sets the length of the run. Its longest path is the
full-size two-cluster simulator, whose build took 1,377 s and 1,314 s, 1,204 s and 1,159 s of it in
Verilator's own conversion of the full-size design, followed by its longest
test, ``top_ntt_throughput`` (558 s in the first run and 414 s in the
second). The instrumented reduced-size top-level simulator took 773 s and
678 s to build, and every other
simulator less than 400 s. A two-core machine has not been tried.

Rows 9, 36, 39 and 44 were later run alone through ``scripts/mutants.py``,
after the row-request rule of the scratchpad was added to the checkers and
rows 9 and 39 were given their equivalence proofs. Rows 5, 6 and 7, whose
test is ``spm``, were rerun after the scratchpad testbench changed and were
killed again. The whole mutant stage has not been run since.

.. list-table::
   :header-rows: 1

   * - Row
     - Result
     - Caught or proved by
     - Wall time
   * - 9
     - equivalent
     - ``make sby-ntt-row9``
     - 8 s
   * - 36
     - killed, no longer counted
     - ``make test-kxu_reduced``, the row-request rule in ``dbf_kxu_sva``
     - 50 s
   * - 39
     - equivalent
     - ``make eqy-p2u-row39``
     - 1,087 s
   * - 44
     - killed, no longer counted
     - ``make test-xch_reduced``, the row-request rule in ``dbf_xch_sva``
     - 42 s

``make eqy-p2u-row39`` took 266 s when run on its own. The time in the table
was taken beside two simulator builds on a loaded machine.

Rows 8, 22, 24, 36, 41, 42 and 44 moved up one line when the units lost
their wake outputs, and rows 22 and 24 moved again with the element-wise
decode module. Each was run again through ``scripts/mutants.py`` on its new
line. Rows 8, 22, 24, 41 and 42 were killed by their tests, and rows 36 and
44 were proved equivalent again by ``make eqy-kxu-row36`` and
``make eqy-xch-row44``.

Row 44 moved up one more line with the exchange unit's report rule, and
rows 44 to 46 were run again through ``scripts/mutants.py``. Row 44 was
proved equivalent by ``make eqy-xch-row44`` (975 s on a loaded machine),
and rows 45 and 46 were killed by ``make test-xch_reduced``. The first run
of row 45 ended without a verdict, because its simulator build passed the
script's limit of 1,800 s on the loaded machine, and the row was run again
alone.

After ``dbf_spm_sva`` was bound in the top-level testbench, six
reduced-size top-level tests stopped at its hold rule, because the memory
unit and the NTT unit changed or dropped a waiting read request. Once both
units held their requests, every reduced-size top-level test of the test
target (39 of them) was run through its own make target, three at a time,
and all passed, the six among them. The unit tests ``mem_reduced``,
``mem_full``, ``ntt`` and ``ntt_full`` passed with their new cover points
and checks, and mutant rows 8 to 12 and 18 to 21 were run through
``scripts/mutants.py``. Rows 8, 10, 11, 12 and 18 to 21 were killed, and row
9 was proved equivalent by ``make sby-ntt-row9``. The full-size top-level
tests were not run after the change.

After the scratchpad read row and enables and the NTT frame addresses were
spread over registered copies, ``spm``, ``spm_full``, ``ntt`` and
``ntt_full`` passed with the new copy assertions, ``make formal`` passed, and
the mutant rows 4 to 12 of the two units were run again: 7 were killed and
rows 4 and 9 were proved equivalent. A copy of the tree in which the frames
ignore their held word fails ``ntt``, so the stall case of the frame hold is
exercised. Lint of both sizes and ``make elab-reduced`` passed. The
top-level tests of either size and ``make elab-full`` were not run after the
change, because the memory of the shared machine was not free for the
top-level simulator builds during this release.

After the scratchpad's write grants, sleep inputs, network maps and switch
settings were registered, ``spm`` and ``spm_full`` passed with the new test
of a grant in the last idle cycle and the new assertion, and a unit testbench
build at 128 lanes (not a make target) passed all 8,192 affine maps, with
two map copies per stage. A copy of the tree whose sleep controller saw the
claims a cycle late without keeping its state behind failed ``spm`` at that
test. ``make formal-spm_wr_arb`` passed with the arbiter's new inputs, and
mutant rows 4 to 7 were run through ``scripts/mutants.py``: rows 5 and 6 were
killed, and rows 4 and 7 were proved equivalent by ``make eqy-spm-row4`` and
``make sby-spm-row7``. Both lint targets of both sizes passed. No top-level
test of either size was run after the change, because the reduced-size
top-level simulator did not finish building in the time at hand on the
shared machine. ``make elab-reduced`` passed, and ``make elab-full`` was not
run.

With the memory unit's two streams and burst buffers, and its checkers
bound in the top-level testbench, every reduced-size top-level test of the
test target (42 of them) was run through its own make target, two at a time,
and all passed, ``top_mem_failed_store``, ``top_mem_overtake``,
``top_random_chains1`` and ``top_random_chains2`` among them. The eight
memory-unit tests of both sizes passed. ``make formal-mem_order`` and
its 16-cycle bounded check passed, mutant rows 18 to 21 were run through
``scripts/mutants.py`` and killed, and both lint targets of the reduced size
and ``make elab-reduced`` passed. The full-size top-level tests,
``top_matmul_util``, ``make elab-full`` and the full-size lint were not run
on this tree. Before the power-of-two and element-wise units reported a
chained instruction only once its last row had left the chain skid buffer,
the same tree passed ``top_random_chains1`` and ``top_random_chains2`` at
their own seeds (51 and 52), but the ``random_chains2`` test run directly on
the simulator at seeds 61, 65, 68 and 69 ended with buffers that differ from
the model, and at seed 61 with a hung cluster. With that change all four
seeds pass. They are not make targets.

``top_kxu_rate`` (seed 45, 24,199 cycles) and ``top_kxu_rate_long`` (seed
46, 63,994 cycles, at 976 cycles a second on the optimized simulator) passed
at the full size. Their rates include the seed read and the pipeline fill of
the first KEYEXP of each stream, which the longer stream spreads over four
times as many words.

.. list-table::
   :header-rows: 1

   * - ``q``
     - 2 KEYEXPs, cycles
     - 2 KEYEXPs, words a cycle
     - 8 KEYEXPs, cycles
     - 8 KEYEXPs, words a cycle
   * - 65,537
     - 2,356
     - 55.63
     - 9,207
     - 56.94
   * - ``2^31 - 1``
     - 3,414
     - 38.39
     - 13,420
     - 39.07
   * - ``2^30 + 3``
     - 3,709
     - 35.34
     - 14,576
     - 35.97
   * - 1,908,874,355
     - 3,936
     - 33.30
     - 15,498
     - 33.83

``top_matmul_util`` (seed 42) fails its utilization check. The runs below
used the simulator of ``make sim-full-opt`` with the arguments of ``make
test-top_matmul_util``, the last three with the plusargs shown, which set the
buffer sets (``+sets``) and the column blocks (``+blocks``). All results
matched the model. The steady-state column gives the mean issue
interval of the products after the first STORE reached the head of the
memory unit's queue.

.. list-table::
   :header-rows: 1

   * - Program
     - Blocks
     - Cycles
     - Utilization
     - Steady state
   * - 4 sets, LOAD 3 blocks ahead of its product (the test's own)
     - 8
     - 49,003
     - 66.87%
     - a product every 7,843 cycles
   * - 8 sets, LOAD 7 blocks ahead (``+sets=8``)
     - 8
     - 33,939
     - 96.55%
     - not reached
   * - 8 sets (``+sets=8 +blocks=16``)
     - 16
     - 97,304
     - 67.35%
     - a product every 7,827 cycles
   * - 4 sets (``+blocks=16``)
     - 16
     - 111,492
     - 58.78%
     - a product every 7,803 cycles

Each product takes 4,276 cycles from issue to done with nothing beside it
and up to 5,101 cycles beside a STORE, whose aged reads take the read port
from the array. Each later product waits for its LOAD, which the memory unit
generates only after the STORE posted before it (doc/known_issues.rst,
"Stores beside a running product").

The four matrix-product runs and the two key-expansion runs above are the
only full-size top-level runs made with ``dbf_spm_sva`` bound, and no
assertion failed in them.

After the NTT unit began to hold its scratchpad read request until the grant,
``top_ntt_throughput`` (seed 23) and ``top_size_change`` (seed 24) were run
again with the arguments of their make targets on the simulator of ``make
sim-full-opt``, built before the memory unit's reads were boosted. Neither
test moves data through the memory unit while it measures. Both passed.
``top_ntt_throughput`` measured 99.05% (35,662 cycles) and
``top_size_change`` 0.00 cycles per size change (32,183 cycles), at about
290 cycles a second.

After the memory unit's scratchpad reads were boosted, ``mem_reduced`` and
``mem_full`` passed (``mem_full`` with its STORE beside a client that reads
every cycle in 2,207 cycles, against 2,266 alone), and mutant rows 18 to 21
(``scripts/mutants.py run mem``) were all killed. With the boost removed in a copy, the same STORE took
3.83 times as long as alone and ``mem_full`` failed. ``make
lint-verilator-reduced lint-slang-reduced`` passed. The rebuild of the
optimized full-size simulator (``make sim-full-opt``) was stopped unfinished
during its Verilator conversion, and the rebuild of the reduced-size top-level
simulator was stopped unfinished while its testbench classes compiled. Neither
``top_matmul_util`` nor any other top-level test, at either size, was run on
this change.

After the command processor's monitor began to record these issue and done
cycles, 20 reduced-size top-level tests were run again and passed:
``top_matmul_util_reduced`` (71.92%, against 50.33% for the earlier
program), ``top_bconv_util_reduced``, ``top_array``,
``top_kxu_rate_reduced``, ``top_smoke_reduced``, ``top_registers``,
``top_ewise``, ``top_ntt``, ``top_chain``, ``top_memory_order``,
``top_reset``, ``top_soft_reset``, ``top_array_errors``,
``top_array_order``, ``top_p2u``, ``top_keyexp``, ``top_auto``,
``top_qchannel_drain``, ``top_full_rings`` and ``top_axi_errors``. The
other reduced-size tests and the full-size tests of ``make test`` were not
run again.

After the lane inputs of the element-wise, power-of-two and automorphism
units were moved onto registered copies, ``ewu_reduced``, ``ewu_full``,
``p2u_reduced``, ``aut_reduced`` and ``aut_full`` passed with the same
figures as before, and mutant rows 22 to 24 and 39 to 43 were rerun through
``scripts/mutants.py``: seven were killed and row 39 was proved equivalent
by ``make eqy-p2u-row39``. A copy fault planted in a copy of the tree (one
flipped position bit in the automorphism unit, a modulus copy that missed
some loads in the element-wise unit) stopped the unit test at the new copy
assertions. All 39 reduced-size top-level tests were then run through
``scripts/run_tests.sh`` and passed, with the same figures as before (50.33%
and 47.88% array utilization, 0.00% clock-enabled share for the four gated
units). They include the six tests that the known issues list as failing on
the scratchpad hold rule, which passed on this tree. The full-size top-level
tests were not run. There was no full-size unit test of the power-of-two
unit then.

After the cluster was split into the always-on slice and the compute domain
with isolation clamps, and the testbench's power switch began to drive the
domain's outputs with random values while it is off, ``make lint`` and
``make elab-reduced`` passed, and all 39 reduced-size top-level tests were run
through ``scripts/run_tests.sh`` and passed. They printed 91.78% and 47.88%
array utilization and a 0.00% clock-enabled share for the four gated units. ``make synth-split-reduced`` read the split hierarchy, and the
always-on slice alone was synthesized to 867 cells of its own. The full-size
top-level tests, ``make synth-netlists-reduced`` and ``make
synth-cluster-reduced`` were not run on the split hierarchy. With the clamp
of the command processor's events, window count and look-ahead and busy bits
held open in a copy of the tree, ``top_qchannel_drain`` failed on both
clusters: STATUS read a random window count while quiesced, and the clamp
check counted 404 and 604 isolated cycles that differed.

The figures of each test are in the README. At the reduced size the array
utilization tests print 71.92% (matrix product) and 47.88% (base conversion
in split mode), which are not comparable with the full-size targets, and the
gate-share test prints 0.00% for the array, automorphism, key-expansion and
power-of-two units over 32 NTT limbs of 2^8. ``top_gate_share`` printed
0.00% for each of the four units over 32 limbs of 2^16 at the full size, on
the tree before the last changes to the array, key-expansion and
power-of-two units.

The memory unit's testbench takes done reports in the order described under
"Memory unit tests", and ``dbf_invariants_sva`` applies the same rule at the
top level. On this tree
``make test-mem_reduced``, ``make test-mem_interleave_reduced`` and ``make
test-mem_drain_reduced`` passed, and ``make test-mem_order_reduced`` failed as
the known issues list. ``make test-model_check`` passed (812 checks) with
the model's hold on failed stores. Mutant rows 18 to 21 (``scripts/mutants.py
run mem``) were all killed with the relaxed report order. The full-size
memory-unit tests (``mem_full``, ``mem_interleave_full``, ``mem_order_full``,
``mem_drain_full``) and the top-level tests were not run on this tree, because
their simulators were not built in time.

With the ownership rules of the memory engines added to ``dbf_mem_rd_sva``
and ``dbf_mem_wr_sva`` and their proofs added to ``make formal``, the eight
memory-unit tests of both sizes passed. ``mem_full`` printed 32 read and 16
write bursts outstanding on both masters, 1.00 write grants per loaded row
and the STORE beside a reader of every cycle in 2,270 cycles (2,242 alone),
and ``mem_interleave_full`` printed 2,279 cycles (2,272 with bursts returned
whole). ``make formal`` passed in each of its three runs with two jobs (the
first with 2-bit tags and the full-size write proof still in it), and
``make formal-mem_own_write_full`` passed. The planted faults of "Formal
proofs" failed their targets, and in simulation a copy with a reused write
ID stopped ``mem_reduced`` at ``a_write_id_free``. No top-level test was run
with the new rules, because both build slots of the shared machine were held
by other reduced-size top-level builds that had run for more than an hour.
Mutant rows 18 to 21 were not rerun, since no line of the RTL changed.

After the power-of-two sequencer began to read each P2LIFT source row once
and fire its beat for every limb, ``p2u_reduced`` (seeds 1 to 3) and the new
``p2u_full`` passed, with 16.0 and 256.0 words written per cycle and 441
and 21 set-up cycles at both sizes. On a copy of the tree with the earlier
sequencer, which read the source row again for each limb, ``p2u_full``
with ``+in_place_only`` found 477,084 wrong words, all in limbs 1 and 2 of
lifts whose source lay under limb 0 or limb 1, and no wrong recovery. At
the reduced size the copy passed the phase at full grant rate and found 550,
281 and 291 wrong words at 35% on seeds 1 to 3. The
same copy with the new ``a_write_after_read`` stopped at that assertion in
the first in-place lift. ``top_p2u``, ``top_random_chains1``,
``top_random_chains2`` and ``top_chain`` passed, ``make
lint-verilator-reduced lint-verilator-full lint-slang-reduced
lint-slang-full`` passed, and mutant rows 40 and 41 were killed and row 39
proved equivalent. The other reduced-size top-level tests, the full-size
top-level tests, ``make elab`` and the synthesis of the unit were not run
on this change.

With the memory unit's intake held until a failed store's report is taken,
the nine memory-unit tests of both sizes passed, ``mem_interleave_rate_full``
among them with 2,116 cycles against 2,112 with bursts returned whole, and
``mem_full`` and ``mem_reduced`` again printed 32 read and 16 write bursts
outstanding on both masters. The reduced-size top-level tests
``top_mem_load_overtakes``, ``top_mem_poisoned_load``,
``top_mem_failed_store``, ``top_mem_overtake``, ``top_mem_reset_drain``,
``top_memory_order``, ``top_axi_errors`` and ``top_outstanding_reduced``
passed. In ``top_mem_load_overtakes`` the LOAD's record was written at cycle
1,807 and the STORE's at 3,801 on cluster 0. ``make formal-mem_order``,
``make formal-mem_own_read_full``, ``make formal-mem_own_read_reduced`` and
``make formal-mem_own_write_reduced`` passed, mutant rows 18 to 21 were
killed, ``make test-model_check`` passed (812 checks) with error ranges
that fail writes only, and both lint targets of both sizes passed. On a copy
of the tree with the memory unit before the intake hold,
``mem_order_reduced`` stopped at its new case, where the load was taken 27
cycles before the failed store's report and read memory. On a copy with the
memory unit of the single in-order table, ``mem_interleave_rate_full`` took
4,158 cycles against 2,112 and failed, and ``mem_order_full`` and
``mem_order_reduced`` failed where a LOAD that overlaps nothing finished
after a slow STORE (one cycle after it at the reduced size). The full-size two-cluster simulator was not built in the time at
hand, so no full-size top-level test was run, and the top-level tests were
not run on either copy.

The busy read port phase of the element-wise testbench, ``top_ksip_busy``,
``top_chain_gated`` and the chain-empty rules of ``dbf_kxu_sva`` and
``dbf_ntt_sva`` came last. On that tree ``make test-ewu_reduced`` (eight
seeds), ``make test-ewu_alias``, ``make test-ewu_busy_read`` (four seeds) and
``make test-ewu_full`` passed, and both sizes printed 0.500, 0.200 and 0.333
rows per cycle for ADD, KSIP with ACC and KSIP. The busy phase saw 199 to 416
writes granted beside a held read per run at the reduced size and 3,515 at
the full size. Mutant rows 22, 23, 24, 37, 38 and 41 were killed and row 36
was proved equivalent (``scripts/mutants.py run --ids``). A copy was made
whose element-wise writer lets a first-beat KSIP row leave at once, and whose
element-wise and power-of-two writers report a chained producer when its
last row enters the skid buffer. On it seed 1 of ``ewu_busy_read`` stopped
at ``a_write_after_read``. With the error limit raised the same run found 688
wrong words in the DST1 rows, and the full-size simulator of the copy found
156,154 in its busy phase. Seed 1 of ``ewu_reduced`` stopped at
``a_chain_empty`` on the copy. With the new rules, ``make test-kxu_reduced``,
``make test-kxu_full``, ``make test-ntt`` and ``make test-ntt_full`` passed,
and ``make test-p2u_reduced`` passed as well. On the merged tree every reduced-size top-level test of the test target
was then run once (``scripts/run_tests.sh`` with the 50 reduced-size
``top_*`` tests, eight jobs). 48 passed, ``top_ksip_busy`` and the chain
tests among them. ``top_chain_gated`` passed its data and record checks and
failed its check that the power-of-two clock gate closed between pairs, and
``top_power_retain`` stopped at ``dbf_residue_sva`` in an NTT after a power-up
from random compute-domain state (Known issues, "Failing tests").

``top_chain_gated`` was then given its rounds, so that every round ends its
power-of-two work with one P2LIFT pair while other chained pairs run. At its
seed of 72 it passed with 4,000 checks in 27,072 cycles. The power-of-two
gate closed 26 times on cluster 0 (26 rounds, 22,261 cycles) and 28 times on
cluster 1 (28 rounds, 23,681 cycles), 17 and 20 times of them while the
element-wise gate was open. Seeds 1 to 6 passed as well, with 22 to 26
closures per cluster. A copy of the tree was made whose power-of-two or
element-wise writer reports a chained producer when its last row enters the
chain skid buffer, as before that buffer came in, chosen for each run by a
simulator option of the copy. With the power-of-two writer of the copy, seed
72 stopped at ``a_chain_empty`` of ``dbf_p2u_sva`` on cluster 1 at cycle
3,952, in the first round. With the error limit raised, the first round
finished, no instruction of the second round on cluster 1 (seven pairs over
both rings) finished, the assertion failed 39,846 times, and the test
stopped at its 40,000-cycle wait for the records of that round's P2LIFT
pair. Seeds 1, 2, 3, 5 and 6 failed the same way, and seed 4 passed. With
the element-wise writer of the copy, seed 72 stopped at ``a_chain_empty`` of
``dbf_ewu_sva`` on cluster 1 at cycle 13,005. Seeds 1 to 6 stopped at the
same rule, and with the error limit raised seeds 1, 3, 4, 5 and 72 hung at
the wait for a P2LIFT pair, while seeds 2 and 6 passed every data and record
check. On the same copy the earlier stimulus of the test (pairs posted at
random with no wait, seed 72) passed every data, record and assertion check
with the early power-of-two report and failed only its gate check. With the
early element-wise report it stopped at ``a_chain_empty`` of ``dbf_ewu_sva``
at cycle 8,409, and with the error limit raised it passed every data and
record check and failed its gate check. On the mended tree ``top_chain``,
``top_chain_backlog``, ``top_chain_contention``, ``top_chain_gated``,
``top_chain_inplace_ksip``, ``top_chain_rescale``,
``top_gate_share_reduced``, ``top_ksip_busy``, ``top_p2u``,
``top_random_chains1`` and ``top_random_chains2`` then passed
(``scripts/run_tests.sh``). No other test was run on it.

With the ring traffic of master 0 held to its own limits apart from the 32
reads and 16 writes of the transfers, the eleven memory-unit tests of both
sizes passed. In ``mem_ring_full`` and ``mem_ring_reduced`` all six
completion records were sent while a STORE held 16 write bursts of master 0,
four were outstanding at once, and all three fetches were sent while a LOAD
held 32 read bursts there. ``mem_full`` and ``mem_reduced`` again printed 32
read and 16 write bursts outstanding on both masters, and
``mem_interleave_rate_full`` took 2,116 cycles against 2,112 with bursts
returned whole. All 50 reduced-size top-level tests were run. 48 passed, and
``top_power_retain`` and ``top_chain_gated`` failed with their listed
messages. In ``top_mem_load_overtakes`` the LOAD's record was written at
cycle 1,807 and the STORE's first write response came at 3,789 on cluster
0, and ``top_outstanding_reduced`` printed 4 read and 4 write bursts on the
transfer IDs of master 0. ``make lint-verilator-reduced``, ``make
lint-verilator-full``, ``make lint-slang-reduced`` and ``make
lint-slang-full`` passed. No memory proof reads the ring engine or the AXI
checkers, and no mutant row names a line of the ring engine, so neither was
run. On a copy with the ring engine before the change, ``mem_ring_reduced``
stopped because no record was sent while the 16 transfer writes were
outstanding. On copies with five completion writes allowed, with the fetch
buffer's room check removed and with the write engine never taking an ID,
``mem_ring_reduced`` (with the error limit raised) reported
``a_ring_writes``, ``a_ring_read_beats`` and ``a_writes_open`` of
``dbf_axi4_sva`` respectively, each with the matching count of
``dbf_mem_axi_sva``. On a copy whose read engine never takes an ID it
reported only the ID reuse check of ``dbf_mem_axi_sva``, because the
transfer reads did not pass 32. On a copy whose ring fetches use ID 31, a
transfer ID, it reported ``a_reads_open`` and the read count of
``dbf_mem_axi_sva`` and stopped at a wrong fetched beat. On the full-size
two-cluster simulator of this tree ``top_mem_load_overtakes_full`` passed,
with the LOAD's record written at cycle 2,397 and the STORE's first
write response at 3,565 on cluster 0. ``top_mem_poisoned_load_full``, ``top_smoke`` and
``top_outstanding`` passed on it, the last with 32 read and 16 write
bursts on the transfer IDs of both masters. The reduced-size cases
``mem_failed_store``, ``mem_overtake`` and ``mem_reset_drain``, which have no
full-size target, passed when run on it by hand with the seeds of their
targets (``build/top_full/sim +test=NAME``).

``top_mem_late_entry`` passed at the reduced size, with seed 68 and with
seeds 1 to 3. In each of its four sweeps (LOAD and LOAD2D on both clusters)
the load entered after the failed report in the ten rounds whose failed
write was answered 10 to 19 cycles late. From 20 cycles on it entered no
later than the report, 0 to 4 cycles before it in the first five of these
rounds and 11 cycles before it in the other five. The memory unit reported
another instruction in the cycle after every failed report. On a copy of
the tree with ``dbf_mem_pending`` as it was before its copy registers held the
failed store's range and status, ``a_pending_status`` of
``dbf_mem_pending_sva`` stopped the run at cycle 5,988, in the round answered
20 cycles late. With the error limit raised, the five rounds in which the load
entered 0 to 4 cycles before the report failed in every sweep and the other
rounds passed (142 failed checks). In each of those rounds the load sent a
read burst and finished OK instead of with AXI_SLVERR, the STORE2D of its row
finished OK instead of with POISONED, rings 1 and 2 went on, and the model
disagreed with both records. The memory compare at the end found the ten rows
that those STORE2Ds wrote on each cluster.

On the full-size two-cluster simulator of this tree ``top_mem_late_entry_full``
passed in 99.1 s of wall time (16,081 cycles). Its failed write was answered
0 to 4 cycles late in the five rounds in which the load entered after the
report, and 5 cycles late or more in the ten in which it entered no later
than the report. In the rounds in which the load entered 0 to 4 cycles
before the report, the memory unit reported another instruction in the
next cycle. On a full-size simulator of the copy with the earlier
``dbf_mem_pending``, ``a_pending_status`` stopped the run at cycle 5,459, in
the first round in which the load entered no later than the report (the
failed write answered 5 cycles late). On a full-size simulator of this tree
built with an earlier version of the test, which answered the younger STORE2D
10 cycles late and whose other tests are the same,
``top_mem_failed_store_queued_full`` passed
(391.5 s), with the marker's record written 756 and 765 cycles before the
STORE's last response in the LOAD case and 2,248 and 2,253 cycles before it in
the LOAD2D case, and ``top_p2u_overlap_full`` passed (287.5 s).

Gate-level simulation
---------------------

The module netlists of the reduced cluster (``make gate-netlists``, the
synthesis of ``make synth-netlists-reduced`` without its summary) are
simulated in two simulators. Each module of the split is synthesized once, so the
netlist of a unit is the netlist of its own module together with those of
every module below it. ``dv/gate/gate_netlist.py`` puts chosen units into
the RTL cluster. It copies the netlists of their subtrees with every module
name given the prefix ``gate_``, writes a wrapper under the RTL name of each
unit with the unit's parameters and ports, and writes the RTL file list
without the replaced files. Every check that binds to a unit's ports
therefore runs unchanged. The cluster checker and the isolation checks of the
testbench power switch read nets inside the always-on slice and the command
processor, which the netlist does not keep, so they are left out when
``DBF_GATE_NETLIST`` is defined. The scratchpad is not put in, because its
bound checker and the scratchpad backdoor of the testbench read its banks by
name.

The combinational cells are simulated with the platform's own models, read
where the flow installs them. The flip-flops and the clock-gate cell
are modeled in ``dv/gate/dbf_gate_cells.v`` for Verilator, which cannot read
the UDP tables of the platform's sequential models, and with the platform's
sequential models in Icarus. Icarus needs ``-gspecify``, because the
platform's flip-flops take their inputs through the delayed nets of their
timing checks. The register-file macro is simulated by
``dv/gate/fakeregfile_128x64.v``, because the model shipped with the
platform has a single-port interface that does not match its library.

.. list-table::
   :header-rows: 1

   * - Target
     - Simulator
     - Netlist units
     - Check
   * - ``make gate-sim``
     - Verilator, top-level testbench, two clusters
     - ``GATE_SIM_UNITS``: the always-on slice, the modulus table and the
       stream switch
     - ``smoke`` (seed 21): LOAD, NTT, MUL, INTT and STORE on both clusters,
       compared with the model
   * - ``make gate-reset``
     - Icarus, one cluster, every flop, latch and macro word starting at X
     - one run per group of ``GATE_RESET_GROUPS``
     - every control output known in the 64 cycles after a 20-cycle reset
   * - ``make power``
     - Verilator, as ``make gate-sim``
     - as ``make gate-sim``
     - doc/pmr.rst, "Power"

Verilator is used for the top-level test because the top-level testbench
(classes, the DPI-C reference model, concurrent assertions) runs only there.
It is a two-state simulator and starts every flop from a random value
(``+verilator+rand+reset+2``), so the start from X is checked in Icarus.

Size of the netlist simulators
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator elaborates one scope for every instance, so its memory follows the
leaf cells placed, not the cells of each distinct module. The figures below
were measured on the shared machine at a load average of about 25.

.. list-table::
   :header-rows: 1

   * - Build
     - Leaf cells
     - Time
     - Peak memory
   * - Verilator, ``dbf_mont_mul`` alone
     - 18,498
     - 56 s conversion, 157 s C++ at -O1
     - 0.40 GB
   * - Verilator, ``dbf_cp_window`` alone
     - 36,770
     - 65 s conversion, 224 s C++ at -O1
     - 0.74 GB
   * - Verilator, NTT unit alone
     - 1,665,068
     - stopped by a 4.4 GB limit after 29 s of conversion
     - over 4.4 GB
   * - Verilator, two clusters with the always-on slice, command processor,
       scratchpad, NTT, element-wise unit, modulus table and stream switch
     - 2 x 2,475,145
     - stopped after 58 s of conversion
     - 7.7 GB and rising
   * - Verilator, two clusters with the always-on slice, command processor,
       modulus table and stream switch
     - 2 x 391,461
     - stopped after 31 minutes of conversion, out of a 4.7 GB address
       space limit
     - 3.2 GB resident
   * - Verilator, two clusters with ``GATE_SIM_UNITS``, flip-flop pins
       recorded for ``make power``
     - 2 x 137,943
     - 294 s conversion, 584 s C++ at -O0 with two jobs, 903 s in all,
       and 602 s when rebuilt with part of its C++ in the compiler cache
     - 3.70 GB
   * - The same, with the pins of every cell recorded
     - 2 x 137,943
     - stopped after 134 s of conversion, out of a 6 GB address-space limit
     - 5.99 GB
   * - Icarus, ``dbf_cp_window`` alone
     - 36,770
     - 29 s compile, 38 s run
     - 1.54 GB compile, 0.60 GB run
   * - Icarus, ``dbf_kxu_sampler`` alone
     - 162,103
     - stopped after 84 s of compile
     - over 4.4 GB

The whole reduced cluster has 5,592,468 leaf cells, and a two-cluster test
twice that. The NTT unit alone needed more than 2.6 kB per leaf cell in
Verilator, which puts the two-cluster netlist above 29 GB, and the Icarus
compiles of ``make gate-reset`` took 17 to 27 kB per leaf cell, which puts
one cluster at 95 to 150 GB. Neither fits the 23 GB of this machine, so the
whole netlist is not simulated (doc/known_issues.rst).

Results
~~~~~~~

``make gate-sim`` passed on the final build (``JOBS=2``). The ``smoke``
test (seed 21) made 312 checks on the two clusters in 2,828 cycles with no
failure, at 506 cycles a second.

``make gate-reset`` runs one cluster in Icarus from X in every flop, latch
and macro word, with the cluster's inputs idle (no valid, every ready high,
``qreqn`` high) and every data input at X. It holds ``rst`` for 20 cycles
and checks the 24 control outputs of the cluster (every AXI4-Lite, AXI4 and
exchange valid and ready, ``irq``, the Q-channel and the power-switch
requests) in each of the 64 cycles after. It also counts the unknown bits of
the data outputs, which may stay unknown while their valid is low, and
prints every output port of each netlist unit that was unknown in any of
those cycles. A run passes when every control output of the cluster is known
in every cycle. The units left as RTL start from X too, but RTL hides some
unknowns that a netlist shows, so a unit counts as covered only in the group
where it is a netlist.

.. list-table::
   :header-rows: 1

   * - Group
     - Netlist units
     - Leaf cells
     - Compile
     - Result
   * - ``aon``
     - always-on slice
     - 53,738
     - 34 s, 0.98 GB
     - passed
   * - ``small``
     - scratchpad, stream switch, modulus table, automorphism unit
     - 135,778
     - 80 s, 3.42 GB
     - passed
   * - ``xch``
     - exchange unit
     - 38,073
     - 33 s, 1.03 GB
     - passed
   * - ``tops``
     - own cells of the NTT, array, power-of-two, element-wise and
       key-expansion units, their children as RTL
     - 84,879
     - 41 s, 1.70 GB
     - passed
   * - ``mem``
     - memory unit
     - 148,367
     - 93 s, 2.57 GB
     - passed
   * - ``cp``
     - command processor
     - 253,518
     - 104 s, 6.76 GB
     - passed

Each run took under a minute in ``vvp``. Every cluster control output was
known in every checked cycle. Inside the cluster, three unit outputs that
act as controls were unknown after reset:

* ``m_chain_valid`` of the stream switch, in 60 of the 64 cycles. The switch
  indexes its route table by the head of a route queue, whose data is not
  reset, and the skid buffer's valid register takes the unknown result. Every
  route is idle, so the value in silicon is 0, and the RTL hides the unknown
  in the skid buffer's ``if``. The netlist does not leave reset with this
  output known.
* ``lookup_loaded`` of the modulus table, in 61 of the 64 cycles, because
  the lookup index from the units is not reset.
* ``m0_axi_bready`` and ``m0_axi_rready`` of the memory unit, in the first 3
  cycles, because they are decoded from the response IDs, which are unknown
  in those cycles.

Every other unknown unit output is data, an index or an identifier that its
valid qualifies.

Choices where the specification is silent
-----------------------------------------

* A FETCH_ERROR record is left out of the SEQ density check. SEQ counts the
  instructions that entered the window, and a fetch error lets none enter, so
  the next instruction takes the next number.
* Instructions that reach the window from a fetch that was in flight when
  their ring halted may appear with any status, and are matched to the ring
  in order like any other.
* After a reset in mid-traffic the records written before it are only
  matched to their rings. Their data is not compared, because the reset may
  drop older instructions whose effects the younger ones depended on. The
  model is reset and its memory image is reloaded from the memory model
  before the clean traffic.
* SLVERR and DECERR regions are applied per beat. A write burst with an
  error response leaves memory unchanged.
* A load takes the error of an older overlapping store that fails when it
  entered the window before the store left it, which depends on timing that
  the model does not see. A test that arranges this tells the model while it
  replays those loads, and the model then keeps the range of each failed
  store and gives every later overlapping LOAD, LOAD2D or MODLOAD that
  store's status and poison. ``top_mem_failed_store_queued`` also checks the
  timing it arranged, from the SEQ fields and from the record cycle of a
  younger marker. ``top_mem_late_entry`` takes the timing of each round from
  the command processor's preview and memory done ports and tells the model whether the
  load entered in time. Elsewhere the model does not keep the ranges.
* A SEND whose receiver is reset in the middle of the transfer may finish
  with OK, when its clear-to-send arrived before the reset, or with
  XCH_TIMEOUT. Either is accepted, and the model is told which one happened.
* Receives are posted before the sends that feed them, so that a one-way
  transfer does not depend on how the rings interleave. The redistribution
  posts receive, send, receive, send in one ring of each cluster. The unit
  runs one SEND and one RECV side by side and holds later instructions
  behind a waiting one of the same kind, so two receives ahead of two sends
  on both clusters would wait for each other until they time out.
* Each transfer tag is used once per receiver, except in the stale
  clear-to-send case, because a receive that times out leaves its
  clear-to-send at the sender.
* The reduced row space has 256 rows, so MATMUL at K = 256 or 4,608 cannot
  hold its sources there. The reduced tests use the largest K that fits
  (248), and the K = 4,608 bound is run by ``top_array_errors_full``.
* The matrix-product stream keeps B block after block in memory, so each
  block is one limb image, and cycles through 8 distinct blocks. C is stored
  to a new address for every block, because a store over an older one waits
  for it.

Not run
-------

* Coverage of the full-size unit tests, whose simulators are built without
  instrumentation.
* ``cp_random``, ``cp_reset``, ``msa_array`` and ``msa_array_mid`` with
  coverage. They are instrumented by ``COVERAGE=1`` like the others, but the
  coverage figures in the table above do not include them.
* The plain build of the reduced-size top level for the cost comparison,
  which had not finished.
* The full-size measurements of ``make long`` run outside CI. Of them,
  ``top_matmul_util`` (seed 42) and ``top_kxu_rate_long`` (seed 46) were
  run after the memory-unit and NTT request holds, ``top_bconv_util``
  (seed 43) before them, and ``top_gate_share``, ``top_array_errors_full``
  and ``util-matmul-full`` were not.
* The full-size top-level tests of the test target (``top_smoke``,
  ``top_corner_moduli``, ``top_ntt_throughput``, ``top_size_change`` and
  ``top_outstanding``) after the memory-unit and NTT request holds. Their
  simulator could not be built, because other builds held the machine's
  memory.
* The full-size two-cluster simulator converted without the gate pass, past
  its conversion, and every full-size top-level test on it. The full-size
  build before the change ran out of memory in its conversion, so neither
  whole build time is known on this machine.
* The whole reduced netlist in ``make gate-sim``, ``make gate-reset`` and
  ``make power``, for the memory figures under "Gate-level simulation".
  The NTT, array, power-of-two, element-wise and key-expansion units were
  never simulated as whole netlists, and the command processor, scratchpad,
  NTT and memory units not in the top-level test.
* ``top_p2u_in_place``, the full-size top-level test of the power-of-two
  destinations over a source limb, on the released tree. It passed once on a
  simulator built before the memory unit's last change.
* Mutant row 37 against ``kxu_full``, its test as first drawn, and row 38,
  whose test ``kxu_full`` is a full-size build, in the run of the table
  described under "Mutants".
