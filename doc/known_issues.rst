Known issues
============

This is the one list of failing tests, missed targets, features not yet
built and weaknesses known from tests or analysis. Each line gives the
reason. Every failing test and surviving mutant row of this list also has a
line in ``dv/known_failures.txt``, with the exact failure message that it is
known by (Dibbler-FHE cluster verification plan, "Known failures"). CI
excuses that message alone, so any other failure of the same test fails it.

Failing tests
-------------

No test is known to fail.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - make pnr over every listed block
     - Run on part of the list. The reduced cluster (5.65 million cells) is far beyond one layout run, so ``make pnr`` lays out the 28 blocks listed in ``syn/pnr.mk`` one at a time. With the present port constraints eight blocks have been laid out clean (Synthesis and timing, "Layout"). ``keccak_stage`` (60,986 cells), ``p2u_lane`` (67,513) and ``cp_fetch`` (60,423) are over the 60,000 cells of one layout run and are not laid out. ``xch_fwd`` passed clock-tree synthesis and global routing with no setup or hold violation in two runs (worst setup 857.4 ps and worst hold 35.5 ps after global routing), and both were killed by the kernel's out-of-memory handler in detailed routing, at 6.3 GB and 7.0 GB, while other builds held the rest of the machine. ``mont`` and ``cp_cpl`` were laid out clean only with the earlier constraints, which timed a minimum input delay of 0 against the ideal clock edge. The other blocks of the list have not been laid out for lack of time, because each layout runs alone on two threads and a block of 20,000 cells takes hours on the shared machine. Gate-level simulation, the reset check from X and the power figures are not written.
   * - make gate-sim, make gate-reset and make power on the whole netlist
     - Written, and run on part of the reduced netlist only, because no simulator build of the whole netlist fits this machine (doc/verification.rst, "Gate-level simulation"). Verilator keeps one scope per placed cell and needed more than 4.4 GB for the NTT unit alone (1,665,068 leaf cells), and Icarus needs about 25 kB per leaf cell to compile with the platform's cell models, against 5,592,468 leaf cells in one cluster. ``make gate-sim`` builds the two-cluster testbench with the always-on slice, the modulus table and the stream switch as netlists, and every other unit as RTL. A build that added the command processor ran out of a 4.7 GB address-space limit after 31 minutes of conversion. ``make gate-reset`` covers the always-on slice, the command processor, the scratchpad, the stream switch, the modulus table, the automorphism, exchange and memory units, and the own top-level cells of the NTT, array, power-of-two, element-wise and key-expansion units, each group in a run of its own. The command processor's run needed 6.76 GB. The layers, lanes, array cells and sampler inside those five units are not started from X as netlists. ``make power`` counts the dynamic power of the always-on slice, the modulus table and the stream switch only.

