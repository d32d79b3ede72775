Known issues
============

This is the one list of failing tests, missed targets, features not yet
built and weaknesses known from tests or analysis. Each line gives the
reason. The test runner reads the names of known failing tests and surviving
mutants from ``dv/known_failures.txt``, which must agree with this list.

Failing tests
-------------

The tests below check the memory order of the contract (cluster interface,
"Ordering and hazards" and "Memory transfers"), which the memory unit of this tree
does not yet follow. It generates and reports loads and stores in one stream
in issue order, a load released by a failed overlapping store reads memory
and finishes OK, and each read beat interleaved with another burst takes its
own scratchpad write grant.

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``mem_order_reduced``
     - A LOAD that overlaps nothing reports one cycle after the slow STORE
       ahead of it (``make test-mem_order_reduced``), where it must report
       first.
   * - ``mem_order_full``
     - The same order at the full size. The LOAD behind the slow STORE
       finished at cycle 22,722, after the STORE at 17,324
       (``make test-mem_order_full``).
   * - ``mem_interleave_full``
     - A 2^16 LOAD takes 4,139 cycles with read beats interleaved against
       2,271 with whole bursts, above the 2,498 allowed (1.10 times)
       (``make test-mem_interleave_full``).
   * - ``top_mem_failed_store``
     - The LOAD released by the failed STORE reads memory and finishes OK
       instead of taking AXI_SLVERR, on both clusters
       (``make test-top_mem_failed_store``).
   * - ``top_mem_overtake``
     - The LOAD that overlaps nothing is reported after the slow STORE, on
       both clusters (``make test-top_mem_overtake``).

Features not yet built
----------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - make pnr over every listed block
     - Written, and run on a few blocks only. The reduced cluster (5.65 million cells) is far beyond one layout run, so ``make pnr`` lays out the blocks listed in ``syn/pnr.mk`` one at a time. Of the 28 listed, five have been laid out clean (doc/synthesis.rst, "Layout"), and three (``xch_fwd``, ``mem_shim``, ``cp_pair``) failed in their first run in the timing repair after clock-tree synthesis, at the resizer's buffer limit, for a reason not yet looked into. ``dbf_cp_poison`` was first run with its full-size default of 1,024 buffers (34,863 cells) and was killed for lack of memory in detailed routing at 12.9 GB with 20,675 open violations; the list now gives it the reduced buffer count, and it has not been run again. Gate-level simulation, the reset check from X and the power figures are not written.
   * - make gate-sim, make gate-reset and make power
     - Not written. They need a synthesized netlist of the whole reduced cluster, which takes the module synthesis of ``make synth-netlists-reduced`` (5,652,512 cells) and was not run on the split hierarchy. A netlist of this size has not been tried in a gate-level simulator with the ASAP7 cell models and the macro models. Linking the same netlist whole in OpenSTA took 18.0 GB (Synthesis, "Reduced size"), which is most of the machine. No build time or memory has been measured for either simulator, so the feasibility of a two-cluster test and of a start from X is unknown. The start from X needs a four-state simulator such as Icarus, because the cell models' flip-flops are user-defined primitives whose X state a two-state simulator cannot hold.
   * - make synth at full size on this tree
     - Run to its end once, on the tree before the scratchpad's register copies, the lane queues behind the RAM wrapper and the split into two power domains: 91,305,007 cells and no negative slack, worst 32.2 ps in the command window's leave choice and 50.4 ps between units at the top level (doc/synthesis.rst, "Full size"). It has not been run on this tree, which changes the scratchpad, the lane units and the top level.

