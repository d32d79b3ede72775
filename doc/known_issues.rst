Known issues
============

This is the one list of failing tests, missed targets, features not yet
built and weaknesses known from tests or analysis. Each line gives the
reason. The test runner reads the names of known failing tests and surviving
mutants from ``dv/known_failures.txt``, which must agree with this list.

Failing tests
-------------

No test is known to fail.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - make pnr
     - Not written. The reduced-size layout of the whole cluster has not been attempted.
   * - make synth at full size
     - Not run to its end. Module synthesis at the full size takes about eight hours of job time, so ``make synth-unit-full`` synthesized and timed only the scratchpad, the NTT, element-wise, automorphism and power-of-two units, the issue stage of the command processor, the memory and exchange units, the forwarder, the shims, the modulus table, the power manager and the reset synchronizer (119 of 233 modules). The array unit, the rest of the command processor and the top level were not synthesized, the key-expansion unit's run was stopped while the model of its Keccak stage was being written, and the paths between units were not timed. Every module now gets buffer trees for nets of more than 16 loads or 16 fF, and a module of more than 32,768 port bits is linked into its parent instead of being modeled (doc/synthesis.rst). A path that crosses into a modeled child is still timed against an ideal input transition. These timing runs were made on the tree before the scratchpad, NTT, element-wise, power-of-two and automorphism units were given their register copies (``make synth-spm``, ``make synth-ntt``, ``make synth-ntt_frames``, ``make synth-ewu_fanout``, ``make synth-p2u_fanout``, ``make synth-aut_fanout``), and have not been repeated since.

Missed or unmeasured targets
----------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - MAC utilization of the whole matrix product at the top level, full size
     - Not shown. ``make test-top_matmul_util`` measures 89.53% over the first 8 of the 256 column blocks, with the first four products back to back. Each of the last three or four products is issued 165 to 669 cycles after the one before it finishes, behind its LOAD, so the steady state is about 5,000 cycles a block against 4,096 at full use, about 82%, which would miss 85% over the whole product. ``make util-matmul-full`` (about 2 million cycles) has not been run.
   * - Quiesced power under 5% of NTT-busy power (OpenSTA report_power with post-synthesis activity)
     - Not measured, because no reduced-size netlist has been simulated for activity.
   * - Timing at 2.5 ns
     - Not shown for the whole full-size cluster. The issue stage of the command processor missed by 165.9 ps at the full size (total -1,179.5 ps, ``make synth-unit-full``), a logic path from the head of one unit's issue queue through the window's partner lookups, the pair compare and the round-robin select to the pop of another unit's queue. The issue stage now keeps each queue head in a register with its partner, and synthesized alone at full size it meets 2.5 ns by 1,254.1 ps between registers and by 444.9 ps through the port budgets (``make synth-cp_issue``). The whole full-size command processor, split at its own modules and linked without buffer trees (``make synth-cp``), meets 2.5 ns with no negative slack, by 370.0 ps from its inputs and by 438.8 ps between registers, since the window's leave choice (30.3 ps before) was split over two cycles. The whole reduced cluster missed by 205.0 ps without buffer trees (``make synth-cluster-reduced`` before the fan-out buffering), through the unbuffered compute-domain reset net into the power manager's clock-gate ready logic. With buffer trees in every module the whole reduced cluster meets 2.5 ns by 171.8 ps (``make synth-cluster-reduced``), its worst path running from an issue queue into the command window's ready bits. The full-size NTT, scratchpad, power-of-two, element-wise and automorphism units meet 2.5 ns with their subtrees (655.5 ps at worst), and the full-size paths between units, the array unit and the top level have not been timed. All figures are without placement, with buffer trees built by the flow in place of those of placement. Reset nets are a false path (doc/synthesis.rst). These timing runs were made on the tree before the scratchpad, NTT, element-wise, power-of-two and automorphism units were given their register copies (``make synth-spm``, ``make synth-ntt``, ``make synth-ntt_frames``, ``make synth-ewu_fanout``, ``make synth-p2u_fanout``, ``make synth-aut_fanout``), and have not been repeated since.
   * - CI time under 30 minutes on eight cores
     - Met by one of two runs, with little margin. Two runs of ``.ci/run`` on the released RTL took 1,962 s and 1,747 s on eight cores, each beside a lower-priority simulator build for part of the time (doc/verification.rst, "Results"). The test stage sets the length. The full-size two-cluster simulator takes about 1,310 to 1,380 s to build, about 1,160 to 1,200 s of it in Verilator's single conversion of the full-size design, and its longest test, ``top_ntt_throughput`` (32 limbs of ``2^16``), then runs for 414 to 558 s. Running a shorter NTT stream in CI, with the 32-limb stream as a target of its own, and cutting the conversion time of the full-size testbench are the next steps to gain margin. A two-core machine has not been tried.

Mutants
-------

The table ``dv/mutants.tsv`` holds 46 deliberate test bugs: the first 30
were drawn across the units built first, and rows 31 to 46 across the array,
key-expansion, power-of-two, automorphism and exchange units. No row survives
or is waived, and ``dv/known_failures.txt`` lists no mutant. Four rows are
proved equivalent:

