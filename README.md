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
  scalar multiply, rescale and the key-switch inner product, one Barrett
  multiply-add a lane
- modular systolic array of 16 x 128 output-stationary PEs with two 72-bit
  accumulator slots each, 256 Montgomery edge reducers, split mode, a row
  register file, base conversion (K 1 to 15) and matrix products (K 64 to
  4,608), with the overflow bound checked exactly at decode
- automorphism unit, X to X^k for odd k in both forms, one row a cycle
- key-expansion unit, SHAKE128 per pair of limb rows on a pipelined Keccak-f[1600]
  core with rejection sampling per modulus, chainable into the key-switch
  inner product
- power-of-two limb unit, lift onto up to three scratch primes and Garner
  recovery, chainable to and from the NTT
- memory unit with two AXI4 512-bit masters, loads and stores on two
  streams kept in memory order, burst buffers for interleaved read data and
  port shims for the compute-domain reset
- exchange unit with tagged clear-to-send, time-outs and always-on
  forwarding on the AXI4-Stream ring
- register file, interrupt, Q-channel, power-switch control, isolation clamps
  on every output of the compute domain and a clock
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
| doc/verification.rst | test plan, coverage, formal proofs and results |
| doc/synthesis.rst | module-by-module synthesis and timing at both sizes |
| doc/known_issues.rst | failing tests, missed targets, weaknesses |

## Build and test

The flows use Verilator 5.052, Yosys with slang, slang, SymbiYosys, gcc and
Python 3. `make ci` runs the CI checks, and `.ci/run` installs what they need
and calls it.

| target | what it does |
| --- | --- |
| `make lint` | Verilator -Wall and slang on the full-size and reduced-size builds |
| `make elab` | Yosys reads both builds and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of the FIFO, skid buffer, scratchpad arbiters, stream switch, command window order, issue stage with its wait bounds, power sequencer, exchange unit with the RECV finish bound, and memory-unit order, proved unbounded with a cover run of the cases it reaches |
| `make test` | unit and top-level tests, printing each stated target beside its measured figure |
| `make long` | full-size top-level measurements too long for CI |
| `make sim-full-opt` | the optimized full-size simulator that the array and key-expansion runs of `make long` use |
| `make mutants` | runs every row of the mutant table (dv/mutants.tsv) and prints a count of each verdict |
| `make coverage` | merges the line, branch and cover-point data of a `make test COVERAGE=1` run and checks the 90% goals after the exclusions in dv/coverage/exclusions.txt |
| `make ci` | every CI stage as one job of a single make: lint, elab, formal, mutants, test on instrumented simulators, then coverage, each with its wall and CPU time |
| `make model` | the Murphi model of the exchange protocol (rumur), outside CI |
| `make eqy-spm-row4`, `make sby-spm-row7`, `make eqy-msa-row35`, `make eqy-kxu-row36`, `make eqy-p2u-row39`, `make eqy-xch-row44`, `make sby-ntt-row9` | equivalence proofs of seven mutant rows |
| `make synth-NAME` | ASAP7 synthesis and timing of one block (mont, barrett, butterfly, ram, ewu_lane, msa_pe, msa_reducer, msa_seq, msa_seq_reduced, keccak_round, kxu_sampler, aut, p2u_lane, xch) |
| `make synth-msa_array` | ASAP7 synthesis and timing of the full-size array core, with the PE and edge reducer as extracted timing models, and its fan-out report (doc/synthesis.rst) |
| `make synth-spm`, `make synth-ntt`, `make synth-ntt_frames` | ASAP7 synthesis of the full-size scratchpad, NTT unit or NTT frames with the named children as black boxes, and its fan-out report, without timing (doc/synthesis.rst) |
| `make synth-ewu_fanout`, `make synth-p2u_fanout`, `make synth-aut_fanout` | ASAP7 synthesis of the full-size element-wise, power-of-two or automorphism unit, flattened with its lanes as black boxes, and its fan-out report (doc/synthesis.rst) |
| `make synth-spm_stages` | the worst path into each pipeline stage of the full-size scratchpad, on the netlists of `make synth-unit-full SYN_UNIT=dbf_spm_p0` (doc/spm.rst) |
| `make synth-cp_issue` | ASAP7 synthesis and timing of the full-size command-processor issue stage, flattened, with the worst path of each kind |
| `make synth-cp` | the full-size command processor split at its own modules, synthesized and timed linked |
| `make synth-split-reduced`, `make synth-split-full` | the split of either size into one netlist per module and parameter set |
| `make synth-netlists-reduced`, `make synth-netlists-full` | synthesis of every module of the split, with the cells per unit |
| `make synth-cluster-reduced` | the reduced cluster, with fan-out buffer trees in every module, linked whole and timed in one OpenSTA run |
| `make synth-unit-reduced SYN_UNIT=MODULE` | one unit of the reduced cluster linked and timed alone, with the same buffer trees |
| `make synth` | the full-size cluster, with the same buffer trees, timed bottom-up with extracted timing models |
| `make pnr`, `make pnr BLOCK=NAME` | the stock OpenROAD flow from syn/config.mk and syn/constraint.sdc on each block of the reduced cluster listed in syn/pnr.mk, or on the named ones, and a table of cells, area, utilization, routed nets, DRC count, unrouted nets and worst setup and hold slack at both corners, failing on any missing report, unrouted net, violation or negative slack |
| `make synth-unit-full SYN_UNIT="MODULE ..."` | the full-size subtrees of the given modules synthesized and timed bottom-up |

