Dibbler-FHE cluster microarchitecture
=====================================

The cluster top level (``dbf_cluster``) joins two modules, one per power
domain, and holds no logic of its own. The always-on slice
(``dbf_cluster_aon``) holds the power manager and register file, the AXI port
shims, exchange forwarding, the reset synchronizer, the cluster clock gate
and the isolation clamps. The compute domain (``dbf_cluster_core``) holds
every other unit and the unit clock gates, and runs on the gated cluster
clock. Every net from the compute domain enters the always-on slice through a
``dbf_iso_clamp``, and nets in the other direction need none. The units are
joined through the interfaces defined here.

Every unit is a synchronous module on ``clk`` with an
active-high synchronous ``rst``. Widths, opcodes, field positions and codes
come from ``rtl/include/dbf_defs.vh``. ``L`` is the lane count, ``ROW_W`` is
``log2 D`` and ``LOG_L`` is ``log2 L``.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Domain
     - Job
   * - ``dbf_pmr``
     - always-on
     - AXI4-Lite register file, interrupt, Q-channel and power-switch control, clock-gate enables, compute-domain reset
   * - ``dbf_mem_shim``
     - always-on
     - one per AXI master, drains a master across a compute-domain reset
   * - ``dbf_xch_fwd``
     - always-on
     - exchange ring forwarding
   * - ``dbf_cp``
     - compute
     - ring fetch, decode, window, scoreboard, issue, completion records
   * - ``dbf_mem``
     - compute
     - DMA for loads, stores and modulus records, ring fetch and completion traffic
   * - ``dbf_spm``
     - compute
     - banks, bank arbiter, lane permutation network, light sleep
   * - ``dbf_tcu``
     - compute
     - modulus table and Montgomery constants
   * - ``dbf_ntt``
     - compute
     - NTT pipeline, transpose frames, twiddle generation
   * - ``dbf_ewu``
     - compute
     - element-wise unit
   * - ``dbf_aut``
     - compute
     - automorphism unit
   * - ``dbf_p2u``
     - compute
     - power-of-two limb unit
   * - ``dbf_xch``
     - compute
     - exchange send and receive engines
   * - ``dbf_stream_switch``
     - compute
     - joins unit outputs to unit inputs for chained pairs

Top-level parameters
--------------------

``dbf_cluster`` and every unit take the subset they need of ``LANES``,
``BANK_DEPTH``, ``ARRAY_ROWS``, ``ARRAY_COLS``, ``ROWREG_DEPTH``,
``NUM_MODULI`` and ``WINDOW_DEPTH``, with full-size defaults. The log2 N range
is derived as ``LOG_N_MAX = 2 LOG_L`` and ``LOG_N_MIN = LOG_N_MAX - 3``, rows
per buffer as ``L / 8`` and the buffer count as ``8 D / L``.

Common library
--------------

