Known issues
============

This is the one list of failing tests, missed targets, features not yet
built and weaknesses known from tests or analysis. Each line gives the
reason. The test runner reads the names of known failing tests and surviving
mutants from ``dv/known_failures.txt``, which must agree with this list.

Failing tests
-------------

Six reduced-size top-level tests stop at an assertion of ``dbf_spm_sva``,
which is now bound in the top-level testbench. In each, a client drops or
changes a scratchpad read request before its grant, which the scratchpad
interface forbids (doc/spm.rst). Neither fault is fixed, and each test stops
at the first failure, so its later checks do not run.

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``top_random1``, ``top_random2``, ``top_random3``,
       ``top_random_chains2``, ``top_keyswitch``
     - Client 7, the memory unit. Its read port chooses between its two
       write engines round robin in every cycle, so the waiting request of
       one engine is replaced when the other engine becomes valid. Its write
       port chooses between its read engines the same way, so by inspection
       it can break the rule as well.
   * - ``top_random_chains1``
     - Client 0, the NTT unit. Its read valid is gated by the pipe's advance,
       so a waiting read is withdrawn when the result queue fills or a
       row is missing at the join stage.
   * - ``top_matmul_util`` (``make long``)
     - Its utilization check failed at 66.87% against 85% in its last run, made before the memory unit's reads were boosted. See "Array utilization at the top level, full size" below.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - make pnr
     - Not written. The reduced-size layout of the whole cluster has not been attempted.
   * - make synth at full size
     - Synthesis completes and timing does not. ``make synth-netlists-full`` synthesizes all 236 modules (about 2 hours on a loaded machine). The bottom-up timing of ``make synth`` was stopped at the end of the release before the scratchpad, command processor, key-expansion unit and top level had been timed, because ``write_timing_model`` times every input bit of a module separately and the scratchpad has 133,947 port bits, so the top level and the paths between units were not timed. Its per-module reports are dominated by nets that fan out from a unit into all its lanes, banks or macro tiles without buffers (down to -674,919.3 ps in the scratchpad, whose read row register drives the address pins of 65,536 macros), and they need a fan-out limit or placement buffering before they measure logic. The bottom-up timing also times a path that crosses a module boundary against an ideal input transition, so it is optimistic for a path that enters a module through a large fan-out (doc/synthesis.rst).