.. list-table::
   :header-rows: 1

   * - Row
     - Proof
     - Scope
   * - 4
     - ``make eqy-spm-row4``
     - the write arbiter at the reduced size
   * - 9
     - ``make sby-ntt-row9``
     - the NTT position tables of every index whose build has ended, at the
       reduced size with two moduli and the multiplier product left free
       (doc/ntt.rst)
   * - 35
     - ``make eqy-msa-row35``
     - the skew and deskew lines of four array columns
   * - 39
     - ``make eqy-p2u-row39``
     - the power-of-two set-up engine (doc/p2u.rst)

Row 8 is caught only by a bound assertion on the frame-ring head, because the
frame RAM addressing wraps the out-of-range head back onto the same rows.
Rows 36 and 44 set the affine offset ``c`` of a row-mode scratchpad read,
which the scratchpad ignores, and are caught by the unit checkers because a
row request must leave ``k`` and ``c`` at zero (doc/spm.rst).

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Detail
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
     - Their lanes act one cycle after the row control, behind the copies that keep every lane input at 32 lanes or fewer, so every element-wise row and power-of-two beat takes one cycle more from fire to the result queue (12 and 25 cycles). No rate depends on it, and the unit tests measure the same rates as before. The automorphism unit takes its copies from the tag a stage early and adds no cycle.
   * - Queue fan-out in the element-wise, power-of-two and automorphism units
     - The queues between the scratchpad and the lanes are flops whose read pointers and write enables span every lane, and they get no register copies. ``make synth-ewu_fanout``, ``make synth-p2u_fanout`` and ``make synth-aut_fanout`` find a queue register with 40,991, 41,041 and 41,091 loads through the buffers of synthesis, and write enables of about 8,200 loads (doc/synthesis.rst). These nets are left to the buffering of synthesis and placement, which has not been run or timed at full size, and they go away where the queues become RAM macros. The lane operand registers of the element-wise and power-of-two units add 16,384 and 8,192 flops at full size.
   * - Enable fan-out after mapping
     - A register copy in the array core enables at most 32 bits, but ASAP7 has no enable flip-flop or 2:1 multiplexer, so each enabled bit becomes two gates and a copy reaches up to 66 gate inputs (``make synth-msa_array``), which synthesis buffers. Inside the PE and the edge reducer one stage valid enables a whole stage and reaches up to 133 and 155 gate inputs. None of these has been checked after placement.
   * - Top-level tests after the scratchpad and NTT copies
     - The copies of the scratchpad read row and enables passed the unit tests of both sizes, but no top-level test has been run with them. The NTT stall copies, the result and join queues behind the RAM wrapper, the butterfly clock gates and the registered leave choice pass ``make test-ntt``, ``make test-ntt_full``, ``make test-cp_directed``, ``make test-cp_random`` and ``make test-cp_random_full``. The reduced top-level tests ``top_ntt``, ``top_chain``, ``top_random1`` and ``top_smoke_reduced`` passed on an earlier state of the same change, before the clock gates, the fixed ``keep`` of ``dbf_copy_reg``, the final copy groups and the final form of the leave choice. No full-size top-level test (``top_ntt_throughput``, ``top_size_change``) has been run on the change, because the lock for full-size builds was held by other builds for most of the time.
   * - Scratchpad write grants
     - A write is granted and merged into the lanes in the same cycle, so each write grant reaches the merge and the load enables of every lane it can claim, up to 10,183 gate inputs for one grant bit after mapping (``make synth-spm``). The write mode and valid of each client reach the claim logic of all 256 lanes in the same way. Copies would need a registered stage ahead of the merge, which delays every write by a cycle and needs a second forwarding path to keep the read and write order of doc/spm.rst, so none has been added.
   * - Scratchpad networks, sleep and bank tiles
     - Inside each half of the read and write networks a switch setting is formed from ``k`` and ``c`` and drives every switch of its stage, up to 128 switches of 32 or 33 bits at stage 0. The sleep controller takes ``sleep_enable``, the wake request and the read claim as single nets into all 256 banks. A full-size bank of 32,768 words is built from 256 tiles of the 128 x 64 register-file macro, and the RAM wrapper connects its address, enable and data ports to every tile, so a per-bank register still reaches 256 macro pins per bit inside its bank. These nets are not measured by ``make synth-spm``, which keeps the networks, the sleep controller and the RAM wrapper as black boxes.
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
   * - Power-of-two recovery inputs
     - P2RECOVER with a residue at or above its prime gives an undefined word, while the reference model reduces it first. A modulus that is odd but not prime gives wrong recoveries without an error, because the unit inverts the primes by Fermat's theorem.
   * - Exchange priority
     - Forwarded beats always go ahead of a cluster's own, so heavy through-traffic can hold back a cluster's packets until the RECV at the other end times out.
   * - Exchange model scope
     - The Murphi model covers two clusters and does not cover the wrap of the 8-bit receive number.
   * - SEND status
     - A SEND that ends OK has sent every row. Only the RECV status says that the rows arrived.
   * - Flop FIFOs over 4,096 bits
     - FIFOs of the memory unit (4,104 and 8,240 bits at the reduced size) and the element-wise operand queue (5,180, about 82 kbit at full size) are flops and will need RAM macros for layout.
