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

Formal proofs
-------------

``make formal`` runs SymbiYosys on the library FIFO and skid buffer, the two
scratchpad arbiters and the chain-stream switch, each at the smallest size at
which requests collide. Each module sits in a small SystemVerilog harness in
``dv/formal`` that starts in reset, drives every input freely (reset included,
so it may rise in any later cycle) and compares the module with a reference
written from its description: a queue of words for the FIFO, the skid buffer
and the switch outputs, route queues for the switch, and wait counters for the
arbiters. Registers without reset start at arbitrary values. The harnesses use
immediate assertions, because the slang front end of Yosys passes only those
and single-expression property assertions to the prover.

Every proof uses the PDR engine of ABC, so a pass holds in every reachable
state and has no depth. A proof is stopped after 300 seconds and an undecided
or failed proof fails the target. The wall times below are from one run of
``make formal`` on a shared machine, which took 26 seconds in all.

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

The same rules are written as concurrent assertions for simulation. The
FIFO and skid rules extend ``dbf_fifo_sva`` and ``dbf_skid_sva``, which every
unit test that loads the library checker runs. The arbiter rules are in
``dbf_spm_wr_arb_sva`` and ``dbf_spm_rd_arb_sva``, run by the scratchpad
tests, and the switch rules are in ``dbf_stream_switch_sva``, run by
``stream_switch``.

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
* The scratchpad as a whole, the command processor and the datapath units.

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

Not run
-------

* The 72-bit accumulator invariant, the array, key-expansion, power-of-two,
  automorphism and exchange instructions, because those units are not in the
  build. Their opcodes are checked only for the status they end with.
* The coverage and mutant targets are outside this plan.