Synthesis splits the cluster at its module boundaries. Every module and
parameter set is synthesized once in its own Yosys run, however many
instances it has (one run for the 2,048 PEs, one per kind for the 1,024 NTT
butterflies), with the same ASAP7 libraries and 2.5 ns target. The split
gives 145 modules at the reduced size and 233 at the full size, and
`SYN_JOBS=N` runs N module jobs at a time. Before timing, every module
netlist gets buffer trees of at most 16 loads and 16 fF a driver for its
high-fanout nets, in place of those of placement. The reduced cluster is
then timed whole. At the full size each module is timed once with its children
replaced by the timing models of their own runs, or linked as netlists
where a child has no registers or too many port bits for a model, so every
register-to-register path is timed, but a path that crosses into a modeled
child is timed against a model of the far side, which sees an ideal input
transition (doc/synthesis.rst).

`make ci` runs every stage as a job of one make within JOBS slots and prints
each stage's wall and CPU time and the wall time of every simulator build.
The test stage starts every simulator build at once, the top-level ones
first, and only the reduced-size simulators are instrumented for coverage.
A failed test fails CI unless dv/known_failures.txt lists it with the
exact messages that it fails with, and any other failure of a listed test
still fails CI (Dibbler-FHE cluster verification plan, "Known failures").
The `.ci/run` of this release, in a fresh clone with an empty HOME and
compiler cache on an eight-core machine, passed every stage in 1,806 s,
6 s over the 30 minutes aimed at (Known issues, "Missed or unmeasured
targets"). All 116 tests passed, the mutants gave 39 rows killed and 7
proved equivalent, and coverage was 99.81% of lines and 99.50% of
branches.

## Measured results

Every figure below was printed by the make target named beside it, as a
`FIGURE` line of a test or as the report of a synthesis target. Timing comes
from synthesis alone, without placement, at the ASAP7 slow corner and 2.5 ns.
Targets marked long run outside CI (`make long` or their own name).

| figure | target | measured | make target |
| --- | --- | --- | --- |
| NTT throughput, 32 back-to-back 2^16 limbs, mixed direction over three moduli, two clusters | 95% of one limb per 512 cycles | 99.04% | `make test-top_ntt_throughput` |
| NTT throughput, same stream, NTT unit alone | 95% | 99.0% | `make test-ntt_full` |
| cycles lost per size change, 2^13 and 2^16 alternating, NTT unit alone | at most 16 | -0.9 | `make test-ntt_full` |
| cycles lost per size change, 2^13 and 2^16 alternating, two clusters | at most 16 | 0 | `make test-top_size_change` |
| read and write bursts outstanding per master, two clusters | 32 and 16 | 32 and 16 on both masters | `make test-top_outstanding` |
| read and write bursts outstanding per master, memory unit | 32 and 16 | 32 and 16 on both masters | `make test-mem_full` |
| scratchpad write grants per loaded row | 1 | 1.00 | `make test-mem_full` |
| LOAD of 2^16 words with read data interleaved beat by beat, memory unit at full size | at most 1.10 times the load with bursts returned whole (2,499 cycles) | 2,279 cycles (2,272 whole) | `make test-mem_interleave_full` |
| LOAD of 2^16 words at a read latency of 40 cycles, each beat between beats of other bursts, memory unit at full size | at most 1.05 times the load with bursts returned whole (2,217 cycles) | 2,116 cycles (2,112 whole) | `make test-mem_interleave_rate_full` |
| MAC utilization, K = 256 and M = 128 products (4 of the 256 MATMULs of the 128 x 256 by 256 x 65,536 product), array unit alone at full size | 85% | 98.9% | `make test-msa_full` (long) |
| MAC utilization, base conversion from 12 to 24 limbs at 2^16 in split mode, array unit alone at full size | 70% | 98.1% | `make test-msa_full` (long) |
| MAC utilization, 128 x 256 by 256 x 2,048 product (8 of the 256 column blocks) with B loaded from HBM and C stored, two clusters, full size | 85% | 89.53% | `make test-top_matmul_util` (long) |
| MAC utilization, base conversion from 12 to 24 limbs at 2^16 in split mode, two clusters, full size | 70% | 99.51% | `make test-top_bconv_util` (long) |
| clock-enabled share of the array, automorphism, key-expansion and power-of-two units during an NTT-only stream of 32 limbs of 2^16 | under 1% each | 0.00% each | `make test-top_gate_share` (long) |
| the same over 32 limbs of 2^8 | under 1% each | 0.00% each | `make test-top_gate_share_reduced` |
| idle cycles before a bank enters light sleep, and wake cycles a request waited | 1,024, at most 4 | 1,025 and 0; no request met a sleeping or waking bank | `make test-top_bank_sleep` |
| key-expansion words per cycle at full size for q = 65,537, 2^31 - 1, 2^30 + 3 and 1,908,874,355 | 32 | 56.93, 39.06, 36.02 and 33.81 | `make test-kxu_full` |
| key-expansion words per cycle for the same moduli, two clusters, full size, 2 KEYEXPs per modulus | 32 | 55.63, 38.39, 35.34 and 33.30 | `make test-top_kxu_rate` |
| key-expansion words per cycle for the same moduli, two clusters, full size, 8 KEYEXPs per modulus | 32 | 56.94, 39.07, 35.97 and 33.83 | `make test-top_kxu_rate_long` (long) |
| automorphism words per cycle at full size | 256 | 256.0 | `make test-aut_full` |
| power-of-two words written per cycle, back-to-back P2LIFT, full size | 256 | 256.0 | `make test-p2u_full` |
| exchange beats per cycle at 2^16 without stalls | 1 | 1.000 | `make test-xch_full` |
| element-wise rows per cycle, ADD, KSIP, KSIP with ACC | 0.5, 0.333, 0.2 | 0.500, 0.333, 0.200 | `make test-ewu_full` |
| command processor issue rate | 1 per cycle | 1.00 | `make test-cp_directed` |
| line and branch coverage of `rtl/`, every instrumented reduced-size run of the test target, after exclusions | 90% each | 99.81% and 99.50%, every labelled cover point hit (55) | `make coverage` after `make test COVERAGE=1` |
| worst setup slack and cells, Montgomery multiplier | 0 ps or more | 675 ps | `make synth-mont` |
| worst setup slack, NTT butterfly | 0 ps or more | 632 ps | `make synth-butterfly` |
| worst setup slack and cells, one element-wise lane | 0 ps or more | 562.2 ps, 21,511 cells | `make synth-ewu_lane` |
| worst setup slack and cells, Barrett multiply-add | 0 ps or more | 793.2 ps, 19,368 cells | `make synth-barrett` |
| worst setup slack and cells, array PE | 0 ps or more | 1,057 ps, 9,278 cells | `make synth-msa_pe` |
| worst setup slack and cells, array edge reducer | 0 ps or more | 687 ps, 21,044 cells | `make synth-msa_reducer` |
| worst setup slack and cells, array sequencer with its row register file at full size | 0 ps or more | 1,338 ps, 117,167 cells | `make synth-msa_seq` |
| worst setup slack, array sequencer at the reduced size | 0 ps or more | 1,329 ps | `make synth-msa_seq_reduced` |
| worst setup slack and cells, array core at full size with the PE and edge reducer as extracted models (ports not timed) | 0 ps or more | 1,093.8 ps, 172,643 cells, largest control net 66 gate inputs | `make synth-msa_array` |
| cells and largest net driven by a register, scratchpad at full size with its children as black boxes | none | 569,819 cells, 129 loads (12,049 before its copies), before the read select copies, not repeated since | `make synth-spm` |
| cells and largest net driven by a register, NTT unit at full size with its children as black boxes | none | 149,601 cells, 64 loads (8,196 before its copies) | `make synth-ntt` |
| cells and largest net driven by a register, NTT frames at full size | none | 76,101 cells, 38 loads | `make synth-ntt_frames` |
| most lane inputs on one net, element-wise unit at full size (lanes as black boxes, not timed) | 32 or fewer | 32, 112,867 cells without lanes | `make synth-ewu_fanout` |
| most lane inputs on one net, power-of-two unit at full size (lanes as black boxes, not timed) | 32 or fewer | 32, 162,962 cells without lanes | `make synth-p2u_fanout` |
| most lane inputs on one net, automorphism unit at full size (lanes as black boxes, not timed) | 32 or fewer | 32, 23,439 cells without lanes | `make synth-aut_fanout` |
| worst setup slack and cells, command-processor issue stage at full size (register to register, and through the 500 ps port budgets) | 0 ps or more | 1,254.1 ps and 444.9 ps, 178,866 cells | `make synth-cp_issue` |
| worst setup slack and cells, command processor at full size, linked alone | 0 ps or more | 243.5 ps (421.0 ps between registers), 610,986 cells, reset timed (worst reset path 993.8 ps) | `make synth-cp` |
| worst setup slack and cells, key-expansion sampler at 256 lanes | 0 ps or more | 1,095.7 ps, 225,855 cells | `make synth-kxu_sampler` |
| worst setup slack and cells, one Keccak stage of four rounds | 0 ps or more | 513.7 ps, 60,986 cells | `make synth-keccak_round` |
| worst setup slack and cells, automorphism unit at the reduced size | 0 ps or more | 1,126.3 ps, 9,523 cells | `make synth-aut` |
| worst setup slack and cells, one power-of-two lane | 0 ps or more | 513.7 ps, 67,513 cells | `make synth-p2u_lane` |
| worst setup slack and cells, exchange unit at full size | 0 ps or more | 1,247.2 ps, 123,997 cells | `make synth-xch` |
| cells, whole cluster at the reduced size | none | 5,652,512 | `make synth-netlists-reduced` |
| worst setup slack and total negative slack, whole cluster at the reduced size, linked, without buffer trees | 0 ps or more | -205.0 ps and -2,436.5 ps, missed (compute-domain reset net into the power manager's clock-gate ready logic) | `make synth-cluster-reduced` before the fan-out buffering |
| worst setup slack and total negative slack, whole cluster at the reduced size, linked, with buffer trees | 0 ps or more | 707.3 ps and 0 (ring TAIL register to the fetch stage's reserved total) with the reset timed and every block on its own reset copy, worst reset path 998.1 ps; -959.4 ps and -12,188,366 ps, missed, before the copies (compute-domain reset gate through the scratchpad's write arbitration) | `make synth-cluster-reduced` |
| worst setup slack of the full-size NTT, power-of-two, element-wise and automorphism units, each with its subtree | 0 ps or more | 655.5 ps (NTT twiddle tables) to 1,296.4 ps | `make synth-unit-full` |
| worst setup slack of the full-size scratchpad with its subtree and tile groups | 0 ps or more | 985.7 ps (from `bank_ready` through the write arbiter to a first write setting), 45.4 ps before `bank_ready` was registered | `make synth-unit-full SYN_UNIT=dbf_spm_p0` |
| worst setup slack, full-size issue stage of the command processor, before its registered queue heads | 0 ps or more | -165.9 ps, total -1,179.5 ps, missed (logic); fixed since, see `make synth-cp_issue` | `make synth-unit-full` |
| worst setup slack of the full-size memory, exchange, modulus-table and power-manager units, forwarder, shims and reset synchronizer | 0 ps or more | 1,158.4 ps (memory controller) to 2,361.3 ps, with the reset nets then a false path | `make synth-unit-full` |
| worst setup slack of the full-size always-on slice with its power manager, shims, forwarder and reset synchronizer, reset nets timed | 0 ps or more | 1,469.3 ps (synchronizer output through the power manager to a shim's compute-domain reset) to 2,361.3 ps, before the reset copies, not run since | `make synth-unit-full SYN_UNIT=dbf_cluster_aon_p0` |
| cells, whole cluster at full size | none | 88,775,645 | `make synth` |
| worst setup slack and worst reset path, whole cluster at full size, bottom-up, every module synthesized, reset timed (same tree as the line above) | 0 ps or more | 256.5 ps (array write mask through the scratchpad's write arbitration to the key-expansion unit's write ready), total negative slack 0 at every level, worst reset path 884.2 ps | `make synth` |
| worst setup slack, command processor at the reduced size, linked alone | 0 ps or more | 330.3 ps (`cfg_ring_size` to the fetch stage's reserved total), worst reset path 1,294.5 ps | `make synth-unit-reduced SYN_UNIT=dbf_cp_p0` |
| worst setup slack and worst reset path, always-on slice at the reduced size, linked alone | 0 ps or more | 737.1 ps (cluster clock gate to `clk_compute`) and 1,485.6 ps (reset copy of the port handshakes to `m0_axi_rready`), with the reset copies and the slice's clock gates | `make synth-unit-reduced SYN_UNIT=dbf_cluster_aon_p0` |
| worst setup slack and worst reset path, power manager at the reduced size, linked alone | 0 ps or more | 1,280.1 ps (`pwr_down_ack` to `retained_hold_next`) and 1,313.2 ps (`rst` to `compute_hold_next`) | `make synth-unit-reduced SYN_UNIT=dbf_pmr_p0` |
| worst setup slack and worst reset path of every other unit of the reduced compute domain (NTT, array, power-of-two, element-wise, key-expansion, memory, scratchpad, exchange, automorphism, modulus table, stream switch), each linked alone with `rst` at the 500 ps port budget | 0 ps or more | 473.9 ps (scratchpad, request input to ready output) to 1,341.4 ps, and 576.1 ps (scratchpad, `rst` to `s_wr_req_ready`) to 1,834.4 ps | `make synth-unit-reduced SYN_UNIT=MODULE` |
| layout at the reduced size of the blocks listed in syn/pnr.mk: nets routed, DRC violations, worst setup and hold slack at the slow and fast corners | all routed, 0, 0 ps or more | 8 of 28 blocks laid out clean with the present port constraints (pair stage, poison stage, power manager, exchange receiver, write arbiter, sleep controller, automorphism lane, read arbiter): all routed, 0 violations, worst setup 193.3 ps, worst hold 36.7 ps, the poison stage and power manager before their present reset terms and held ring requests; 3 over the 60,000 cells of one run (Keccak stage, power-of-two lane, command fetch); exchange forwarder killed twice for lack of memory in detailed routing, after a clean global route; the Montgomery multiplier and completion writer clean only with the earlier constraints; the rest not run | `make pnr BLOCK=NAME` |
| NTT-busy power, quiesced power and their ratio at the reduced size (OpenSTA report_power with post-synthesis activity, summed per unit, with only the always-on slice, modulus table and stream switch as netlists in the busy run) | quiesced under 5% of busy | 29.20 mW busy (lower bound), 0.558 mW quiesced, ratio at most 1.91% (73.8% if the compute domain were left powered) | `make power` |
| gate-level top-level test on two clusters, reduced netlist | passes | `smoke` passed with the always-on slice, modulus table and stream switch as netlists, every other unit RTL | `make gate-sim` |
| control outputs known after reset from X in Icarus, reduced netlist | every port known | all 24 known in six groups of units as netlists; the lanes, layers, array cells and sampler were not started from X | `make gate-reset` |

The array-unit figures come from its own testbench with a scratchpad model,
so they exclude memory traffic. The two-cluster figures include loads and
stores. The full-size NTT, size-change, outstanding-burst and key-expansion
figures of the two clusters were printed by `.ci/run` on this release.
The base-conversion and gate-share figures were measured on earlier trees,
before the memory unit and the NTT unit held their scratchpad requests until
granted and before the unit control copies, which do not change the
clock-enable logic or the order of the array's work. The two-cluster
matrix-product figure covers the first 8 column blocks of the product, as
`make test-top_matmul_util` runs it, and the whole product of 256 blocks
(`make util-matmul-full`) measures 96.94% (1,081,651 cycles for 2^31 MACs on two clusters at full size, product checked against the model, 3 h 26 min on its four-thread simulator). It measured 66.87% before the memory unit's scratchpad reads were boosted and 89.53% after, on the released RTL. The reduced-size
top-level tests also print utilization (91.78% on the matrix product with
`make test-top_matmul_util_reduced` and 47.88% on the base conversion with
`make test-top_bconv_util_reduced`, in `.ci/run` on this release). The
reduced base conversion is below the full-size target by design, because
split mode runs at half rate where a row is as wide as the array. The
top-level test `top_outstanding_reduced` prints the outstanding bursts it
reaches at the reduced size, where limbs are too short to fill the masters.
Those lines are recorded, not checked.

Timing comes from module netlists with buffer trees in place of those of
placement (doc/synthesis.rst). Reset nets are timed as data like every
other net, with no timing exception, and every block takes its reset from a
register copy of its own. With those copies the whole reduced cluster
meets 2.5 ns by 707.3 ps with the reset timed, where it missed by 959.4 ps
before them. At the full size `make synth` times the whole cluster
bottom-up with the reset timed and meets 2.5 ns by 256.5 ps
(doc/synthesis.rst, "Full size with the slot table").
The full-size command processor meets 2.5 ns when linked and timed
alone (`make synth-cp`) since its issue stage keeps registered queue heads.
Line and branch coverage is 99.81% and 99.50%
(doc/verification.rst). Gate-level simulation and the reset
check from X cover only part of the netlist, and most blocks are not laid
out. See doc/known_issues.rst.