Missed or unmeasured targets
----------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - MAC utilization of the whole matrix product at the top level, full size
     - Shown. ``make util-matmul-full`` ran the whole 128 x 256 by 256 x 65,536 product (256 column blocks) on two clusters at full size, with B loaded from memory and C stored and checked against the model, and measures 96.94% MAC utilization (1,081,651 cycles), against 85%. LOADs averaged 2,884 cycles and STOREs 1,701 cycles from issue to done. It ran on the tree before the latest whole-cluster synthesis was recorded, on a four-thread simulator, in 3 h 26 min.
   * - Quiesced power under 5% of NTT-busy power (OpenSTA report_power with post-synthesis activity)
     - Shown, with the ratio an upper bound. ``make power`` measures 0.558 mW quiesced, the always-on slice alone with the compute domain switched off, against an NTT-busy lower bound of 29.202 mW, a ratio of at most 1.91% (doc/pmr.rst, "Power"). The busy figure lacks the dynamic power of the NTT unit, the scratchpad and the command processor, which are RTL in the gate-level build. A compute domain left powered with its clocks stopped would give 73.8%, on its leakage alone. Combinational activity is propagated by OpenSTA from the flip-flops and unit ports, not simulated, and the outputs of tie cells, which the activity file does not record, are held at their constant values.
   * - Synthesized netlist passes one top-level test, and leaves reset with every control output known from X in Icarus
     - Shown for part of the netlist only (doc/verification.rst, "Gate-level simulation"). ``make gate-sim`` passed the ``smoke`` test on two clusters with the always-on slice, the modulus table and the stream switch as netlists and every other unit as RTL. ``make gate-reset`` passed in all six groups, and every control output of the cluster was known in the 64 cycles after reset, but the layers, lanes, array cells and sampler of the NTT, array, power-of-two, element-wise and key-expansion units were RTL in every group. No simulator build of the whole netlist fits this machine.
   * - Timing at 2.5 ns
     - Shown without placement. ``make synth`` times the whole full-size cluster bottom-up with the reset timed from every block's reset copy, and meets 2.5 ns by 256.5 ps with no negative slack at any level, its worst path running from the array's write mask through the scratchpad's write arbitration into the key-expansion unit's write ready, and its worst reset path by 884.2 ps (doc/synthesis.rst, "Full size with the slot table"). The whole reduced cluster, linked in one run, meets 2.5 ns by 707.3 ps with the reset timed (``make synth-cluster-reduced``). All figures are without placement, with buffer trees built by the flow in place of those of placement and an ideal clock, and the timing models are written without their clock tree arcs (doc/synthesis.rst, "Limits"). Reset nets are timed as data with no timing exception (doc/synthesis.rst, "Exceptions"). The register fan-out reports of ``make synth-ntt``, ``make synth-ntt_frames``, ``make synth-ewu_fanout``, ``make synth-p2u_fanout`` and ``make synth-aut_fanout`` were made before the NTT, element-wise, power-of-two and automorphism units were given their register copies and before the queues of the last three were moved behind the RAM wrapper, and have not been repeated since.
   * - CI within 30 minutes on eight cores
     - Missed by 6 s. The ``.ci/run`` of this release, in a fresh clone with an empty HOME and compiler cache on eight cores, passed in 1,806 s (``make ci`` 1,793 s), its test stage taking 1,788 s and its full-size two-cluster simulator build 1,425 s (622 s of conversion). Another simulator build was finishing its C++ compile on the machine during the run's first ten minutes. The previous release's run had spent more than 30 minutes compiling the same simulator's precompiled headers, and this run's 760 s points to load on the machine rather than the code, but that has not been shown.
   * - CI on a two-core machine
     - Not tried. The stages of this release's eight-core ``.ci/run`` used 12,126 s of CPU time (8,623 s in the test stage, 2,647 s in the mutants, the rest in lint, elab, formal and coverage), so two cores would need at least about 101 minutes besides the installation, close to the 120-minute limit. This is an estimate from that run.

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
   * - Clock gates of the always-on slice in the exchange proofs
     - The exchange proofs (``make formal-xch``, ``formal-xch_recv_lanes16``, ``formal-xch_recv_lanes32``) read a clock gate that is always open, because the prover takes no derived clock, so they cover the forwarder as if its slices were clocked in every cycle. That a closed gate of the forwarder or of a port shim holds back no change of state is asserted in simulation only, by the bound checkers of both blocks, and is not proved.
   * - Cell count
     - The full-size cluster synthesizes to 91,211,503 cells (``make synth-netlists-full``), with the NTT unit at 34.5 million, the array at 24.9 million, the power-of-two unit at 18.6 million and the element-wise unit at 6.1 million, against the plan's estimate of 13 million. The whole reduced cluster synthesizes to 5,652,512 cells (``make synth-netlists-reduced``), with the NTT unit at 1.66 million, the array at 1.38 million, the power-of-two unit at 1.21 million and the element-wise unit at 0.40 million, against the plan's estimate of about 800,000.
   * - NTT twiddle multipliers
     - The plan's figure of at most L multipliers for the twiddles is exceeded. The NTT unit uses ``max(2^h, L / 2^(h+1))`` per layer, 480 at full size, because the first inverse layer and the last forward layer each need ``L/2`` distinct twiddles per beat in a fixed layer order.
   * - NTT after a modulus load
     - The NTT unit builds its own twiddle tables after every MODLOAD and holds issue meanwhile, 2,359 cycles at full size. The first NTT after a power-up waits for the same rebuild when a build was cut short.
   * - Stores beside a running product
     - Every row read of the memory unit is boosted, so a STORE beside a product, which reads a scratchpad row in every step, still takes about one read grant in eight at full size (Memory unit, "Write bursts"). At the reduced size, where a row is one AXI beat, the boosted reads of a STORE can take the read port in every cycle, so the other clients are then held back until the age limit of 64 cycles, and no test measures that case.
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
     - The queues between the scratchpad and the lanes are ``dbf_ram_fifo`` instances, whose rows are kept behind the RAM wrapper and map to register-file macros at full size. A queue row of about 8,200 bits spans 129 macros of 128 rows, of which a queue uses 4 to 12, so the five queues take 645 macros at full size, and the read enable, read address, write enable and write address of each queue still reach 129 macro pins. The chain skid buffers of the element-wise and power-of-two units are driven from register copies, one per 32 data bits, and the operand queue select of the power-of-two unit from copies of the early response flag, one per 64 data bits. No copy drives more than 67 loads. The largest register fan-out is then 610 loads in the element-wise unit (``make synth-ewu_fanout``, a register whose name synthesis dropped) and 500 in the power-of-two unit (``make synth-p2u_fanout``, ``stage_tag_reg[8][11]``). These registers select entries of the instruction table and are left to the buffer trees of synthesis, as is the input valid of the skid buffer, which comes from the head of the result queue and reaches three gates in each group (775 loads in the element-wise unit). In the element-wise unit that valid now also holds a first-beat KSIP row until its second beat has fired, which adds a lookup of the two-beat flag and a zero test of a five-bit count, and ``make synth-ewu_fanout`` has not been run since. The lane operand registers of the element-wise and power-of-two units add 16,384 and 8,192 flops at full size. None of these nets has been checked after placement.
   * - Wide skid buffer without a library test
     - ``dbf_wide_skid`` is tested only as the chain output of ``test-ewu_reduced`` and ``test-p2u_reduced``, with the checker of ``dbf_skid`` bound. Its groups of 32 bits are all exercised there, but ``GROUP_W`` values other than 32 and widths that are a whole number of groups are not.
   * - Enable fan-out after mapping
     - A register copy in the array core enables at most 32 bits, but ASAP7 has no enable flip-flop or 2:1 multiplexer, so each enabled bit becomes two gates and a copy reaches up to 66 gate inputs (``make synth-msa_array``), which synthesis buffers. Inside the PE and the edge reducer one stage valid enables a whole stage and reaches up to 133 and 155 gate inputs. None of these has been checked after placement.
   * - Scratchpad write request registers
     - The write row, mode, mask and data of all eight clients are registered in every cycle, because the grant that picks them is known only at the edge. At full size these are 67,584 mask and data flops, which load whether or not a client requests. A clock gate per client on its request valid would hold them while the client is idle, but none has been added.
   * - Scratchpad timing through ``bank_ready``
     - The full-size scratchpad met 2.5 ns without placement by only 45.4 ps, on a path from a group copy of a client's write mode through the lane merge, the next sleep state of a bank, ``bank_ready``, the write arbiter and the write map to a setting of the first write stage. ``bank_ready`` is now a register per bank, and the settings of the first write stage are summed for every client before the grant and picked by it. The subtree now meets 2.5 ns by 985.7 ps (``make synth-unit-full SYN_UNIT=dbf_spm_p0``), its worst path running from ``bank_ready`` through the write arbiter and the pick to a setting of the first write stage (doc/spm.rst, "Timing"). The path from the write request ports into the first write settings meets 2.5 ns by 1,072.2 ps when each port is taken as a register with no delay of its own (``make synth-spm_stages``), which leaves out the client's clock to output delay and wires, and the whole cluster has not been timed since. After this change ``spm`` passes, while ``spm_full`` and the top-level tests have not been run on it. The registered ``bank_ready`` cannot see the claims of its own cycle, so a bank is not ready for one cycle after its last idle cycle even when that cycle claims it, and a request presented then waits one cycle more.
   * - Scratchpad tile groups
     - Every bank is split into eight tile groups of 32 macros, each with its own address, enable, data and sleep registers (doc/spm.rst, "Bank tiles"), so no register of the scratchpad reaches more than 32 macro pins per bit. The registers of a bank grew from 97 to 513 flip-flops, so the scratchpad gained about 107,000 flip-flops at full size, most of them write data copies (65,536 in place of 8,192). Inside each tile group the RAM wrapper still keeps one 5-bit register for the macro that was read, and its low bit selects 512 multiplexer inputs on the read data (16 per data bit), while the tile-group address bits above the macro address reach the tile compare of all 32 macros. These nets belong to ``dbf_ram_1r1w`` and would need a one-hot select with an OR tree, as in the array's row register file, to stay at 32 loads. In the bank itself each bit of the read select (then ``tile_select_reg``) reached 129 gate inputs (``make synth-spm``), because synthesis builds the OR tree of a bank from four AO222 gates per data bit. The select now has one copy per eight data bits (``u_tile_select``). In the register counts of ``make synth-unit-full SYN_UNIT=dbf_spm_p0`` no register of the bank module drives more than 64 loads (``forward_hit_reg``), but ``make synth-spm`` has not been run since. None of the bank nets has been checked after placement.
   * - Tests of this release
     - The last ``.ci/run`` ran on the tree before the element-wise testbench's stop at the first drain failure and the corrected coverage exclusions. All 90 tests of the test target passed, lint, elab and formal passed, and ``make coverage`` on its data passed once two exclusions were moved to the new lines of their functions. Its mutant stage failed on the wall-clock limit of rows 22 to 24, which covers their build (1,981 s for the same testbench in that run's test stage), and the run took 3,321 s, over the 30 minutes aimed at (doc/verification.rst, "Results"). With the shorter element-wise testbench build, rows 22 to 24 were killed by checks of ``tb_ewu`` and row 36 was proved equivalent, through ``scripts/mutants.py`` on this tree, and ``ewu_reduced``, ``ewu_alias``, ``ewu_full`` and ``p2u_reduced`` passed. The other 42 rows have not been run since. No whole ``.ci/run`` has passed on this tree.
   * - NTT enables decided a cycle ahead
     - The stall decision of the NTT pipe is one net from the result-queue count into its 43 root copies at full size, and the launch and twiddle enables that ``dbf_ntt`` forms for each layer a cycle ahead reach up to 130 and 129 copy registers in layers 0 and 7. These nets are combinational, not driven by a register, and are left to the buffering of synthesis and placement.
   * - NTT launch word
     - Inside each layer the beat-factor register feeds every twiddle multiplier of the layer, up to 129 at full size, so each of its bits has that many loads. This is known from reading the code. ``make synth-ntt`` keeps the layers as black boxes and does not measure it.
   * - NTT clock gates
     - Every butterfly and twiddle multiplier of the NTT has its own clock gate, 1,512 at full size. Their clock trees and the setup of their enables have not been timed after placement.
   * - NTT chain input
     - The chained rows enter the NTT through a two-row skid buffer of flops (16,384 bits at full size), whose load enable reaches every bit of a row.
   * - Full-size elaboration memory
     - Read with ``read_slang --keep-hierarchy``, the full size needed about 6 GB, because Yosys kept one module per instance, and on a machine shared with other builds it was killed by the kernel for lack of memory. ``make elab-full`` now goes through the Verilog front end of Yosys, which derives one module per parameter set. Its memory at the full size has not been measured. Through the same front end the reduced size, flattened, peaked at 1.47 GB.
   * - Array split mode at the reduced size
     - Split mode needs two reads per step where a scratchpad row is as wide as the array, so it runs at half rate there (design-review finding DR-17). ``top_bconv_util_reduced`` measures 48.0% for that reason, and the full-size figure is not affected.
   * - Power-of-two destinations over a source
     - A destination that coincides with a source limb gets the outcome of reading every source word before writing any, and ``test-p2u_reduced``, ``test-p2u_full`` and ``top_p2u`` check it for both opcodes on two and three scratch primes. Decode rejects every other overlap of a destination and a source with OVERLAP (operations manual, "Power-of-two limbs"), which ``cp_directed`` and ``cp_random_full`` check at both sizes, and ``top_p2u_overlap`` and ``top_p2u_overlap_full`` at the top level. The full-size top-level test ``top_p2u_in_place`` (``make long``) passed once (736 checks, 12,837 cycles), on a simulator built from this release's changes before the memory unit's last change, and has not been run on the released tree.
   * - Idle flag during a held chained producer
     - ``cp_idle`` does not count a chained producer that waits in the fetcher's hold register for its consumer, while the idle check of the command-processor testbench expects ``cp_idle`` low from an instruction's fetch beat to its first record. In ``cp_directed`` the INTT producer written 400 cycles ahead of its consumer passes that check only because other rings keep the block busy through the wait, and the same case with no other traffic in the wait fails it (``cp_idle in cycle 8492 while tag 373 was in flight (8303 to 8753)``). RING_HEAD stays at a held producer and a reset clears the hold register, so the producer is fetched again after a reset, but the interface specification does not say whether a held producer keeps ``cp_idle`` low.
   * - Power-of-two recovery inputs
     - P2RECOVER with a residue at or above its prime gives an undefined word, while the reference model reduces it first. A modulus that is odd but not prime gives wrong recoveries without an error, because the unit inverts the primes by Fermat's theorem.
   * - Bank wake of a unit
     - The banks are woken from the command processor's look-ahead and busy flags, and no unit drives a wake of its own. The rule that a client requests only while its wake bit is up is asserted in ``dbf_cluster_sva`` and so runs only in the top-level tests. The unit testbenches have no wake to check, and only ``make test-top_bank_sleep`` checks that no request meets a sleeping or waking bank.
   * - Exchange priority
     - Forwarded beats always go ahead of a cluster's own, so heavy through-traffic can hold back a cluster's packets until the RECV at the other end times out.
   * - Exchange model scope
     - The Murphi model covers two clusters and does not cover the wrap of the 8-bit receive number.
   * - SEND status
     - A SEND that ends OK has handed every beat of its rows to the always-on forwarder, so a later compute-domain reset cannot cut them. Only the RECV status says that the rows arrived, because a receive that failed or was retried discards them.
   * - Long coroutines in other unit testbenches
     - The main initial blocks of the command-processor, memory-unit and power-manager testbenches compile to single coroutines of up to 134,110 lines of C++, for the reason given in doc/verification.rst, "Unit testbench builds". Their simulators built in 49 s to 220 s of wall time in the last ``.ci/run`` (``mem_full`` the longest), and the testbenches have not been changed.
   * - Repeated code added in this release
     - ``dbf_ntt_queue`` repeats much of ``dbf_ram_fifo`` instead of using it, ``dbf_wide_skid`` repeats the interface and control of ``dbf_skid``, and the issue and window proof harnesses share a block of shadow-state rules. None of these has been folded.
   * - Checkers not compiled at the top level
     - The top-level testbench compiles every unit checker except ``dbf_tcu_sva`` and ``dbf_stream_switch_sva``, which run in the modulus table and stream switch unit testbenches only.
   * - Register fan-out before buffering at the full size
     - In the register fan-out report of ``make synth`` the largest net reaches 16,387 loads (``out_row_reg[0]`` of ``dbf_kxu_p0``, ``skid_valid_reg`` of a chain skid buffer and ``row_write_reg[0]`` of the exchange sender) against the 64 aimed at. These nets are left to the buffer trees of synthesis, with which the cluster meets 2.5 ns, and none has been checked after placement.
   * - Top-level runs with the added checkers
     - The reduced top-level simulator with ``dbf_cp_sva``, ``dbf_ntt_sva``, ``dbf_ewu_sva`` and ``dbf_pmr_sva`` compiled has run all 43 reduced-size top-level tests with the targets' ``+verilator+rand+reset+2``, ``top_qchannel_reset`` among them, and every one passed. An earlier build had stopped 14 of 19 tests in their first two clock edges at the reset rule of ``dbf_cp_sva``, which trusted the initial value of ``$past`` while the gated clock skipped the first cycles of ``rst``. That rule now waits for a clock edge of the reset. The full-size top-level tests of the test target have run with the four checkers in the latest ``.ci/run`` and passed.
   * - Power proof assumptions
     - ``make formal-pmr_power`` assumes that Q_TIMEOUT does not change while a request waits, that the power switch follows ``pwr_down_req`` in four phases and the Q-channel controller follows its handshake also while the cluster is in reset, that the controller withdraws a denied request before a reset, and that ``rst`` lasts at least two cycles. The last holds only for ``rst`` behind the reset synchronizer of the always-on slice, and it is needed because a reset that withdraws an unacknowledged ``pwr_down_req`` can meet an acknowledge that rises in the next cycle. The proof checks the Q-channel rules in reset and across its last edge, and its other properties outside reset only. Inside a reset ``pwr_iso_req`` follows ``pwr_down_ack`` one cycle late, so in the cycle in which such an acknowledge rises isolation is still low, while every register of the always-on slice is held in reset. The testbench switch of the unit test withdraws a power-down when the request falls before it has acted, so this case is proved but not simulated. The top-level testbench resets its switch with the cluster, so ``top_qchannel_reset``, which applies ``rst`` while the domain is off, powers the domain up during the reset, and the wake-up with ``pwr_down_ack`` still high after a reset is run by ``pmr_reset_off`` alone.
   * - Denied request across a cluster reset
     - A cluster reset clears ``qdeny`` at its first edge. A controller that holds a denied request (``qreqn`` low) into the reset would see ``qdeny`` fall while ``qreqn`` is low, which the Q-channel does not allow. Keeping ``qdeny`` through the reset would rest on its value from before the reset, which is unknown at power-on, so the interface specification instead requires the controller to withdraw a denied request before it applies ``rst`` (cluster interface specification, section "Resets"). ``dbf_pmr_sva`` asserts this on the controller side, ``make formal-pmr_power`` assumes it, and no test applies a reset to a denied request.
   * - Issue proof size
     - ``make formal-cp_issue`` proves the issue stage with two units and four slots, and ``make formal-cp_issue_units3`` (outside ``make formal``) with three, with the window outside it and held to the rules that ``make formal-cp_window`` proves. The choice bound of ``P + 2`` cycles for ``P`` present units is proved for two and three units only and checked for eight in simulation, by the reduced top-level tests listed under "Top-level runs with the added checkers". The bounds hold only while the units a slot needs stay ready.
   * - Clear-to-send without a time-out
     - The time-out of a RECV starts when the receive engine hands its clear-to-send to the exchange unit's output slice, one cycle before the clear-to-send is first offered on ``m_xch`` when no beat is ahead of it (cluster interface specification, section "Exchange ring"). The clear-to-send itself waits behind forwarded traffic without a limit, so a ring that stays full holds a posted RECV unfinished. ``make formal-xch_recv_lanes16`` and ``make formal-xch_recv_lanes32`` bound the RECV only from that point, and only at 16 and 32 lanes.
   * - Power-off model in the testbench
     - While the compute domain is off, the testbench's power switch drives random values onto the nets from the domain to the always-on slice. Only ``top_power_retain`` also gives random values to registers inside the domain, and only to those listed under "Compute-domain state at power-up in simulation". Every other register of the domain keeps its value through power-down in simulation, so a register that the power-up reset fails to clear is found only where it reaches an output at the end of isolation or changes a later result.
   * - Retention power in the quiesced figure
     - The quiesced figure of ``make power`` counts the compute domain as drawing nothing while the switch is open. The retained state (scratchpad macros, modulus and twiddle tables, row register file, poison bits and ring positions) would draw retention power in silicon, and the platform has no retention cell or macro retention mode to measure it with, so the 1.91% ratio leaves it out.
   * - Isolation cells
     - ``dbf_iso_clamp`` is synthesized to ordinary gates, because the ASAP7 library has no isolation cell, and no power intent file describes the two domains. The clamps sit in the always-on slice and their enable ``pwr_iso_req`` is a single register output that drives 2,324 clamp bits at either size, left to the buffering of synthesis.
   * - Array feeder row data RAM
     - The row data of the feeder's queue leave the register-file macros (218 ps after the clock in the macro library) and go straight into the row load select of stage a and the stage b data register of the sequencer, where the flop queue had a register. The read enable and address copies reach 32 macros each, and the write data pins are driven by the scratchpad's response register, shared by the eight clients. ``make synth-msa_seq`` times the sequencer's side of that path from 0.5 ns after the clock and meets 2.5 ns by 1,338.4 ps, but ``dbf_msa_feed`` has not been synthesized, and the path from its slices into the sequencer has not been timed as one.
   * - Memory-unit queues in part-used macros
     - The ring fetch buffer and the row buffers of the write engines are RAM queues behind ``dbf_ram_1r1w``. A write engine's row buffer at full size (2 by 8,192 bits) takes 128 register-file macros of 128 by 64, of which two rows are used, because a whole row is written in one cycle. The two write engines hold 256 such macros, and the ring fetch buffer eight, with 16 rows used. The read and write enables of a write engine's queue reach 128 macro pins each, and the beat select of its W channel drives the 16 to 1 multiplexer of the whole row, several thousand gate inputs at full size. Both are left to the buffer trees of synthesis, and neither has been checked after placement.
   * - Port delays in block layout
     - The minimum output delay of a laid-out block is timed against the ideal clock edge, so the hold of the neighbour's flip-flop at its delayed clock is not checked in the block's own run. It is met while the skew between the two blocks stays below the clock-to-output time of the launching flip-flop less the hold time of the capturing one, which only a layout of the whole cluster could show. The input delays follow the clock pin of one flip-flop of the block, so they move with the skew of the block's own clock tree.
   * - Memory-engine ownership proofs
     - ``make formal-mem_own_read_full``, ``make formal-mem_own_read_reduced``, ``make formal-mem_own_write_reduced`` (all three in ``make formal``) and ``make formal-mem_own_write_full`` prove the slot, ID and report rules of one read or write engine with two IDs a channel, against a slave that returns only the beats and responses it owes. The ring traffic of master 0 (IDs 32 and 33), the port shim, the connections in ``dbf_mem``, the row of each beat without a burst buffer and the W channel are outside them, and the shipped pools of 32 read and 16 write IDs are checked only by the bound assertions in simulation (Dibbler-FHE cluster verification plan, "Formal proofs").
   * - Run time of ``make formal``
     - With the memory-engine proofs, ``make formal`` with two jobs took 281 s at a load of 18 to 23 on the shared machine and 133 s at a load of 14 to 21, against about 3 minutes aimed at. The three memory-engine proofs in it take 31 s of processor time, but PDR's wall time on ``mem_own_read_full`` ranged from 27 to 131 s with the load. It has not been timed on an idle machine.
   * - Failed stores in the model
     - The memory unit gives every LOAD, LOAD2D and MODLOAD that entered the window no later than the report of an older overlapping failed store that store's status, wherever the load waits (Memory unit, "Memory order"). The reference model runs in window order and sees no cycles, so it cannot tell whether a load entered the window before a failed store left it. It applies the rule only while a test tells it that the loads it runs entered in time, which ``top_mem_failed_store``, ``top_mem_poisoned_load``, ``top_mem_failed_store_queued`` and ``top_mem_late_entry`` do. ``top_mem_failed_store_queued`` checks its timing from the SEQ fields and from a younger marker whose record is written before the store's last response, and ``top_mem_late_entry`` reads each load's window entry and the failed report from the command processor's preview and memory done ports. Elsewhere a load behind a failed store is expected to read memory, so a random test in which such a load happens to enter in time would fail against the model.
   * - Interleaving test with later issue
     - When the unit testbench offers each instruction on the issue port one cycle later than it does now, ``mem_interleave_full`` fails with ``rows beside an error beat: row 165 lane 0 holds 5f1605f1, memory ce585d44 at 0000000103029400``, with or without the slot table in the memory unit. The cause has not been found, so a fault in the path of a row that holds an error beat is not ruled out.
   * - Fan-out of the slot table's range
     - The end stage of ``dbf_mem_range`` in ``dbf_mem_pending`` drives the start and end registers of every window slot (64 loads a bit), and the preview slot is decoded for every slot, beyond the few dozen loads a register is meant to drive. In ``make synth`` the 64-slot table meets 2.5 ns by 1,311.0 ps with the flow's buffer trees, and its largest register fan-out before buffering is 67 loads, but no placement has been run on it.
   * - MODLOAD behind a failed store at the top level
     - ``top_mem_failed_store_queued`` runs the case with a LOAD and a LOAD2D only. A MODLOAD is serializing, so it does not wait in front of the memory unit, and no younger instruction enters the window while it waits, so the test has no marker to show that it entered before the store left. A MODLOAD that takes a failed store's status is checked by no top-level test.
   * - Interleaving at the reduced size
     - A reduced-size row is one beat, and a LOAD is at most one 16-beat burst, so ``mem_interleave_reduced`` can interleave only three such bursts among the one-beat bursts of a LOAD2D. Each master saw one or two bursts open at once. Write bursts still take one response for the whole burst in the unit testbench's slave model. The burst buffer is built only where a row is one burst (256 lanes). A build of 32 to 128 lanes, which is not shipped, would collect beats in the open segment as at the reduced size, so a beat of another burst would close a part row and interleaved read data would lose rate there.
   * - Unit control outputs unknown after reset at gate level
     - In ``make gate-reset`` the cluster's control outputs are known, but two unit outputs that act as controls are not. ``m_chain_valid`` of the stream switch is unknown in 60 of the 64 cycles after reset, because the switch selects its live route by the head of a route queue whose data is not reset, and the skid buffer's valid register takes the unknown. Every route is idle, so the value in silicon is 0. ``lookup_loaded`` of the modulus table is unknown in 61 cycles, because the units' lookup indexes are not reset. ``m0_axi_bready`` and ``m0_axi_rready`` of the memory unit were unknown in the first 3 cycles, because they were decoded from the response IDs. They are gated with ``bvalid`` and ``rvalid`` since, and a netlist simulation of ``dbf_mem_ring`` alone from X, with unknown IDs and unknown engine readies, shows both known in every cycle after reset. ``make gate-reset-mem`` has not been run on that change. A netlist consumer of ``m_chain_valid`` would take the unknown into its own state in simulation.
   * - ``make synth-netlists-reduced`` summary
     - The summary step fails on this tree after every module netlist is written (``summary.tcl, 75 can't read "count"``), because the top level ``dbf_cluster`` now holds no leaf cells and its statistics line has no area field. ``make gate-netlists`` builds the same netlists without the summary.
   * - Issue-stage size after the destination poison check
     - The poison check covers five ranges per half (SRC0 to SRC2, and DST0 and DST1 under ACC), so ``dbf_cp_poison`` compares ten ranges instead of six and the issue stage looks up and registers all five ranges of the chosen slots. ``make synth-cp_issue`` gives 277,579 cells against 178,866 with three ranges, with positive slack on every kind of path (1,194.2 ps register to register, 840.7 ps input to register, 762.6 ps register to output, 420.5 ps input to output) and no negative slack. The table in Synthesis and timing still shows the three-range figures. ``make synth-cp`` meets 2.5 ns with it (243.5 ps from an input, 421.0 ps between registers, 610,986 cells), and the ``cp_poison`` layout has not been run since.

   * - Compute-domain state at power-up in simulation
     - At each power-down of ``top_power_retain`` the testbench switch sets these registers as a flop coming back from power-off may hold them: the modulus table's load sequence in its store state with a random index from 0 to 3 and a random ``q`` and root; the twiddle-table builder at its root capture with a random Montgomery one, the position-row write strobe set and random seed write strobes and data; the first leaf of each of the four array rows of the row register file with its write strobe set, a random address from 0 to 63 and random data; the window's leave stage holding a random slot; the fetch stage with a finished burst to split and no MODLOAD pending, and the pair stage holding a random entry for the window that advances HEAD. Nothing else is given a random value. The retained state is left as it is, and so are the twiddle builder's held entry and pending flag, which the power-up uses to complete a build that the power-down froze. Every other register of the domain and the words of every RAM keep in simulation the values they had before the power-down, so a write of retained state that none of the listed registers reaches is not exercised. The gate-level build leaves the registers as they are, because their names do not survive synthesis.
