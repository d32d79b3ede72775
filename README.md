# Dibbler-FHE compute cluster

Dibbler-FHE is the compute cluster of a CKKS homomorphic-encryption
accelerator card for 32-bit RNS limbs at ring dimensions 2^13 to 2^16. Four
identical clusters sit on one chip, each behind two AXI4 masters to HBM and
joined to its neighbors by an AXI4-Stream exchange ring. A host places
limb-level instructions in command rings in memory, and the cluster fetches,
schedules and runs them and reports each one in a completion ring.

```
                 AXI4-Lite        Q-channel, power switch      exchange ring
                     |                      |                     |      ^
   +-----------------v----------------------v---------------------v------|---+
   | always-on slice: dbf_pmr (registers, interrupt, gates)   dbf_xch_fwd    |
   |                  dbf_mem_shim x 2                                       |
   +------------------------------|-------------------------------|----------+
   | compute domain               |                               |          |
   |   dbf_cp  ring fetch, decode, 64-entry window, scoreboard, completions   |
   |     | issue/done                                             |          |
   |     +--> dbf_mem (loads, stores, modulus records) ----> AXI4 m0, m1     |
   |     +--> dbf_ntt (256-lane NTT, transpose frames, twiddles)  |          |
   |     +--> dbf_ewu (256-lane element-wise unit)                |          |
   |     +--> dbf_msa (16 x 128 modular systolic array)           |          |
   |     +--> dbf_aut (automorphisms)                             |          |
   |     +--> dbf_kxu (SHAKE128 key expansion)                    |          |
   |     +--> dbf_p2u (power-of-two limbs)                        |          |
   |     +--> dbf_xch (exchange send and receive) <---------------+          |
   |              ^  chained rows through dbf_stream_switch  |               |
   |   dbf_tcu  modulus table                                                |
   |   dbf_spm  256 banks x 32K words, arbiter, lane permutation network     |
   +-------------------------------------------------------------------------+
```

## Features

Built and tested in this release:

- command processor with four command rings, a 64-entry window with a
  buffer scoreboard, chained pairs, errors with poison, cancel and resume,
  and a completion ring with interrupt coalescing
- scratchpad of 256 lane-interleaved banks with an arbiter, an affine lane
  permutation network and bank light sleep
- NTT unit, forward and inverse, log2 N 13 to 16, 256 coefficients a cycle
- element-wise unit with modular add, subtract, multiply, multiply-accumulate,
  scalar multiply, rescale and the key-switch inner product, two Montgomery
  multipliers a lane
- modular systolic array of 16 x 128 output-stationary PEs with two 72-bit
  accumulator slots each, 256 Montgomery edge reducers, split mode, a row
  register file, base conversion (K 1 to 15) and matrix products (K 64 to
  4,608), with the overflow bound checked exactly at decode
- automorphism unit, X to X^k for odd k in both forms, one row a cycle
- key-expansion unit, SHAKE128 per limb row on a pipelined Keccak-f[1600]
  core with rejection sampling per modulus, chainable into the key-switch
  inner product
- power-of-two limb unit, lift onto up to three scratch primes and Garner
  recovery, chainable to and from the NTT
- memory unit with two AXI4 512-bit masters and port shims for the
  compute-domain reset
- exchange unit with tagged clear-to-send, time-outs and always-on
  forwarding on the AXI4-Stream ring
- register file, interrupt, Q-channel, power-switch control and a clock
  enable for every unit

Known failures, missed targets and weaknesses are listed in
doc/known_issues.rst.

## Documents

