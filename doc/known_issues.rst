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
   * - Modular systolic array (ROWLOAD, BCONV, MATMUL)
     - Not built. Its instructions pass decode and finish with UNIT_ABSENT. The array utilization targets and the 72-bit accumulator invariant are not measured.
   * - Key-expansion unit (KEYEXP)
     - Not built. Finishes with UNIT_ABSENT. The reference model implements it.
   * - Power-of-two limb unit (P2LIFT, P2RECOVER)
     - Not built. Finishes with UNIT_ABSENT. The reference model implements it.
   * - Automorphism unit (AUTO)
     - Not built. Finishes with UNIT_ABSENT. The scratchpad's affine lane map that it needs is built and tested.
   * - Exchange unit (SEND, RECV)
     - Not built. Finishes with UNIT_ABSENT. Packets addressed to the cluster are absorbed by the always-on forwarding slice, which forwards all other packets. The tagged clear-to-send rule is specified only.
   * - coverage and formal targets
     - Not added. They join CI once every unit runs at the top level.
   * - make pnr and make synth
     - Not run. Only blocks have been synthesized (see the README). The whole-cluster layout at the reduced size and the full-size synthesis are still to do.

Missed or unmeasured targets
----------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - State
   * - Array utilization (85% on the matrix product, 70% on base conversion)
     - Not measured, because the array is not built.
   * - Clock enables of the array, automorphism, key-expansion and power-of-two units under 1% of cycles during an NTT-only stream
     - Not measured. These units are absent, so their gates never open, but no test counts it yet.
   * - Quiesced power under 5% of NTT-busy power (OpenSTA report_power with post-synthesis activity)
     - Not measured, because no reduced-size netlist has been simulated for activity.
   * - Timing at 2.5 ns
     - Met in synthesis for the Montgomery multiplier, the NTT butterfly, one element-wise lane, the scratchpad write arbiter and a RAM macro, without placement. The control paths of the NTT, element-wise unit and command processor are not timed.
   * - CI time
     - A CI run took about 50 minutes on eight cores, against the ten minutes aimed at. Most of it goes to the full-size simulator builds, the full-size elaboration (about nine minutes) and the full-size top-level tests, whose simulator is built without C++ optimization.

Mutants
-------

The table ``dv/mutants.tsv`` holds 30 deliberate test bugs. Row 4 is proved
equivalent by ``make eqy-spm-row4``. Row 9 survives and is waived, because
every spurious write of the NTT position row repeats the row of the index
being built and the build's final write leaves the same table, so only a
reader of an index still being rebuilt could see it, which the serializing
MODLOAD rules out. No proof was run for row 9. Row 8 is caught only by a
bound assertion on the frame-ring head, because the frame RAM addressing
wraps the out-of-range head back onto the same rows.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Detail
   * - NTT twiddle multipliers
     - The plan's figure of at most L multipliers for the twiddles is exceeded. The NTT unit uses ``max(2^h, L / 2^(h+1))`` per layer, 480 at full size, because the first inverse layer and the last forward layer each need ``L/2`` distinct twiddles per beat in a fixed layer order.
   * - Element-wise area
     - Each element-wise lane has four Montgomery multipliers, about 18.6 million cells at 256 lanes, more than the plan's estimate for the whole cluster. Time-sharing the multipliers between operations would reduce it.
   * - NTT after a modulus load
     - The NTT unit builds its own twiddle tables after every MODLOAD and holds issue meanwhile, 2,359 cycles at full size. The first NTT after a power-up waits for the same rebuild when a build was cut short.
   * - Memory reads interleaved beat by beat
     - When a slave interleaves read data of different IDs beat by beat, each beat needs its own scratchpad write grant, and a full-size 2^16 load takes about 4,150 cycles instead of about 2,300.
   * - Reduced-size 2-D transfers
     - A reduced-size row is 64 bytes, so 2-D transfers there use one-beat bursts, below the eight-beat minimum that holds at full size.
   * - Partial overlap
     - A destination that partly overlaps a source is undefined in the hardware, while the reference model gives a defined result. Tests do not generate it.