.. list-table::
   :header-rows: 1

   * - Module
     - Ports
     - Behaviour
   * - ``dbf_mont_mul``
     - ``clk``, ``enable``, ``a[31:0]``, ``b[31:0]``, ``q[31:0]``, ``q_inv_neg[31:0]``, ``p[31:0]``
     - ``p = a b 2^-32 mod q`` in ``[0, q)`` after ``DBF_MONT_LATENCY`` enabled cycles; needs odd ``q < 2^31``, ``b < q`` and any ``a < 2^32``; ``q`` and ``q_inv_neg`` travel down the pipe with ``a`` and ``b``, so the modulus may change every cycle; all stages hold while ``enable`` is low
   * - ``dbf_barrett_mul_add``
     - ``clk``, ``enable``, ``a[31:0]``, ``b[31:0]``, ``c[31:0]``, ``q[31:0]``, ``mu[31:0]``, ``p[31:0]``
     - ``p = (a b + c) mod q`` in ``[0, q)`` after ``DBF_BARRETT_LATENCY`` enabled cycles; needs odd ``2^16 < q < 2^31``, ``b, c < q`` and any ``a < 2^32``; ``mu`` is the table's Barrett constant of ``q``; ``q`` and ``mu`` travel down the pipe with the operands; all stages hold while ``enable`` is low
   * - ``dbf_mod_add``
     - ``clk``, ``enable``, ``a``, ``b``, ``q``, ``s``
     - ``s = a + b mod q`` one cycle later, inputs in ``[0, q)``
   * - ``dbf_mod_sub``
     - ``clk``, ``enable``, ``a``, ``b``, ``q``, ``s``
     - ``s = a - b mod q`` one cycle later
   * - ``dbf_fifo``
     - ``clk``, ``rst``, ``s_valid``, ``s_ready``, ``s_data``, ``m_valid``, ``m_ready``, ``m_data``, ``count``
     - first-word-fall-through FIFO, parameters ``WIDTH`` and ``DEPTH``
   * - ``dbf_ram_fifo``
     - ``clk``, ``rst``, ``s_valid``, ``s_ready``, ``s_data``, ``m_valid``, ``m_ready``, ``m_data``, ``count``
     - FIFO with its words in ``dbf_ram_1r1w``, parameters ``WIDTH`` and ``DEPTH``; the head is the RAM's read register, shown two cycles after the push
   * - ``dbf_row_reader``
     - ``clk``, ``rst``, ``s_*``, ``credit_take``, ``credit_return``, ``credit_free``, ``quiet``, ``m_rd_req_*``, ``early_valid``, ``early_tag``, ``rsp_valid``, ``rsp_tag``
     - scratchpad read requests of a lane unit against queue credits, with the tag returned at the read latency, parameters ``ROW_W``, ``LOG_L``, ``TAG_W`` and ``CREDITS``
   * - ``dbf_skid``
     - ``clk``, ``rst``, ``s_valid``, ``s_ready``, ``s_data``, ``m_valid``, ``m_ready``, ``m_data``
     - full-rate register slice with registered ``s_ready``, parameter ``WIDTH``
   * - ``dbf_wide_skid``
     - the ports of ``dbf_skid``
     - ``dbf_skid`` for rows of thousands of bits, whose data registers load and select in groups of ``GROUP_W`` bits (32 by default), each on its own ``dbf_copy_reg`` copy of the two valid flags, parameters ``WIDTH`` and ``GROUP_W``
   * - ``dbf_ram_1r1w``
     - ``clk``, ``sleep``, ``rd_en``, ``rd_addr``, ``rd_data``, ``wr_en``, ``wr_addr``, ``wr_data``
     - RAM wrapper, parameters ``WIDTH`` and ``DEPTH``, read data one cycle after ``rd_en``; a read and a write of one address in one cycle return the old word; with ``DBF_RAM_MACROS`` defined, as in synthesis, arrays over 4,096 bits map to the ASAP7 ``fakeregfile_128x64`` macro
   * - ``dbf_clock_gate``
     - ``clk_in``, ``enable``, ``test_enable``, ``clk_out``
     - clock-gate wrapper, latch-based in the simulation model
   * - ``dbf_reset_sync``
     - ``clk``, ``rst_in``, ``hold_next[COPIES-1:0]``, ``rst_out[COPIES-1:0]``
     - reset synchronizer wrapper, two stages, asserts at once and releases synchronously, with the second stage repeated ``COPIES`` times and each copy also held by its ``hold_next`` bit
   * - ``dbf_iso_clamp``
     - ``iso``, ``d[WIDTH-1:0]``, ``q[WIDTH-1:0]``
     - isolation clamp wrapper, ``q = iso ? CLAMP_VALUE : d``

The simulation model of ``dbf_ram_1r1w`` keeps its words in an array named
``mem``. ``dbf_spm`` names its banks ``g_bank[b].u_bank`` and each bank its
tile groups of ``DBF_SPM_TILE_GROUP_DEPTH`` (4,096) words ``g_tile[t].u_ram``,
so a testbench can reach scratchpad row ``r`` of lane ``b`` as
``g_bank[b].u_bank.g_tile[r / 4096].u_ram.mem[r mod 4096]``.

Issue and done ports
--------------------