| document | contents |
| --- | --- |
| doc/interface.rst | ports, registers, instruction and completion formats, data layout, errors, resets |
| doc/microarchitecture.rst | units and the interfaces between them |
| doc/operations.rst | arithmetic of the array, automorphism, key-expansion, power-of-two and exchange operations |
| doc/cp.rst, spm.rst, ntt.rst, tcu.rst, ewu.rst, mem.rst, pmr.rst, msa.rst, aut.rst, kxu.rst, p2u.rst, xch.rst, common.rst | unit designs |
| doc/model.rst | the transaction-level reference model |
| doc/design_review.rst | review findings, fixes and the tests that cover them |
| doc/verification.rst | test plan, formal proofs and results |
| doc/known_issues.rst | failing tests, missed targets, weaknesses |

## Build and test

The flows use Verilator 5.052, Yosys with slang, slang, SymbiYosys, gcc and
Python 3. `make ci` runs the CI checks, and `.ci/run` installs what they need
and calls it.

| target | what it does |
| --- | --- |
| `make lint` | Verilator -Wall and slang on the full-size and reduced-size builds |
| `make elab` | Yosys reads both builds and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of the FIFO, skid buffer, scratchpad arbiters and stream switch |
| `make test` | unit and top-level tests, printing each stated target beside its measured figure |
| `make long` | full-size top-level measurements too long for CI |
| `make mutants` | runs the mutant table (dv/mutants.tsv) of every unit whose own tests pass |
| `make ci` | lint, elab, formal, mutants, then test, with each stage's wall time |
| `make model` | the Murphi model of the exchange protocol (rumur), outside CI |
| `make eqy-spm-row4` | equivalence proof of one mutant row |
| `make synth-NAME` | ASAP7 synthesis and timing of one block (mont, butterfly, ram, ewu_lane, msa_pe, msa_reducer, msa_seq, keccak_round, kxu_sampler, aut, p2u_lane, xch) |
| `make synth-cluster-reduced` | hierarchical synthesis of the whole cluster at the reduced size |

CI_TIME_PARAGRAPH

## Measured results

Every figure below was printed by the make target named beside it, as a
`FIGURE` line of `make test` or as the report of a synthesis target. Timing
comes from synthesis alone, without placement, at the ASAP7 slow corner and
2.5 ns.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| NTT throughput, 32 back-to-back 2^16 limbs, mixed direction over three moduli, two clusters | 95% of one limb per 512 cycles | 99.05% | `make test-top_ntt_throughput` |
| NTT throughput, same stream, NTT unit alone | 95% | 99.0% | `make test-ntt_full` |
| cycles lost per size change, 2^13 and 2^16 alternating, NTT unit alone | at most 16 | -0.9 | `make test-ntt_full` |
| read and write bursts outstanding per master, two clusters | 32 and 16 | 32 and 16 on both masters | `make test-top_outstanding` |
| read and write bursts outstanding per master, memory unit | 32 and 16 | 32 and 16 on both masters | `make test-mem_full` |
| cycles lost per size change, 2^13 and 2^16 alternating, two clusters | at most 16 | 0 | `make test-top_size_change` |
| scratchpad write grants per loaded row | 1 | 1.00 | `make test-mem_full` |
| element-wise rows per cycle, ADD, KSIP, KSIP with ACC | 0.5, 0.333, 0.2 | 0.500, 0.333, 0.200 | `make test-ewu_full` |
| command processor issue rate | 1 per cycle | 1.00 | `make test-cp_directed` |
| worst setup slack, Montgomery multiplier | 0 ps or more | 675 ps | `make synth-mont` |
| worst setup slack, NTT butterfly | 0 ps or more | 632 ps | `make synth-butterfly` |
| worst setup slack, one element-wise lane | 0 ps or more | 419 ps | `make synth-ewu_lane` |

The top-level test `top_outstanding_reduced` also prints the outstanding
bursts it reaches at the reduced size, where limbs are too short to fill the
masters. Those lines are recorded, not checked. The check of 32 reads and 16
writes at the top level is in `make test-top_outstanding` at full size.

Not yet measured: the array utilization targets, the clock-enable share of
absent units during an NTT stream, quiesced power, whole-cluster layout and
full-size synthesis. See doc/known_issues.rst.
