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
       follows ``pwr_down_req`` on ``pwr_down_ack`` after 24 cycles.
   * - scratchpad backdoor
     - A module bound into ``dbf_spm`` reads ``g_bank[b].u_bank.mem[row]`` for
       the rows a test compares.
   * - clock-gate probe
     - A module bound into every ``dbf_clock_gate`` records, under the name of
       the gate instance, the cycles in which its ``enable`` input is high
       while a test asks for it.
   * - sleep probe
     - A module bound into ``dbf_spm`` watches ``bank_asleep``, the wake pulses
       and the request and grant bits. It records the idle cycles before each
       bank falls asleep, every request presented while a bank it claims is
       asleep or still waking and the cycles that request waits for its grant,
       and the wake pulses that find sleeping banks.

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
       writes outstanding, no response without a request, no valid while in
       reset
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
       issued and unfinished at once, both halves of a chained pair are taken
       in the same cycle, a MODLOAD runs alone, no slot is issued twice, every
       report matches an issued slot, and each unit reports in issue order
   * - ``dbf_residue_sva``
     - ``dbf_ewu`` and ``dbf_ntt``
     - every word written to the scratchpad or streamed to a chained consumer
       lies in ``[0, q)`` of the instruction's modulus

The two halves of a chained pair are the producer (``chain_out``) and the
consumer (``chain_in``) taken in the same cycle, and they are not checked
against each other. A half taken alone is an error, and it is then paired
with the next opposite half so that later checks stay meaningful.
Memory order is not part of this checker, because a load may issue once the
older store has received its last response, before the store reports. It is
checked by data instead: the memory model applies a write only when its
response is sent, so a load that overtakes an overlapping store reads old
data and differs from the model. The 72-bit
accumulator bound has no checker yet, because the systolic array is not in
the build, and it is listed as not run.

The reset checks allow one cycle after ``rst`` rises for registered outputs
to clear, because every output is registered and the synchronizer asserts at
once.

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
       destinations, the array, power-of-two, automorphism and exchange
       opcodes, and two illegal pairs (NTT into NTT, unequal sizes) that must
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
       peak number of outstanding bursts per master
   * - ``top_outstanding_reduced``
     - reduced
     - 64 LOADs and 64 STOREs of the smallest limbs with no back-pressure,
       checked against the model, with the peak outstanding bursts per master
       printed but not checked, because the target is set for the full size
   * - ``top_keyexp``
     - reduced
     - KEYEXP with moduli 65,537, 2^31 - 1, 2^30 + 3 and a random prime, keys,
       digits and limbs of zero, all ones and random, at the smallest and largest
       size; the first eight words of row 1 of one limb against Python's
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
       through each reset and taken in its first cycle; packets from cluster 2
       to cluster 3 passing both clusters unchanged and in order throughout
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
       the work finishing after the request is withdrawn
   * - ``top_bank_sleep``
     - reduced
     - every bank asleep after 1,300 idle cycles, each one after 1,024 to 1,026
       cycles without a claim; MUL, NTT and a LOAD after sleep, checked against
       the model, with no request waiting more than the 4-cycle wake time and
       at least one wake started by a unit ahead of use; no bank asleep with
       CTRL.SLEEP_ENABLE clear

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
     - peak outstanding bursts seen by the memory model on each master
   * - array, automorphism, key-expansion and power-of-two units clock-enabled
       on under 1% of cycles during an NTT-only stream
     - ``top_gate_share``
     - the ``enable`` inputs of ``u_msa_gate``, ``u_aut_gate``, ``u_kxu_gate``
       and ``u_p2u_gate`` over 32 limbs of 2^16, NTT and INTT alternating over
       three moduli, from the doorbell to the last report of the NTT unit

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
     - ``dbf_axil_sva``
   * - multi-beat exchange packet, stalled beat
     - ``dbf_axis_sva``
   * - Q-channel accept, deny and power-off
     - ``dbf_qchannel_sva``
   * - chained pair issued, two instructions in flight
     - ``dbf_invariants_sva`` (``c_pair``, ``c_overlap``)
   * - every status code of the status table that this build can produce
     - ``top_decode_errors``, ``top_axi_errors``, ``top_chain``
   * - every element-wise opcode and both transforms at every size
     - ``top_ewise``, ``top_ntt``
   * - AUTO in both forms with k of 1 and 2N - 1, KEYEXP at both ends of the
       modulus range, KEYEXP chained into KSIP
     - ``top_auto``, ``top_keyexp``
   * - XCH_TIMEOUT on a SEND and on a RECV, a stale clear-to-send, a transfer
       cut by a compute-domain reset
     - ``top_xch_transfer``
   * - bank sleep entered, a request meeting a sleeping bank, a wake pulse
       ahead of use
     - sleep probe, ``top_bank_sleep``

Build cost
----------

The reduced-size two-cluster simulator takes 4 to 7 minutes to build with
two compile jobs on a shared machine, and each reduced-size test then runs
in seconds. The full-size two-cluster simulator spends 5 to 11 minutes in
Verilator itself and produces about 205 MB of C++ in 232 files, even with
the per-lane modules kept out of line. Its C++ compiled at about seven
files in five minutes with two jobs, which puts the whole build near two
hours, far over the ten-minute budget of the test target.

Results
-------

At this landing all 17 reduced-size tests pass on their fixed seeds, and
together they simulate in about 13 seconds. At the reduced size the peak
outstanding bursts are 5 reads and 6 writes on master 0 and 2 of each on
master 1, because short transfers leave little to overlap. The full-size
tests (``top_smoke``, ``top_corner_moduli``,
``top_ntt_throughput``, ``top_size_change`` and ``top_outstanding``) have
not run, because their simulator has not been built to completion, so the
three stated targets are not yet measured at the full size.

The tests of the key-expansion, automorphism and exchange units and of the
power features ran at the reduced size against the units as first merged.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Figures
   * - ``top_keyexp``
     - pass
     - the eight words of the hashlib row match in the design and the model
   * - ``top_auto``
     - pass
     -
   * - ``top_xch_transfer``
     - fail
     - the RECV reissued after the receiver's SOFT_RESET never finishes when
       that reset follows the XCH_PROTOCOL case, while every earlier case
       passes
   * - ``top_xch_transfer_late_reset``
     - pass
     - every case, including the receiver's reset after clean traffic
   * - ``top_gate_share_reduced``
     - pass
     - 0.00% for each of the four units over 32 limbs of 2^8
   * - ``top_qchannel_drain``
     - pass
     -
   * - ``top_bank_sleep``
     - pass
     - sleep 1,025 cycles after the last claim, at most 2 cycles of wake seen
       by a request, 2 wakes started ahead of use, 1 request meeting a waking
       bank

``top_gate_share`` passes at the full size with 0.00% for each of the four
units over 32 limbs of 2^16, in a run of 14 minutes. The full-size simulator
with every unit in the build took 29 minutes to
build on a loaded machine, after a first attempt was stopped by the host
when memory ran out during Verilator's own pass.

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

Not run
-------

* The 72-bit accumulator invariant, and the array and power-of-two
  instructions beyond their decode status.
* The coverage, formal and mutant targets are outside this plan.