Missed or unmeasured targets
----------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - Array utilization at the top level, full size
     - Met for base conversion, missed for the matrix product. ``make test-top_bconv_util`` measures 99.51% against 70%. ``make test-top_matmul_util`` measured 66.87% against 85% over 8 column blocks, before the memory unit's reads were boosted, and has not been run since (49,003 cycles for 8 MATMULs of 4,096 cycles each at full use), and every result matches the model. Its program keeps 4 buffer sets and posts the LOAD of block ``b + 3`` after the MATMUL of block ``b`` and ahead of that block's STORE. The first four products run back to back, and each later one waits 3,400 to 4,369 cycles for its LOAD. The cause lay in STOREs held to the age limit beside products, with the LOADs behind them in the memory unit's order of work, and in the read data interleaving of the memory model (see "Stores beside a running product" under Weaknesses), and no program tried reaches the target over a stream longer than its buffering. With 8 buffer sets every LOAD of an 8-block run is posted ahead of every STORE, and the run measures 96.55%, but over 16 blocks the same program measures 67.35% and 4 sets measure 58.78%. In the steady state of either one product issues every 7,800 cycles or so, about 52.5% (doc/verification.rst, "Results"). The earlier program, which posted each block's LOAD behind the STORE before it, measured 44.96%. The array unit alone measures 98.9% on the matrix product (``make test-msa_full``). The whole product (``make util-matmul-full``) and ``make test-top_array_errors_full`` have not been run.
   * - Quiesced power under 5% of NTT-busy power (OpenSTA report_power with post-synthesis activity)
     - Not measured, because no reduced-size netlist has been simulated for activity.
   * - Timing at 2.5 ns
     - Not shown for the whole cluster on this tree. The whole reduced cluster's one OpenSTA run (``make synth-cluster-reduced``) needs about 14 GB, which was not free during this release, so the -4.1 ps miss of its last run (total -656.7 ps, from the NTT modulus register into the flip-flop step table of NTT layer 0) has not been re-timed since the NTT table builder's writes were registered one more cycle and the element-wise, key-expansion, array, power-of-two and command-processor units changed. Every reduced unit except the NTT, array and power-of-two units meets 2.5 ns when linked and timed alone (``make synth-unit-reduced``, worst 163.0 ps in the command processor), but these runs do not time the paths between units, and the three largest units were not run for lack of memory. At the full size the issue stage of the command processor misses by 165.9 ps (``make synth``, ``dbf_cp_issue_p0``), from the head of one unit queue through the window lookups of its pair partner and the round-robin select to the pop of another queue, and no full-size slack exists for the paths between units. Block synthesis without placement meets 2.5 ns for the Montgomery multiplier, Barrett multiply-add, NTT butterfly, element-wise lane, PE, edge reducer, array sequencer at full size, Keccak round stage, key-expansion sampler, automorphism unit (reduced size), power-of-two lane and exchange unit. Nets that fan out from a unit into its lanes are timed without buffers, because ``abc`` buffers only inside a module, and at the reduced size one such cell of the element-wise unit already takes 654 ps to drive 16 lanes, so the full-size figures need placement buffering to mean much. The full-size array core (``make synth-msa_array``) meets it by 1,093.8 ps with the PE and edge reducer as extracted models, after its step controls, time counters and modulus loads were spread over registered copies; its ports are timed only in a parent run, and the bottom-up run above predates that change (its array time counter took 3.1 ns to drive its loads). Reset nets are a false path before placement (doc/synthesis.rst).
   * - CI time under 30 minutes on eight cores
     - Not shown. The last run of ``.ci/run`` on eight cores, made before the test stage started every simulator build at once, had not finished after 78 minutes and was stopped with 76 of 77 tests passed and none failed. The present arrangement (``make ci``) has not been run end to end. Its parts were measured on the shared machine at a load average of 20 to 30 from other builds: every unit simulator and unit test took 2,106 s of wall time and 2,433 s of CPU time, and the two testbench compile units of the reduced-size top level, which took 1,326 s and 1,340 s at -O1, took 79 s of CPU time together without optimization. The full-size two-cluster simulator, whose build took 1,505 s in the last run, and its five tests are expected to be the longest path. A two-core machine has not been tried.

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
     - The full-size cluster synthesizes to 91,211,503 cells (``make synth-netlists-full``), with the NTT unit at 34.5 million, the array at 24.9 million, the power-of-two unit at 18.6 million and the element-wise unit at 6.1 million, against the plan's estimate of 13 million. The whole reduced cluster synthesizes to 5,653,718 cells (``make synth-netlists-reduced``), with the NTT unit at 1.66 million, the array at 1.38 million, the power-of-two unit at 1.21 million and the element-wise unit at 0.40 million, against the plan's estimate of about 800,000.
   * - NTT twiddle multipliers
     - The plan's figure of at most L multipliers for the twiddles is exceeded. The NTT unit uses ``max(2^h, L / 2^(h+1))`` per layer, 480 at full size, because the first inverse layer and the last forward layer each need ``L/2`` distinct twiddles per beat in a fixed layer order.
   * - NTT after a modulus load
     - The NTT unit builds its own twiddle tables after every MODLOAD and holds issue meanwhile, 2,359 cycles at full size. The first NTT after a power-up waits for the same rebuild when a build was cut short.
   * - Memory reads interleaved beat by beat
     - When a slave interleaves read data of different IDs beat by beat, each beat needs its own scratchpad write grant, and a full-size 2^16 load takes about 4,150 cycles instead of about 2,300.
   * - Stores beside a running product
     - Before the memory unit's scratchpad reads were boosted, they ranked last among the clients, while the array reads one scratchpad row in every step of a product. A STORE that ran beside a product then got a row only when its request reached the age limit of 64 cycles, about 62 cycles a row, and every LOAD posted after it waited too, because the memory unit generates bursts and reports in issue order. In ``make test-top_matmul_util`` the first STORE (128 rows) finished 5,414 cycles after the LOAD ahead of it while products ran, against about 1,470 cycles with the array idle. Every row read of the memory unit is now boosted (doc/mem.rst, "Write bursts"), and ``make test-mem_reduced`` and ``make test-mem_full`` pass with the new rate check on the write engines. No top-level test has been run since, at either size, so the effect on a STORE beside a product at the top level is not measured. The second limit remains: the top-level memory model interleaves read beats of different bursts, each interleaved beat then takes its own scratchpad write grant, and a full-size LOAD there takes 3,650 to 4,800 cycles, about as long as a product (4,276 cycles). A LOAD and the STORE of one block together may therefore still exceed one product.
   * - Reduced-size 2-D transfers
     - A reduced-size row is 64 bytes, so 2-D transfers there use one-beat bursts, below the eight-beat minimum that holds at full size.
   * - Partial overlap
     - A destination that partly overlaps a source is undefined in the hardware, while the reference model gives a defined result. Tests do not generate it.
   * - Array output buffer
     - Each array output buffer holds 128 rows at full size, against about 120 rows in flight on the base-conversion stream, so a longer core latency would stall the sequencer.
   * - Array step latency
     - The sequencer's step controls pass through three register stages to keep every control net at 32 loads or fewer, which adds two cycles of fill to each array instruction. The reduced top-level figures fell from 50.41% to 50.33% (matrix product, on the earlier program that posted each block's LOAD behind the STORE before it) and from 47.96% to 47.88% (base conversion). The full-size unit figures are unchanged. The core takes its step controls from the first of these stages, two cycles ahead of the data, so its own copies add no latency.
   * - Enable fan-out after mapping
     - A register copy in the array core enables at most 32 bits, but ASAP7 has no enable flip-flop or 2:1 multiplexer, so each enabled bit becomes two gates and a copy reaches up to 66 gate inputs (``make synth-msa_array``), which synthesis buffers. Inside the PE and the edge reducer one stage valid enables a whole stage and reaches up to 133 and 155 gate inputs. None of these has been checked after placement.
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
     - FIFOs of the memory unit (4,104 and 8,240 bits at the reduced size), the NTT (5,120 and 8,768) and the element-wise operand queue (5,180, about 82 kbit at full size) are flops and will need RAM macros for layout.