Each execution unit has one issue port and one done port to ``dbf_cp``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (unit)
     - Width
     - Meaning
   * - ``s_issue_valid``
     - in
     - 1
     - an instruction is offered
   * - ``s_issue_ready``
     - out
     - 1
     - the unit takes it in this cycle
   * - ``s_issue_instr``
     - in
     - 256
     - the instruction as fetched
   * - ``s_issue_slot``
     - in
     - 6
     - window slot, returned on the done port
   * - ``s_issue_chain_in``
     - in
     - 1
     - the source named by CSEL arrives on ``s_chain_*``
   * - ``s_issue_chain_out``
     - in
     - 1
     - the result goes to ``m_chain_*`` and no buffer is written
   * - ``m_done_valid``
     - out
     - 1
     - an instruction has finished
   * - ``m_done_ready``
     - in
     - 1
     - the command processor takes the report
   * - ``m_done_slot``
     - out
     - 6
     - its slot
   * - ``m_done_status``
     - out
     - 8
     - its status

On ``dbf_cp`` these ports are flattened by unit number (``DBF_UNIT_*``):
``m_issue_valid[9]``, ``m_issue_ready[9]``, ``m_issue_instr[9 x 256]``,
``m_issue_slot[9 x 6]``, ``m_issue_chain_in[9]``, ``m_issue_chain_out[9]``,
``s_done_valid[9]``, ``s_done_ready[9]``, ``s_done_slot[9 x 6]`` and
``s_done_status[9 x 8]``, with unit ``u`` at offset ``u`` times the width. Unit
0 is the command processor itself and its bits are unused. Both halves of a
pair are offered in the same cycle. The parameter ``UNITS_PRESENT`` (9 bits)
names the units of the build.

A unit drives ``s_issue_ready`` without regard to ``s_issue_valid``, because
each half of a pair is offered only when the other half's unit is ready.
Memory order between loads and stores that overlap in memory is kept by the
memory unit, which receives its instructions in window order, while the
command processor compares buffers only.