Missed or unmeasured targets
----------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - MAC utilization of the whole matrix product at the top level, full size
     - Not shown. ``make test-top_matmul_util`` measures 89.53% over the first 8 of the 256 column blocks, with the first four products back to back. Each of the last three or four products is issued 165 to 669 cycles after the one before it finishes, behind its LOAD, so the steady state is about 5,000 cycles a block against 4,096 at full use, about 82%, which would miss 85% over the whole product. ``make util-matmul-full`` (about 2 million cycles) has not been run.
   * - Quiesced power under 5% of NTT-busy power (OpenSTA report_power with post-synthesis activity)
     - Not measured, because no reduced-size netlist has been simulated for activity (``make power`` is not written).
   * - Synthesized netlist passes one top-level test, and leaves reset with every control output known from X in Icarus
     - Not shown, because ``make gate-sim`` and ``make gate-reset`` are not written.
   * - Timing at 2.5 ns
     - Shown for the whole full-size cluster only on the tree before this release's scratchpad, lane-unit and top-level changes, where ``make synth`` met 2.5 ns by 32.2 ps (doc/synthesis.rst, "Full size"), and not on this tree. The issue stage of the command processor missed by 165.9 ps at the full size (total -1,179.5 ps, ``make synth-unit-full``), a logic path from the head of one unit's issue queue through the window's partner lookups, the pair compare and the round-robin select to the pop of another unit's queue. The issue stage now keeps each queue head in a register with its partner, and synthesized alone at full size it meets 2.5 ns by 1,254.1 ps between registers and by 444.9 ps through the port budgets (``make synth-cp_issue``). The whole full-size command processor, split at its own modules and linked without buffer trees (``make synth-cp``), meets 2.5 ns with no negative slack, and its worst path (30.3 ps) is the window's leave choice. The whole reduced cluster missed by 205.0 ps without buffer trees (``make synth-cluster-reduced`` before the fan-out buffering), through the unbuffered compute-domain reset net into the power manager's clock-gate ready logic. With buffer trees in every module the whole reduced cluster meets 2.5 ns by 171.8 ps (``make synth-cluster-reduced``), its worst path running from an issue queue into the command window's ready bits. The full-size NTT, scratchpad, power-of-two, element-wise and automorphism units meet 2.5 ns with their subtrees (655.5 ps at worst), and the full-size paths between units, the array unit and the top level have not been timed. All figures are without placement, with buffer trees built by the flow in place of those of placement. Reset nets are a false path (doc/synthesis.rst). These timing runs were made on the tree before the scratchpad, NTT, element-wise, power-of-two and automorphism units were given their register copies (``make synth-spm``, ``make synth-ntt``, ``make synth-ntt_frames``, ``make synth-ewu_fanout``, ``make synth-p2u_fanout``, ``make synth-aut_fanout``) and before the queues of the last three were moved behind the RAM wrapper, and have not been repeated since.
   * - Full-size array figures after the lane queues moved behind the RAM wrapper
     - Not measured again. ``make test-msa_full``, a long target outside CI, has not been run since the array sequencer's copies and the feeder's reader changed. The element-wise, key-expansion and automorphism unit figures at full size were printed again by ``.ci/run`` on this release and are unchanged (``make test-ewu_full``, ``make test-kxu_full``, ``make test-aut_full``).
   * - CI on a two-core machine
     - Not tried. On eight cores ``.ci/run`` took 1,038 s (doc/verification.rst, "Results").

Mutants
-------

The table ``dv/mutants.tsv`` holds 46 deliberate test bugs. Rows 1 to 30
were drawn across the units built first, rows 31 to 43 across the array,
key-expansion, power-of-two and automorphism units, and rows 44 to 46 across
the exchange unit. No row is waived and ``dv/known_failures.txt`` lists no
mutant. Seven rows rest on the equivalence proofs below, and the other
thirty-nine are killed by their tests. Row 7 became equivalent when the
scratchpad's sleep controller took its enable from a reset copy, and it is
proved so by ``make sby-spm-row7``.

.. list-table::
   :header-rows: 1

   * - Row
     - Proof
     - Limit of the proof
   * - 4
     - ``make eqy-spm-row4``
     - The write arbiter is proved at 16 lanes only. The full size rests on
       the loop that assigns every bit of the aged grant before reading it.
   * - 7
     - ``make sby-spm-row7``
     - The scratchpad sleep controller behind the reset copy of its enable,
       proved with 2 banks and 16 idle cycles (doc/spm.rst).
   * - 9
     - ``make sby-ntt-row9``
     - The mutant writes the position table more often, and the rows differ
       while a build is under way or after one cut short. The proof covers
       only indices whose build has ended. That no transform reads an index
       before then, because issue is held while the tables are busy, is taken
       from the RTL and is not proved. The proof runs at 16 lanes with two
       moduli and the multiplier product left free.
   * - 35
     - ``make eqy-msa-row35``
     - Proved for four columns. The faulty line exists only in a pair whose
       delay is zero, where the delay line is a wire, so the size does not
       change the result.
   * - 36, 44
     - ``make eqy-kxu-row36``, ``make eqy-xch-row44``
     - The scratchpad is proved at 4 lanes and 4 rows with its banks as
       black boxes. That the unit's read-request mode, ``k`` and ``c`` are
       constants and that the cluster wires them only to the scratchpad is
       taken from the RTL.
   * - 39
     - ``make eqy-p2u-row39``
     - None. The set-up engine has no parameters.

