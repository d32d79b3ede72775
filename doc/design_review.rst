Design review
=============

The cluster plan was reviewed before design work by reviewers who had no part
in it and worked from the requirements and the plan alone. Each row below is
a fault they showed with a concrete case, the change made to the plan, and
the test or run that shows the change holds. A second review of the plan
added the rows from DR-20 on, and a review of the changed memory path and
control fan-out added DR-25 to DR-31. Row DR-32 was found in a reading of the
RTL after it was written, DR-33 in the gate-level power runs, DR-34 by a
directed test of the power manager, DR-35 by a top-level random test, and
DR-36 and DR-37 by directed top-level tests of a failed store's report. A
row whose fix or test is not in this release says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A chained NTT is the last instruction of a fetch burst. Other rings fill the window before its consumer arrives, and the producer blocks every younger NTT. The same pair also hangs when one half fails decode, the halves disagree on size, or a beta 0 lift feeds an NTT.
     - serious
     - The fetcher holds a producer that ends a burst until its consumer arrives, so the pair enters the window in one step. Decode checks the pair as one and fails both halves. The oldest waiting pair reserves both units. An error after issue still moves every row of the stream.
     - ``top_chain`` (a producer ending a fetch burst, an illegal pair), ``cp_directed`` (pairs split across bursts and rings, pairs waiting at TAIL)
   * - DR-02
     - An in-place pair (scalar multiply of X chained into an inverse NTT writing X) has a WAR hazard on its own producer, so neither half can issue.
     - serious
     - A pair counts as one instruction reading both halves' sources and writing the consumer's destinations.
     - ``top_chain`` (SMUL into INTT in place), ``cp_directed``
   * - DR-03
     - A load fails on burst 40 while a younger inner product of its ring has issued and a younger NTT waits on the loaded buffer. Cancelling the issued one corrupts or repeats it, and the NTT reads half-loaded data.
     - serious
     - Only younger unissued instructions of the ring are cancelled, in the cycle the failed one leaves the window. A failed load poisons its buffers, and later readers fail until they are rewritten. RING_RESUME restarts the ring.
     - ``top_axi_errors``, ``cp_directed``, ``cp_random`` (seeds with errors)
   * - DR-04
     - A reset in mid-transform clears the AXI masters while memory still owes read bursts and W beats, so stale data is taken as the next fetch.
     - serious
     - A port shim in the always-on slice finishes started write bursts with WSTRB zero and absorbs owed responses before it forwards new requests.
     - ``top_reset``, ``top_soft_reset``, ``mem_reduced`` and ``mem_full`` (compute resets through the shims)
   * - DR-05
     - A quiesced, reset or gated cluster stops forwarding exchange packets, and the ring deadlocks.
     - serious
     - Forwarding sits in the always-on slice. Exchange waits have a programmable time-out.
     - ``top_exchange`` (forwarding through SOFT_RESET and quiescence), ``xch_reduced`` and ``xch_full`` (time-outs, a reset of one side in mid-transfer while the other forwards), ``top_xch_transfer`` (time-outs and a compute reset of one cluster at the top level)
   * - DR-06
     - A send waits 20,000 cycles for clear-to-send, its banks sleep after 1,024 idle cycles, and its first read waits for ever.
     - serious
     - A request that meets a sleeping bank wakes it and waits the wake time. The banks also wake while a unit has an instruction waiting in the window, and stay awake while the command processor counts the unit busy, from issue to its done report.
     - ``spm`` (requests meeting sleeping banks, wake pulses), ``top_bank_sleep`` (no request after issue meets a sleeping or waking bank)
   * - DR-07
     - An automorphism with k = 5 at 2^16 in place overwrites row 255 in cycle 51 and reads it in cycle 255. Base conversion and matrix products in place fail alike.
     - serious
     - Decode rejects these with OVERLAP when the destination overlaps a source.
     - ``cp_directed`` and ``cp_random`` (every decode status in table order), ``top_array_errors`` (array products with overlapping spans), ``top_auto`` (an automorphism in place)
   * - DR-08
     - The reduced-size cluster is about 800,000 cells flat, against about 80,000 that one layout run can hold.
     - serious
     - Layout hardens the modular multiplier, PE, edge reducer and Keccak round as macros from one SDC, and the layout build shrinks the window and moduli to 16.
     - not yet run (make pnr)
   * - DR-09
     - Quiesced power keeps the 64-entry window clocked, which alone is 10 to 20% of NTT-busy power.
     - serious
     - After the Q-channel accept one cluster clock gate stops everything but the always-on slice.
     - ``pmr`` (cluster gate closed after the accept); quiesced power not yet measured
   * - DR-10
     - With transpose frames in the main banks, a load during an NTT stream gets 0.25 words a cycle and a chained NTT drops to 67%.
     - serious
     - Transpose-frame banks of 3 N_max / L words sit beside the main banks, inside the NTT unit.
     - ``ntt_full`` (99.0% with frames inside the NTT unit), ``top_ntt_throughput``
   * - DR-11
     - Key expansion masked to the bit length of q keeps only q / 2^b of its candidates, 21 words a cycle for some moduli.
     - serious
     - Candidates of b + 3 bits are kept below the largest multiple kq that fits and reduced, so at least 8/9 are kept. Each pair of limb rows shares one SHAKE128 stream, because with a stream per row the unused end of each row's last block held the worst modulus at 32 words a cycle.
     - ``model_check`` (sampling rule of the reference model), ``kxu_reduced`` and ``kxu_full`` (words per cycle for the smallest, largest and just-above-a-power-of-two moduli and for 1,908,874,355), ``top_keyexp``
   * - DR-12
     - The evaluation order left to the NTT made the automorphism non-affine at 2^13.
     - serious
     - Evaluation index E sits at row E mod R and lane E div R, so automorphisms are affine in both forms.
     - ``model_check`` (automorphisms in both forms), ``spm`` (every affine map at the reduced size), ``aut_reduced`` and ``aut_full`` (one row a cycle in both forms), ``top_auto`` (NTT of a coefficient-form automorphism equals the evaluation-form automorphism of the NTT)
   * - DR-13
     - 16-lane DMA writes take a whole grant each, so a key switch streaming from memory runs at two thirds of the memory rate.
     - minor
     - The memory unit writes each burst as one row, one grant.
     - ``mem_full`` (one scratchpad write grant per loaded row)
   * - DR-14
     - Eight-beat store bursts with 16 writes outstanding cover 128 of 208 cycles of latency.
     - minor
     - Loads and stores use 16-beat bursts.
     - ``mem_full``, ``top_outstanding`` (16-beat bursts, 32 reads and 16 writes outstanding)
   * - DR-15
     - The modular multiplier needs 7 to 8 stages, so a pass takes 80 to 100 cycles, near the 16-cycle size-change allowance under one-deep interleave.
     - minor
     - The NTT scheduler starts a further pass one when the next pass two is not drained.
     - ``ntt_full``, ``top_size_change`` (cycles lost per size change)
   * - DR-16
     - A base conversion with K below 8 finishes tiles faster than the 8-row drain, so tile t + 2 overwrites tile t.
     - minor
     - The array sequencer spaces tiles at least one drain time apart.
     - ``msa_array`` (tiles at the minimum spacing), ``msa_reduced`` (random base conversions down to K = 1), ``top_array`` (K = 1 and 7)
   * - DR-17
     - At the reduced size split mode needs 32 column words a cycle from 16 banks.
     - minor
     - The feeder takes two reads per step, and split mode runs at half rate there.
     - ``msa_reduced`` (split mode at the reduced size), ``top_bconv_util_reduced`` (split mode at half rate, 48%)
   * - DR-18
     - Weights pre-scaled by R mod m are full residues, so at K = 4,608 the bound admits them only for small moduli.
     - minor
     - The operations manual states the limit and the unscaled alternative.
     - the limit and the alternative are stated in the operations manual; ``top_array_errors`` (K = 4,608 accepted with bounds one below the limit and rejected at it)
   * - DR-19
     - A unit clock gate opened at window entry can stay open 32,000 cycles before issue.
     - minor
     - The gate opens when an instruction becomes the unit's oldest in the window, and issue waits out the opening.
     - ``pmr`` (gate opens on look-ahead, issue waits for the gate)
   * - DR-20
     - A store to address A is followed by a load of A. The hazard rules compare only buffers, and AXI does not order the load behind the outstanding write, so the load returns old data and both report success.
     - serious
     - The memory unit holds a load or store that overlaps an older unfinished store (or a store that overlaps an older load) until the older one has its last response.
     - ``top_memory_order``, ``mem_reduced`` (memory model applies writes at the response)
   * - DR-21
     - A Q-channel power-down between "load X" and "NTT X" loses the scratchpad if its SRAM is not retained, and the NTT reports success on random data.
     - serious
     - The scratchpad, modulus table and row register file are retained, and so are poison bits and ring positions.
     - ``top_qchannel`` (retained scratchpad and modulus table used without reload), ``top_qchannel_drain`` (scratchpad data and poison bits after power-down and power-up), ``ntt`` (table build restarted after a compute reset)
   * - DR-22
     - A pair that is the oldest waiting instruction of the element-wise unit reserves the NTT, while the older NTT that produces the pair's operand waits behind the reservation. Nothing issues again.
     - serious
     - A pair's reservation holds back only younger instructions of either unit.
     - ``cp_directed`` (the pair waiting on an older NTT held back by a slow load)
   * - DR-23
     - An NTT-to-element-wise pair and an element-wise-to-NTT pair are both issued. The NTT starts pass one of the second pair, whose rows come from an element-wise operation queued behind the first pair's consumer, which waits for the first pair's pass two.
     - serious
     - A chained pass one starts only when its producer's first row is valid, and until then any ready pass two runs.
     - ``ntt`` (a chained pass one waits for its first row while an earlier limb finishes)
   * - DR-24
     - A receive times out after sending clear-to-send. Its retry sends a second one, the first releases the send, and the stale second one later releases the next send before a buffer is posted.
     - serious
     - Clear-to-send and data carry a transfer tag and a receive number. A send takes only the newest clear-to-send with its tag, and a receiver discards data that matches no posted receive.
     - ``make model`` (the protocol model and its counterexample variants), ``xch_reduced`` (stale clear-to-send after a retry), ``top_xch_transfer`` (both stale clear-to-send cases at the top level)
   * - DR-25
     - A product at K = 256 reads a scratchpad row every cycle. A store that ranks last gets a row only at the 64-cycle age limit, so storing a 128-row block takes about 8,300 cycles against a 4,100-cycle product, and the stream runs near 49%.
     - serious
     - The memory unit's row reads for a store rank ahead of the array (boosted) and are limited by its row buffers to about one read grant in eight.
     - ``mem_full`` (a ``2^16`` STORE beside a client that reads every cycle takes at most 1.25 times as long as alone), ``dbf_mem_wr_sva`` (granted rows never run ahead of the W beats by more than the row buffers)
   * - DR-26
     - Ring 0's store to range A fails with SLVERR. Ring 1's younger load of A waited for it, then reads the undefined range, reports OK and leaves its buffer unpoisoned.
     - serious
     - A load released by a failed overlapping store issues no burst and finishes with that store's status, so its buffers are poisoned (cluster interface, "Ordering and hazards"). A load in the memory unit's table meets the store there, and one that the unit has not yet taken is marked through its window slot (DR-36).
     - ``mem_order_reduced`` and ``mem_order_full`` (SLVERR and DECERR), ``top_mem_failed_store``, ``dbf_mem_order_sva`` (``a_poisoned_load_no_burst``, ``a_poisoned_load_status``) in every memory-unit and top-level test, ``make formal-mem_order
   * - DR-27
     - Burst-buffer slots freed only by a write grant would be held forever by ring fetches and by a row with an error beat, and master 0 would stop issuing reads.
     - minor
     - Ring fetches and modulus record reads use IDs above the 32 slot IDs and hold no slot. A row with an error beat is still written, which frees its slot, and its instruction fails.
     - ``mem_full`` (error ranges and ring fetches mixed with transfers, 32 read bursts outstanding afterwards), ``mem_interleave_full`` (an error beat among interleaved bursts), ``dbf_mem_rd_sva`` (slot ownership)
   * - DR-28
     - At the reduced size a row is one beat, so a 16-beat slot would hold 16 rows.
     - minor
     - No burst buffer is built where a row is shorter than a burst. Each beat there is a whole row and is written on its own.
     - ``mem_reduced``, ``mem_interleave_reduced``
   * - DR-29
     - Credit-based NTT issue needs a result slot for every beat in flight, about 100 rows, so with 32 slots pass two would run near 30%. The burst buffers were missing from the SRAM budget.
     - minor
     - The NTT stalls on a decision taken early, with queue slack for the beats that arrive meanwhile, and the burst buffers (64 KiB, 2 x 16 x 32 x 512 bits) are in the SRAM budget. The burst buffers are built from ``dbf_ram_1r1w``. Not in this release: the NTT still decides its stall in the cycle it applies.
     - The burst buffers: ``mem_interleave_full`` (a ``2^16`` LOAD with beats interleaved takes 2,279 cycles against 2,272 with whole bursts). The NTT part has no test yet.
   * - DR-30
     - Once the write grants are registered, a bank sees its claim a cycle late. A bank granted in its last idle cycle enters light sleep before the write reaches it, and the write is lost.
     - minor
     - Every input of the sleep controller is registered, and each bank keeps its state one cycle behind and drives ``bank_asleep`` from its next state, so a grant in flight counts as activity of its cycle. ``bank_ready`` is a register loaded from that next state, and it is low for the one cycle after every last idle cycle, because it cannot see the claims of that cycle.
     - ``spm`` and ``spm_full`` (a read and a masked write granted in the last idle cycle of their banks, and a read in the next cycle granted one cycle later), the ``dbf_spm_sva`` assertions that no bank sleeps within three cycles after a grant that claims it and that no grant claims a bank that is asleep or waking
   * - DR-31
     - A load that waits on an overlapping store holds every younger load on the in-order load path, even one that overlaps nothing.
     - minor
     - Accepted and stated in the cluster interface. Loads stay in issue order among themselves, and a load that overlaps nothing passes a waiting store.
     - ``mem_order_reduced``, ``mem_order_full``, ``top_mem_overtake``, ``dbf_mem_order_sva`` (``a_finish_order``) and ``dbf_invariants_sva`` (the memory unit's report order) in every top-level test
   * - DR-32
     - The compute domain is powered off while the always-on slice reads its outputs directly. Its floating outputs reach the port shims, the forwarder and the register file, so a random ``awvalid`` starts an AXI write, a random event bit sets IRQ_STATUS, and RING_HEAD and ``qactive`` show random ring positions. The compute domain and the always-on slice were also one module, so the domain boundary could not be checked.
     - serious
     - The cluster is split into ``dbf_cluster_aon`` and ``dbf_cluster_core``. Every net from the compute domain passes a ``dbf_iso_clamp`` in the always-on slice, held at its inactive value while ``pwr_iso_req`` is high. The retained ring positions are shown from a copy in the always-on slice that is held during isolation.
     - ``top_qchannel_drain`` (the testbench switch drives every compute-domain output with random values while off, and the clamps, the register file's view and the memory ports are checked in every isolated cycle)
   * - DR-33
     - An idle unit whose clock gate is open, in the eight cycles after its last instruction or while the NTT gate follows a MODLOAD or LOAD, still clocks the operand registers of its multipliers. Operand isolation on idle multipliers is required, and no run had shown that their inputs are held, so an idle unit with its clock enabled could draw the power of a working datapath.
     - minor
     - None in the RTL. The plan holds the inputs of idle multipliers. The modulus table runs on the cluster clock, and its constant multiplier is idle through the NTT-busy window of ``make power``, where the multiplier shows no switching power and 0.160 mW of internal power in its clocked registers. The multipliers of the NTT, element-wise, array and power-of-two units are not measured, because the gate-level build keeps those units as RTL.
     - ``make power`` (the idle constant multiplier of the modulus table). Not covered for the other units' multipliers.
   * - DR-34
     - A cluster reset while the power switch holds the compute domain off clears ``pwr_iso_req`` and ``pwr_ret_req`` with ``pwr_down_req`` while ``pwr_down_ack`` is still high, so isolation drops while the domain has no power. When power returns, ``compute_rst`` follows only ``rst``, which has already ended, so the domain runs unreset, and its retained state was never reached by the cluster reset. Neither the cluster interface nor the power manager limited when the reset may come.
     - serious
     - The power sequencer samples ``pwr_down_ack`` in reset and, while it is high, leaves reset waking, with isolation and retention held, the cluster gate closed and power-up requested. Once the acknowledge falls, the compute domain and its retained state are reset for 16 cycles, and the accept rises only while ``qreqn`` is high, otherwise the domain is powered down again. The cluster gate is open through the reset, so a switch that reports power back during the reset sees the domain reset there. The rule is stated in the cluster interface, section "Resets".
     - ``pmr_reset_off`` (a reset that ends before power returns, one held with ``qreqn`` low, one in whose last cycle power returns), ``make formal-pmr_power`` and the matching assertions of ``dbf_pmr_sva``
   * - DR-35
     - A KSIP with SRC2 equal to DST0 writes a row of DST0 in its first beat, and the read of ``c`` for the second beat of that row can be granted after that write when other clients hold the read port back. DST1 is then formed from the new DST0 word.
     - serious
     - A first-beat KSIP result waits at the head of the result queue until the second beat of its row has fired. That beat needs ``c``, so every read of a row is granted before the first write of that row is requested. The second beat normally fires long before, so the KSIP rates are unchanged.
     - ``ewu_alias`` (every source on every destination of each opcode that reads two or more rows, with read grants withheld in bursts), the ``dbf_ewu_sva`` assertion that no row is requested for writing while a read of it by the same instruction waits, ``top_random1``
   * - DR-36
     - Seven slow loads and a store of range A fill the memory unit's table on ring 0. A load of A on ring 1 enters the window after the store and waits in front of the unit. The store fails with SLVERR and reports, and the load is then taken, reads A and finishes OK, so an SMUL on its destination runs on undefined data.
     - serious
     - The command processor previews every LOAD, LOAD2D and MODLOAD to the memory unit a cycle after window entry, and the unit keeps its range per slot until the slot is taken. A failed store's report marks every pending overlapping slot, and the issue port stays closed until the marks are written, so a load that entered no later than the report takes the store's status wherever it waited (cluster interface, "Ordering and hazards").
     - ``failed_store_queued_reduced`` and ``failed_store_queued_full`` (LOAD, LOAD2D and MODLOAD held in front of a full table, and a LOAD after the report), ``mem_order_reduced`` and ``mem_order_full``, ``dbf_mem_pending_sva`` in every memory-unit and top-level test
   * - DR-37
     - A failed STORE2D to A is followed on its ring by a STORE2D to C that finished long before. A load of A enters the window in the cycle the failed store's report is taken, and C's report follows at once. The slot table compares the load's range, which leaves the range stages five cycles later, with C's range and status, so the load is not marked, reads A and finishes OK.
     - serious
     - The failed store's range and status are loaded into the slot table's copy registers in the report cycle and held until the next failed report, which the controller keeps back until the marks are written (Memory unit, "Memory order").
     - ``failed_store_window_reduced`` and ``failed_store_window_full`` (LOAD, LOAD2D and MODLOAD entering from 8 cycles before the report to 2 after, with nothing, a younger STORE2D or a younger LOAD2D reporting behind it), ``top_mem_late_entry`` and ``top_mem_late_entry_full`` (a LOAD or LOAD2D whose window entry moves across the failed report one cycle a round, behind a younger STORE2D), ``dbf_mem_pending_sva``