A unit may take a new instruction before the previous one has finished and
reports instructions in the order it took them. It reports an instruction
only after its last scratchpad write has been granted. The command processor
has already checked every field that decode can check, and a unit checks the
rest (SMUL's IMM, for example). A half of a chained pair sees its partner's
failure only through the stream, so a unit that fails after issue still
moves every row of a chained stream.

Scratchpad client ports
-----------------------

``dbf_spm`` has ``DBF_SPM_CLIENTS`` read ports and write ports, flattened
with client ``c`` at bit offset ``c`` times the field width. The client rank
is also its fixed priority (``DBF_CLIENT_*``).

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (client)
     - Width
     - Meaning
   * - ``m_rd_req_valid``
     - out
     - 1
     - read request
   * - ``m_rd_req_ready``
     - in
     - 1
     - granted in this cycle
   * - ``m_rd_req_row``
     - out
     - ``ROW_W``
     - row address
   * - ``m_rd_req_mode``
     - out
     - 1
     - 0 row, 1 affine
   * - ``m_rd_req_k``, ``m_rd_req_c``
     - out
     - ``LOG_L`` each
     - affine map: output lane ``b`` returns bank ``(k b + c) mod L``
   * - ``m_rd_req_boost``
     - out
     - 1
     - rank this read ahead of every unboosted one (chain consumers, memory unit)
   * - ``s_rd_rsp_valid``
     - in
     - 1
     - read data, exactly ``DBF_SPM_RD_LATENCY`` cycles after the grant
   * - ``s_rd_rsp_data``
     - in
     - ``32 L``
     - lane ``b`` at bits ``32 b + 31 : 32 b``
   * - ``m_wr_req_valid``
     - out
     - 1
     - write request
   * - ``m_wr_req_ready``
     - in
     - 1
     - granted in this cycle
   * - ``m_wr_req_row``
     - out
     - ``ROW_W``
     - row address
   * - ``m_wr_req_mode``, ``m_wr_req_k``, ``m_wr_req_c``
     - out
     - 1, ``LOG_L``, ``LOG_L``
     - affine map: data lane ``b`` is written to bank ``(k b + c) mod L``
   * - ``m_wr_req_mask``
     - out
     - ``L``
     - lane write enables, before the map
   * - ``m_wr_req_data``
     - out
     - ``32 L``
     - write data

Read responses have no back-pressure, so a client requests a read only when
it has room for the data. The arbiter decides afresh every cycle, but a
client must keep a request, with every field unchanged, until it is granted.

``dbf_cluster`` raises a client's ``s_wake`` bit while the command
processor's ``unit_lookahead`` or ``unit_busy`` for that unit is set. A unit
has no wake output of its own. The scratchpad's light-sleep section gives the
requests each signal covers.

A read claims every bank, so at most one read is granted per cycle. A row
write claims the banks of its mask, and an affine write claims every bank,
because the write network is shared. A read granted in the same cycle as a
write to the same word returns the old word, and a read granted in any later
cycle returns the new one. The low bit of ``k`` is taken as 1. A write granted in cycle ``t`` is seen by every read
granted after ``t``. Each cycle the arbiter grants, separately for reads and
writes, every request in rank order whose banks are still free and awake. A
request that has waited ``DBF_SPM_AGE_LIMIT`` cycles moves ahead of every
request that has not, and aged requests keep rank order among themselves.
Boosted reads rank ahead of unboosted ones. Every waiting request is granted
within a bound only while ``DBF_SPM_AGE_LIMIT`` is at least the client count
less one, which the shipped values (64 and 8) meet.

Chain streams
-------------

A chained producer drives ``m_chain_valid``, ``m_chain_data[32L-1:0]`` and
``m_chain_last`` and takes ``m_chain_ready``. A consumer has the matching
``s_chain_*`` ports. Rows go in limb row order, ``R`` rows per instruction,
with ``last`` on the final row. A consumer may count rows from LOGN instead
of using ``last``, and the switch uses ``last`` to pop its routes. ``dbf_stream_switch`` keeps, for every
producer and every consumer, a queue of routes in issue order, loaded by the
command processor's ``chain_route_valid``, ``chain_route_producer`` and
``chain_route_consumer`` in the cycle a pair issues, and pops a route on the
transfer of its last row. Producers are NTT, element-wise, key expansion and
power-of-two, and consumers are element-wise, NTT and power-of-two.
A producer raises the done report of a chained instruction only after its
last row has been transferred. The clock of a unit can be gated once it has
reported every instruction, and a row still held at its output would then be
offered again in every cycle.

Each route queue holds 8 routes. A route pushed to a full queue would enter
only the other queue of its pair, the two heads would then disagree, and both
units would stall for good. Routes leave only as last rows pass, while the
units take chained instructions into their own tables well before, so a run
of pairs behind a busy consumer fills a queue. The switch therefore drives
``chain_out_room`` and ``chain_in_room`` (one bit per unit number, high while
that unit's producer or consumer queue has a free place), and the command
processor offers a pair only while both bits of its units are high. The room
seen at the choice still holds at the push three cycles later, because a pair
is chosen only while neither unit has an instruction in its issue queue or
between choice and push. ``route_overflow`` is therefore never asserted, and
the top-level testbench asserts that.

Modulus table ports
-------------------

``dbf_mem`` passes a checked modulus record to ``dbf_tcu`` on
``m_mod_valid``, ``m_mod_ready``, ``m_mod_index[5:0]``, ``m_mod_q``,
``m_mod_root`` and ``m_mod_root_inv``. The table raises ``s_mod_done`` with
``s_mod_status`` once the entry is computed and the NTT has taken its copy,
and the memory unit then reports the MODLOAD.

``dbf_tcu`` pushes every loaded entry to ``dbf_ntt`` on ``m_ntt_mod_valid``,
``m_ntt_mod_ready``, ``m_ntt_mod_index``, ``m_ntt_mod_q``,
``m_ntt_mod_q_inv_neg``, ``m_ntt_mod_r2``, ``m_ntt_mod_root``,
``m_ntt_mod_root_inv`` and ``m_ntt_mod_valuation[4:0]``. The NTT holds
``s_issue_ready`` low until its own tables for the entry are ready.

For decode it drives ``mod_loaded[NUM_MODULI-1:0]`` and
``mod_valuation[5 NUM_MODULI-1:0]``. Lookup port ``p`` (0 element-wise, 1
array, 2 power-of-two, 3 key expansion, 4 automorphism) takes
``lookup_index`` and returns
``lookup_q``, ``lookup_q_inv_neg``, ``lookup_r2`` (``2^64 mod q``),
``lookup_mu`` and ``lookup_loaded`` one cycle later. ``q_inv_neg`` is
``-q^-1 mod 2^32``, and ``lookup_mu`` is the Barrett constant
``floor(2^(n + 32) / q) - 2^32`` of a modulus of ``n`` bits.

Fetch and completion ports
--------------------------

``dbf_cp`` asks ``dbf_mem`` for ring fetches on ``m_fetch_req_valid``,
``m_fetch_req_ready``, ``m_fetch_req_addr[63:0]`` and
``m_fetch_req_beats[3:0]`` (1 to 8), and takes the beats in order on
``s_fetch_rsp_valid``, ``s_fetch_rsp_ready``, ``s_fetch_rsp_data[511:0]``,
``s_fetch_rsp_last`` and ``s_fetch_rsp_resp[1:0]``. It writes completion
records on ``m_cpl_req_valid``, ``m_cpl_req_ready``, ``m_cpl_req_addr[63:0]``
and ``m_cpl_req_data[127:0]``, and the memory unit answers each, in order, on
``s_cpl_rsp_valid`` and ``s_cpl_rsp_resp[1:0]``. On ``dbf_mem`` the same ports
carry the mirrored names (``s_fetch_req_*``, ``m_fetch_rsp_*``, ``s_cpl_req_*``
and ``m_cpl_rsp_*``).

The memory unit checks a modulus record (reserved words, ``q`` odd and in
range, both roots below ``q``) before it offers the record to the table, and
the table checks the same fields again.

Register-file ports
-------------------

``dbf_pmr`` drives the command processor's configuration.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (pmr)
     - Width
     - Meaning
   * - ``cfg_fetch_enable``
     - out
     - 1
     - CTRL.FETCH_ENABLE and no Q-channel drain
   * - ``cfg_ring_base``
     - out
     - 4 x 64
     - ring byte addresses
   * - ``cfg_ring_size``
     - out
     - 4 x 5
     - log2 ring sizes, already clamped to 4 to 16
   * - ``cfg_ring_tail``
     - out
     - 4 x 16
     - RING_TAIL
   * - ``cfg_ring_enable``
     - out
     - 4
     - RING_CTRL.ENABLE
   * - ``cfg_ring_size_write``
     - out
     - 4
     - pulse: RING_SIZE written, HEAD returns to zero
   * - ``ring_resume_valid``
     - out
     - 4
     - pulse: RING_RESUME written
   * - ``ring_resume_index``
     - out
     - 4 x 16
     - the value written
   * - ``cfg_cpl_base``, ``cfg_cpl_size``, ``cfg_cpl_head``
     - out
     - 64, 5, 16
     - completion ring
   * - ``cfg_cpl_size_write``
     - out
     - 1
     - pulse: CPL_SIZE written, CPL_TAIL returns to zero and the phase to one
   * - ``ring_head``
     - in
     - 4 x 16
     - RING_HEAD
   * - ``ring_halted``, ``ring_fail_status``, ``ring_fail_index``
     - in
     - 4, 4 x 8, 4 x 16
     - RING_STATUS
   * - ``ring_in_window``
     - in
     - 4
     - the ring has instructions in the window
   * - ``cpl_tail``
     - in
     - 16
     - CPL_TAIL
   * - ``evt_cpl_written``
     - in
     - 1
     - pulse per record written
   * - ``evt_ring_halt``
     - in
     - 1
     - pulse when a ring halts
   * - ``evt_cpl_error``, ``evt_cpl_error_resp``, ``evt_cpl_error_addr``
     - in
     - 1, 2, 64
     - a record write failed
   * - ``cp_idle``
     - in
     - 1
     - window empty and no fetch or record in flight
   * - ``window_count``
     - in
     - 7
     - window occupancy
   * - ``unit_lookahead``
     - in
     - 9
     - unit ``u`` has an oldest waiting instruction
   * - ``unit_busy``
     - in
     - 9
     - unit ``u`` has an issued instruction not yet finished
   * - ``unit_clock_ready``
     - out
     - 9
     - unit ``u``'s clock gate is open, so issue may proceed

The compute domain takes two resets that ``dbf_pmr`` controls. ``compute_rst``
clears all state that is not retained. ``retained_rst`` clears the retained state
(modulus table, poison bits, ring positions) and is raised with
``compute_rst`` by SOFT_RESET and the cluster reset, but not at power-up after
quiescence. Each unit, each port shim, the forwarder's local side and the
clock-gate block takes them from a copy of its own in the reset
synchronizer of the always-on slice, which loads the next state of the power
manager's reset registers, so every copy changes at the same edge.