Row 8 is caught only by a bound assertion on the frame-ring head, because the
frame RAM addressing wraps the out-of-range head back onto the same rows.

The rule that a row-mode scratchpad request leaves ``k`` and ``c`` at zero
(doc/spm.rst, "Access modes") and its assertions in ``dbf_spm_sva``,
``dbf_kxu_sva`` and ``dbf_xch_sva`` were added after rows 36 and 44 had
survived, while row 36 was waived and row 44 was listed as a known survivor.
The rule stays in the checkers, but its failure is not counted as the kill of
either row, and both now rest on their equivalence proofs.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Detail
   * - Chained P2LIFT reported before its last row leaves
     - The power-of-two unit reports a chained P2LIFT done when its last row enters its own chain skid buffer. If the stream switch cannot take that row at once, because an older route still drains, and the unit's clock then gates for lack of work, the row stays in the skid, and the switch takes it again in every cycle with ``last`` low. A later chained NTT can then start its pass one on these rows instead of its own producer's, and the window never drains. This was traced in ``top_random_chains1`` (seed 51) with a memory unit whose loads and stores run on two streams, and no test of this release runs into it. The fix is to report a chained instruction only when its ``last`` row leaves the skid, with an assertion that the unit holds no chain row once every instruction is reported. The element-wise unit reports its chained instructions in the same way and has not been checked.
   * - Cell count
     - The full-size cluster synthesizes to 91,211,503 cells (``make synth-netlists-full``), with the NTT unit at 34.5 million, the array at 24.9 million, the power-of-two unit at 18.6 million and the element-wise unit at 6.1 million, against the plan's estimate of 13 million. The whole reduced cluster synthesizes to 5,652,512 cells (``make synth-netlists-reduced``), with the NTT unit at 1.66 million, the array at 1.38 million, the power-of-two unit at 1.21 million and the element-wise unit at 0.40 million, against the plan's estimate of about 800,000.
   * - NTT twiddle multipliers
     - The plan's figure of at most L multipliers for the twiddles is exceeded. The NTT unit uses ``max(2^h, L / 2^(h+1))`` per layer, 480 at full size, because the first inverse layer and the last forward layer each need ``L/2`` distinct twiddles per beat in a fixed layer order.
   * - NTT after a modulus load
     - The NTT unit builds its own twiddle tables after every MODLOAD and holds issue meanwhile, 2,359 cycles at full size. The first NTT after a power-up waits for the same rebuild when a build was cut short.
   * - Memory reads interleaved beat by beat
     - When a slave interleaves read data of different IDs beat by beat, each beat needs its own scratchpad write grant, and a full-size 2^16 load takes about 4,150 cycles instead of about 2,300.
   * - Stores beside a running product
     - Before the memory unit's scratchpad reads were boosted, they ranked last among the clients, while the array reads one scratchpad row in every step of a product. A STORE that ran beside a product then got a row only when its request reached the age limit of 64 cycles, about 62 cycles a row, and every LOAD posted after it waited too, because the memory unit generates bursts and reports in issue order. In ``make test-top_matmul_util`` the first STORE (128 rows) finished 5,414 cycles after the LOAD ahead of it while products ran, against about 1,470 cycles with the array idle. Every row read of the memory unit is now boosted (doc/mem.rst, "Write bursts"), and ``make test-mem_reduced`` and ``make test-mem_full`` pass with the new rate check on the write engines. With the boost ``make test-top_matmul_util`` measures 89.53% on the released RTL, against 66.87% before. Every test of the test target passed with the boost in ``.ci/run``, where the reduced-size matrix-product stream (``make test-top_matmul_util_reduced``) rose from 71.92% to 91.55%. At the reduced size, where a row is one AXI beat, the boosted reads of a STORE can take the read port in every cycle, so the other clients are then held back until the age limit of 64 cycles, and no test measures that case. The second limit remains: the top-level memory model interleaves read beats of different bursts, each interleaved beat then takes its own scratchpad write grant, and a full-size LOAD there takes 3,650 to 4,800 cycles, about as long as a product (4,276 cycles). A LOAD and the STORE of one block together may therefore still exceed one product.
   * - Reduced-size 2-D transfers
     - A reduced-size row is 64 bytes, so 2-D transfers there use one-beat bursts, below the eight-beat minimum that holds at full size.
   * - Partial overlap
     - A destination that partly overlaps a source is undefined in the hardware, while the reference model gives a defined result. Tests do not generate it.
   * - Array output buffer
     - Each array output buffer holds 128 rows at full size, against about 120 rows in flight on the base-conversion stream, so a longer core latency would stall the sequencer.
   * - Array step latency
     - The sequencer's step controls pass through three register stages to keep every control net at 32 loads or fewer, which adds two cycles of fill to each array instruction. The reduced top-level figures fell from 50.41% to 50.33% (matrix product, on the earlier program that posted each block's LOAD behind the STORE before it) and from 47.96% to 47.88% (base conversion). The full-size unit figures are unchanged. The core takes its step controls from the first of these stages, two cycles ahead of the data, so its own copies add no latency.
   * - Lane latency of the element-wise and power-of-two units
     - Their lanes act one cycle after the row control, behind the copies that keep every lane input at 32 lanes or fewer, so every element-wise row and power-of-two beat takes one cycle more from fire to the result queue (12 and 25 cycles). No rate depends on it, and the unit tests measure the same rates as before. The automorphism unit takes its copies from the tag a stage early and adds no cycle. The RAM reads of the queues behind the RAM wrapper add one more cycle per queue, two in the element-wise and power-of-two units and one in the automorphism unit, again with the same rates in the unit tests.
   * - Queue fan-out in the element-wise, power-of-two and automorphism units
     - The queues between the scratchpad and the lanes are ``dbf_ram_fifo`` instances, whose rows are kept behind the RAM wrapper and map to register-file macros at full size. A queue row of about 8,200 bits spans 129 macros of 128 rows, of which a queue uses 4 to 12, so the five queues take 645 macros at full size, and the read enable, read address, write enable and write address of each queue still reach 129 macro pins. In the power-of-two unit the port ``s_rd_rsp_valid`` also selects between read data and a chained row on every data bit of the operand queue input (8,210 loads, ``make synth-p2u_fanout``). The largest register fan-out of the element-wise and power-of-two units is now ``skid_valid_reg`` of the chain skid buffer, which selects and enables both 8,193-bit entries (16,387 loads through the buffers of synthesis, ``make synth-ewu_fanout`` and ``make synth-p2u_fanout``). The lane operand registers of the element-wise and power-of-two units add 16,384 and 8,192 flops at full size. None of these nets has been checked after placement.
   * - Library checkers at the top level
     - The top-level testbench does not compile ``dv/checkers/dbf_lib_sva.sv``, so the checkers of ``dbf_copy_reg``, ``dbf_ram_fifo``, ``dbf_fifo`` and ``dbf_skid`` run only in the unit testbenches. The lane-copy checks that the automorphism and power-of-two checkers made at the top level were dropped in favour of the library checker, and so no longer run there.
   * - Enable fan-out after mapping
     - A register copy in the array core enables at most 32 bits, but ASAP7 has no enable flip-flop or 2:1 multiplexer, so each enabled bit becomes two gates and a copy reaches up to 66 gate inputs (``make synth-msa_array``), which synthesis buffers. Inside the PE and the edge reducer one stage valid enables a whole stage and reaches up to 133 and 155 gate inputs. None of these has been checked after placement.
   * - Top-level tests after the scratchpad and NTT copies
     - The copies of the scratchpad read row and enables and of the NTT frame addresses, join select and output pass flag passed the unit tests of both sizes, but no top-level test of either size has been run with them, because the machine's memory was not free for the top-level simulator builds during this release (doc/verification.rst).
   * - Top-level tests after the scratchpad control registers
     - The registered write grants, sleep inputs, network maps and switch settings of the scratchpad passed ``spm`` and ``spm_full``, but no top-level test of either size has been run with them, ``top_bank_sleep`` and the tests that use every client among them, because the reduced-size top-level simulator did not finish building in the time at hand on the shared machine (doc/verification.rst).
   * - Scratchpad write request registers
     - The write row, mode, mask and data of all eight clients are registered in every cycle, because the grant that picks them is known only at the edge. At full size these are 67,584 mask and data flops, which load whether or not a client requests. A clock gate per client on its request valid would hold them while the client is idle, but none has been added.
   * - Scratchpad timing after the register copies
     - The full-size ``dbf_spm`` has not been timed since its write grants, sleep inputs and switch settings were registered. The paths in the grant cycle from the write grant through the map select and the settings of the first write stages, and from the sleep registers through the next state of a bank to ``bank_ready`` and the arbiters, are not timed, and the arbiter and network figures in doc/spm.rst were measured before the change.
   * - Scratchpad bank tiles
     - A full-size bank of 32,768 words is built from 256 tiles of the 128 x 64 register-file macro, and the RAM wrapper connects its address, enable and data ports to every tile, so a per-bank register still reaches 256 macro pins per bit inside its bank. Copies per group of tiles would split each bank into several RAM wrappers in ``dbf_spm``, which changes the bank hierarchy that the unit and top-level testbenches reach through ``g_bank[b].u_bank.mem``, and the data copies alone would add 32 flops per bank and tile group, so none has been made. These nets are not measured by ``make synth-spm``, which keeps the RAM wrapper as a black box.
   * - NTT advance
     - The NTT pipe decides in each cycle, from the result-queue count and the join queue, whether all its stages move, and ``advance`` enables every stage register of the unit. In ``dbf_ntt`` alone it reaches 29,613 gate inputs (``make synth-ntt``), and it also enters every layer and the frames (1,927 gate inputs there, ``make synth-ntt_frames``). It can be spread over registered copies only if the stall is decided two or more cycles ahead, which needs more result-queue slack and a change to the scheduler's read requests, so it has not been done.
   * - NTT join queue
     - The join queue is a ``dbf_fifo`` of ten 8,192-bit entries, whose write enable of each entry is decoded once from the write pointer and drives the whole entry. This is known from reading the code and is not measured by ``make synth-ntt``, which keeps the FIFO as a black box.
   * - NTT frame writes in a stall
     - A frame write is repeated in every cycle in which its beat waits at the last stage, so that the write enable does not depend on ``advance``. This leaves the row unchanged but spends write power on every repeat. The pipe stands only while the result queue is nearly full.
   * - Full-size elaboration memory
     - Read with ``read_slang --keep-hierarchy``, the full size needed about 6 GB, because Yosys kept one module per instance, and on a machine shared with other builds it was killed by the kernel for lack of memory. ``make elab-full`` now goes through the Verilog front end of Yosys, which derives one module per parameter set. Its memory at the full size has not been measured. Through the same front end the reduced size, flattened, peaked at 1.47 GB.
   * - Array split mode at the reduced size
     - Split mode needs two reads per step where a scratchpad row is as wide as the array, so it runs at half rate there (design-review finding DR-17). ``top_bconv_util_reduced`` measures 48.0% for that reason, and the full-size figure is not affected.
   * - Power-of-two recovery inputs
     - P2RECOVER with a residue at or above its prime gives an undefined word, while the reference model reduces it first. A modulus that is odd but not prime gives wrong recoveries without an error, because the unit inverts the primes by Fermat's theorem.
   * - Exchange priority
     - Forwarded beats always go ahead of a cluster's own, so heavy through-traffic can hold back a cluster's packets until the RECV at the other end times out.
   * - Exchange model scope
     - The Murphi model covers two clusters and does not cover the wrap of the 8-bit receive number.
   * - SEND status
     - A SEND that ends OK has sent every row. Only the RECV status says that the rows arrived.
   * - Window leave choice at full size
     - The leave choice of the 64-entry window reads each slot's partner field and the partner's finished bit before its round robin, and meets 2.5 ns by only 30.3 ps without placement (``make synth-cp``) and by 32.2 ps in the whole full-size cluster (``make synth``, on the tree before this release). Wires and clock skew after layout will likely take more than that.
   * - Formal proof of the issue stage
     - Not in ``make formal``. A harness of ``dbf_cp_issue`` with its unit queues behind a shadow window did not reach a result: bounded model checking took about 5 minutes to reach depth 6, and PDR did not converge. That a slot goes to its unit once, after its choice, in window order of its unit, never after poison and together with its pair partner is therefore checked in simulation only (``dbf_cp_issue_sva``, ``dbf_cp_queue_sva``). The window proof takes these rules as assumptions about the issue stage.
   * - Tests not yet run with the order checkers
     - ``cp_random_full`` has not been run with ``dbf_cp_window_sva`` and the new rules of ``dbf_cp_issue_sva``. ``xch_full`` and the top-level tests other than ``top_qchannel``, ``top_qchannel_drain``, ``top_soft_reset`` and ``top_exchange`` have not been run with the new rules of ``dbf_xch_sva`` and with ``dbf_xch_fwd_sva``.
   * - Progress bound of issue
     - Not proved and not asserted. No bound is given for the issue of a ready queue head whose unit is ready. ``make formal-cp_window`` bounds only the leave of a slot that has finished and left its queue (``WINDOW_DEPTH + 1`` cycles while ``cpl_room`` is 2), so an instruction that is never issued is not shown to leave.
   * - Finish of a posted RECV
     - Not proved. ``make formal-xch`` shows that each RECV is reported at most once, with its own slot and outcome, but not that it is reported, because no bound is proved for the time-out. The exchange tests cover the time-out in simulation.
   * - Power proof assumptions
     - ``make formal-pmr_power`` assumes that Q_TIMEOUT does not change while a request waits and that the cluster reset comes only while the power switch acknowledge is low. A cluster reset while the cluster is powered down drops ``pwr_down_req`` without waiting for the acknowledge, and this case is neither proved nor tested.
   * - Power-off model in the testbench
     - The testbench's power switch drives random values only onto the nets from the compute domain to the always-on slice. The flops inside the domain keep their values through power-down, so a register that the power-up reset fails to clear is found only where it reaches an output at the end of isolation or changes a later result. Retention of the row register file is stated but no top-level test runs an array instruction across a power-down.
   * - Isolation cells
     - ``dbf_iso_clamp`` is synthesized to ordinary gates, because the ASAP7 library has no isolation cell, and no power intent file describes the two domains. The clamps sit in the always-on slice and their enable ``pwr_iso_req`` is a single register output that drives 2,324 clamp bits at either size, left to the buffering of synthesis.
   * - Flop FIFOs over 4,096 bits
     - FIFOs of the memory unit (4,104 and 8,240 bits at the reduced size), the NTT (5,120 and 8,768) and the row queue of the array feeder (ten rows, 5,480 bits at the reduced size and about 82 kbit at full size) are flops and will need RAM macros for layout. The feeder's queue was kept in flops because its head starts the step path of the array sequencer (doc/msa.rst), which a RAM read would lengthen.
   * - Memory-unit order in the top-level checker
     - ``dbf_invariants_sva`` lets the memory unit report a load and a store that do not overlap in either order, and stops at any other order. No test feeds it a forbidden order, so only its acceptance of the allowed orders has been seen.
   * - Failed stores in the model
     - A load takes the error of an older overlapping store only if it waited for it, which depends on timing. The model applies the rule only while a test tells it that the load waited, which ``top_mem_failed_store`` does. Elsewhere a load behind a failed store is expected to read memory.
   * - Interleaving at the reduced size
     - A reduced-size row is one beat, and a LOAD is at most one 16-beat burst, so ``mem_interleave_reduced`` can interleave only three such bursts among the one-beat bursts of a LOAD2D. Each master saw one or two bursts open at once. Write bursts still take one response for the whole burst in the unit testbench's slave model.
