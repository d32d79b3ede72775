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
   * - coverage target
     - Not added. Every unit now runs at the top level, so line, branch and cover-point coverage belong in CI, but no coverage build exists yet.
   * - make pnr and make synth
     - Not run. Blocks are synthesized one at a time (see the README). The one run of ``make synth-cluster-reduced`` was stopped by the machine's memory limit after 51 minutes, before technology mapping, so no whole-cluster figure exists. The reduced-size layout and the full-size synthesis are still to do.

Missed or unmeasured targets
----------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - Key expansion at 32 words a cycle for every modulus
     - Missed at the worst modulus. ``make test-kxu_full`` measures 31.97 words a cycle for q = 1,908,874,355, which keeps 8/9 of its candidates. A row of 256 words needs eight 1,344-bit blocks there, so the steady state is exactly 32.0 and the start of the stream takes the figure just below it. Other moduli measure 35.35 to 52.28.
   * - Array utilization at the top level, full size
     - Not measured. ``make test-top_matmul_util`` and ``make test-top_bconv_util`` were started on the full-size two-cluster simulator and stopped after 35 minutes without a result, on a loaded machine. The array unit alone at full size measures 98.9% on the matrix product and 98.1% on the base conversion (``make test-msa_full``), without memory traffic. ``make test-top_array_errors_full`` was stopped the same way.
   * - Quiesced power under 5% of NTT-busy power (OpenSTA report_power with post-synthesis activity)
     - Not measured, because no reduced-size netlist has been simulated for activity.
   * - Timing at 2.5 ns
     - Met in block synthesis without placement for the Montgomery multiplier, NTT butterfly, element-wise lane, PE, edge reducer, Keccak round stage, automorphism unit (reduced size), power-of-two lane and exchange unit. The array sequencer meets it at the reduced size (1,266 ps slack) and fails at full size by 14.7 ns before placement, all of it one unbuffered row register file address driving 1,024 macros, which buffering at placement must fix. The key-expansion sampler, the power-of-two control and set-up engine, and the control paths of the NTT, element-wise unit and command processor are not timed.
   * - CI time under 30 minutes on eight cores
     - Missed. A full run of ``.ci/run`` took 53 minutes (3,199 s) on eight cores while other builds shared the machine for its first half. The longest stages are the full-size elaboration (38 minutes), the full-size simulator build (38 minutes) and the mutants (31 minutes), which run side by side, followed by 16 minutes of tests. A two-core machine would take about four times as long.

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
     - The 2,048 PEs and 256 edge reducers come to about 24.4 million cells at full size and the element-wise lanes to about 5.5 million (21,511 cells a lane with one multiply-add), against the plan's estimate of 13 million for the whole cluster.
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
   * - Array split mode at the reduced size
     - Split mode needs two reads per step where a scratchpad row is as wide as the array, so it runs at half rate there (design-review finding DR-17). ``top_bconv_util_reduced`` measures 48.0% for that reason, and the full-size figure is not affected.
   * - Power-of-two recovery inputs
     - P2RECOVER with a residue at or above its prime gives an undefined word, while the reference model reduces it first. A modulus that is odd but not prime gives wrong recoveries without an error, because the unit inverts the primes by Fermat's theorem.
   * - Power-of-two unit source length
     - ``rtl/p2u/dbf_p2u.v`` has about 780 lines, above the 600-line split guideline.
   * - Bank wake ahead of use
     - In ``top_bank_sleep`` one request met a bank that was still waking and waited 2 cycles, so the units' wake pulses do not always wake a bank ahead of use.
   * - Exchange priority
     - Forwarded beats always go ahead of a cluster's own, so heavy through-traffic can hold back a cluster's packets until the RECV at the other end times out.
   * - Exchange model scope
     - The Murphi model covers two clusters and does not cover the wrap of the 8-bit receive number.
   * - SEND status
     - A SEND that ends OK has sent every row. Only the RECV status says that the rows arrived.
   * - Stream switch route queues
     - When a route meets a full producer queue while its consumer queue has room, or the reverse, the two queues disagree and both units can stall. The switch flags this on ``route_overflow``, which ``dbf_cluster`` leaves unconnected. Whether the command processor can send such a route has not been checked.
   * - Flop FIFOs over 4,096 bits
     - FIFOs of the memory unit (4,104 and 8,240 bits at the reduced size), the NTT (5,120 and 8,768) and the element-wise operand queue (5,180, about 82 kbit at full size) are flops and will need RAM macros for layout.
