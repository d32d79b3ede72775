Known issues
============

This is the one list of failing tests, missed targets, features not yet
built and weaknesses known from tests or analysis. Each line gives the
reason. The test runner reads the names of known failing tests and surviving
mutants from ``dv/known_failures.txt``, which must agree with this list.

Failing tests
-------------

None are listed at present.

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
     - Not measured. ``make test-top_matmul_util`` and ``make test-top_bconv_util`` were run on the full-size two-cluster simulator, at the lowest scheduling priority beside a CI run, and stopped after 80 minutes without a result. An earlier attempt was stopped after 35 minutes. The array unit alone at full size measures 98.9% on the matrix product and 98.1% on the base conversion (``make test-msa_full``), without memory traffic. ``make test-top_array_errors_full`` was stopped the same way.
   * - Key-expansion rate at the top level
     - Not measured. The rate is printed only by the unit testbench (``make test-kxu_full``: 33.81 to 56.93 words a cycle). No top-level test prints it for the smallest and largest moduli and a modulus just above a power of two.
   * - Quiesced power under 5% of NTT-busy power (OpenSTA report_power with post-synthesis activity)
     - Not measured, because no reduced-size netlist has been simulated for activity.
   * - Timing at 2.5 ns
     - Not shown for the whole cluster on this tree. The whole reduced cluster's one OpenSTA run (``make synth-cluster-reduced``) needs about 14 GB, which was not free during this release, so the -4.1 ps miss of its last run (total -656.7 ps, from the NTT modulus register into the flip-flop step table of NTT layer 0) has not been re-timed since the NTT table builder's writes were registered one more cycle and the element-wise, key-expansion, array, power-of-two and command-processor units changed. Every reduced unit except the NTT, array and power-of-two units meets 2.5 ns when linked and timed alone (``make synth-unit-reduced``, worst 163.0 ps in the command processor), but these runs do not time the paths between units, and the three largest units were not run for lack of memory. At the full size the issue stage of the command processor misses by 165.9 ps (``make synth``, ``dbf_cp_issue_p0``), from the head of one unit queue through the window lookups of its pair partner and the round-robin select to the pop of another queue, and no full-size slack exists for the paths between units. Block synthesis without placement meets 2.5 ns for the Montgomery multiplier, Barrett multiply-add, NTT butterfly, element-wise lane, PE, edge reducer, array sequencer at full size, Keccak round stage, key-expansion sampler, automorphism unit (reduced size), power-of-two lane and exchange unit. Nets that fan out from a unit into its lanes are timed without buffers, because ``abc`` buffers only inside a module, and at the reduced size one such cell of the element-wise unit already takes 654 ps to drive 16 lanes, so the full-size figures need placement buffering to mean much. The array core's shared time counter and valid lines reach hundreds of delay-line macros and thousands of enables at full size without a distribution tree. Reset nets are a false path before placement (doc/synthesis.rst).
   * - CI time under 30 minutes on eight cores
     - Missed. The last run of ``.ci/run`` on eight cores had not finished after 78 minutes and was stopped, with 76 of 77 tests passed, none failed, and the coverage stage not reached. The stages now share one job budget, mutants lint only their own module, and the longest tests start first, but every test waits for both top-level simulators, and the reduced-size top simulator (instrumented for coverage) took 1,977 s to build, most of it in one large compile unit, after which the full-size scratchpad unit test's own instrumented build was still compiling one unit after 40 minutes. The full-size unit simulators need not be instrumented, and building the unit simulators beside the top-level ones and splitting the large compile units are the next steps. A two-core machine would take several times as long.

Mutants
-------

The table ``dv/mutants.tsv`` holds 46 deliberate test bugs: the first 30
were drawn across the units built first, and rows 31 to 46 across the array,
key-expansion, power-of-two, automorphism and exchange units. Rows 4 and 35
are proved equivalent by ``make eqy-spm-row4`` and ``make eqy-msa-row35``.
Two rows are waived, with the reason in the table: row 9 (the spurious
writes of the NTT position row repeat the row being built, and the
serializing MODLOAD keeps every reader away from an index still being
rebuilt; no proof was run) and row 36 (the key-expansion unit's affine
offset, which the scratchpad ignores on the row-mode reads that the unit
always makes). Row 8 is caught only by a bound assertion on the frame-ring
head, because the frame RAM addressing wraps the out-of-range head back onto
the same rows.

Two rows survive and are listed in ``dv/known_failures.txt``:

.. list-table::
   :header-rows: 1

   * - Row
     - Reason
   * - ``mutant-39``
     - The changed default of ``issue_b`` in the power-of-two set-up engine drives only products issued with no destination, which are dropped, so no test at the ports can see it. An eqy proof did not close, because the Montgomery pipeline keeps its state through idle stalls and a bounded proof starts from states the design never reaches. An invariant proof has not been written.
   * - ``mutant-44``
     - The exchange unit's affine read offset, which the scratchpad ignores on the row-mode reads that the unit always makes. It is the same case as the waived row 36, and no waiver is left.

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
   * - Reduced-size 2-D transfers
     - A reduced-size row is 64 bytes, so 2-D transfers there use one-beat bursts, below the eight-beat minimum that holds at full size.
   * - Partial overlap
     - A destination that partly overlaps a source is undefined in the hardware, while the reference model gives a defined result. Tests do not generate it.
   * - Array output buffer
     - Each array output buffer holds 128 rows at full size, against about 120 rows in flight on the base-conversion stream, so a longer core latency would stall the sequencer.
   * - Array step latency
     - The sequencer's step controls pass through three register stages to keep every control net at 32 loads or fewer, which adds two cycles of fill to each array instruction. The reduced top-level figures fell from 50.41% to 50.33% (matrix product) and from 47.96% to 47.88% (base conversion). The full-size unit figures are unchanged.
   * - Full-size elaboration memory
     - ``make elab-full`` needs several gigabytes, because Yosys keeps one module per instance after ``read_slang --keep-hierarchy``. On a machine shared with other builds it has been killed by the kernel for lack of memory.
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
