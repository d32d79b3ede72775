Modulus table
=============

The modulus table (``dbf_tcu``) holds one entry for each of ``NUM_MODULI``
moduli. It takes a checked MODLOAD record from the memory unit, computes the
Montgomery constants of the modulus in hardware, hands the whole entry to the
NTT unit and then stores it. Decode reads the loaded flags and valuations of
every entry in parallel, and four lookup ports serve the units that need the
constants of one modulus at a time. Its file list is ``rtl/tcu/tcu.f``.

An entry holds ``q``, ``q_inv_neg = -q^-1 mod 2^32``, ``r2 = 2^64 mod q``, the
Barrett constant ``mu = floor(2^(n + 32) / q) - 2^32`` for a modulus of ``n``
bits, the 2-adic valuation ``v`` of ``q - 1`` and a loaded flag. The roots ``psi`` and
``psi^-1`` pass through to the NTT unit, which keeps its own copy, and are not
stored here.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - compute-domain clock
   * - ``rst``
     - in
     - 1
     - compute-domain reset (``compute_rst``), clears the load sequencer
   * - ``retained_rst``
     - in
     - 1
     - retained-state reset, unloads every entry
   * - ``s_mod_valid``, ``s_mod_ready``
     - in, out
     - 1, 1
     - record handshake from the memory unit
   * - ``s_mod_index``
     - in
     - 6
     - entry index (MOD)
   * - ``s_mod_q``, ``s_mod_root``, ``s_mod_root_inv``
     - in
     - 32 each
     - words 0, 1 and 2 of the record
   * - ``m_mod_done``
     - out
     - 1
     - one-cycle pulse when the record is finished
   * - ``m_mod_status``
     - out
     - 8
     - OK or ILLEGAL_FIELD, valid with ``m_mod_done``
   * - ``m_ntt_mod_valid``, ``m_ntt_mod_ready``
     - out, in
     - 1, 1
     - entry handshake to the NTT unit
   * - ``m_ntt_mod_index``
     - out
     - 6
     - entry index
   * - ``m_ntt_mod_q``, ``m_ntt_mod_q_inv_neg``, ``m_ntt_mod_r2``
     - out
     - 32 each
     - modulus and its constants
   * - ``m_ntt_mod_root``, ``m_ntt_mod_root_inv``
     - out
     - 32 each
     - roots from the record
   * - ``m_ntt_mod_valuation``
     - out
     - 5
     - ``v``
   * - ``mod_loaded``
     - out
     - ``NUM_MODULI``
     - loaded flag of every entry
   * - ``mod_valuation``
     - out
     - ``5 NUM_MODULI``
     - ``v`` of entry ``i`` at bits ``5 i + 4 : 5 i``, zero while unloaded
   * - ``lookup_index``
     - in
     - ``6 NUM_LOOKUPS``
     - index of lookup port ``p`` at bits ``6 p + 5 : 6 p``
   * - ``lookup_q``, ``lookup_q_inv_neg``, ``lookup_r2``, ``lookup_mu``
     - out
     - ``32 NUM_LOOKUPS`` each
     - constants of the entry named one cycle earlier
   * - ``lookup_loaded``
     - out
     - ``NUM_LOOKUPS``
     - loaded flag of the entry named one cycle earlier

``NUM_LOOKUPS`` is 4, with port 0 for the element-wise unit, 1 for the array,
2 for the power-of-two unit and 3 for key expansion.

Load sequence
-------------

The table takes one record at a time. ``s_mod_ready`` is high only while no
record is in progress and the compute domain is out of reset.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
     - Work
   * - check
     - 1
     - ``q`` odd, ``2^16 < q < 2^31``, ``psi < q``, ``psi^-1 < q`` and the index below ``NUM_MODULI``
   * - constants
     - 65
     - ``q_inv_neg``, ``r2``, ``mu`` and ``v`` computed side by side
   * - push
     - 1 or more
     - ``m_ntt_mod_valid`` held until ``m_ntt_mod_ready``
   * - store
     - 1
     - entry written, loaded flag set
   * - report
     - 1
     - ``m_mod_done`` with status OK

A record that fails the check is reported with ILLEGAL_FIELD in the cycle
after the check. It is never pushed to the NTT unit and leaves the entry as it
was, loaded or not. A record that passes the check always finishes with OK,
about 70 cycles after it is taken when the NTT unit does not stall.

Constants
---------

``q_inv_neg`` comes from Newton-Hensel iteration ``y <- y (2 + q y) mod 2^32``
started from ``y = -q``, which is correct to 3 bits for odd ``q``. Each
iteration doubles the number of correct bits, so four iterations give all 32.
Both products of an iteration go through ``dbf_tcu_mul_lo``, a three-stage
pipelined multiplier that keeps only the low word. Its first stage forms one
full and two truncated 16 by 16 partial products, and each later stage holds
one 16-bit addition.

``r2`` is formed by doubling from 1 sixty-four times, subtracting ``q``
whenever the doubled value is at least ``q``. Every intermediate value stays
below ``q < 2^31``, so one 33-bit subtraction per cycle suffices.

``mu`` is taken from the same doubling, which is a restoring division of
``2^64`` by ``q``. A step whose doubled value is at least ``q`` gives a
quotient bit of 1, so after step ``k`` the bits give ``floor(2^k / q)``.
Because ``2^(n-1) < q < 2^n``, the bits are 0 up to step ``n - 1`` and the
first 1 comes at step ``n``. They are shifted into a 33-bit register that
stops when that first 1 reaches its bit 32, at step ``n + 32``, no later than
step 63. The low 32 bits are then ``mu``, and bit 32 is not stored.

``v`` is the position of the lowest set bit of ``q`` above bit 0, because
``q - 1`` differs from odd ``q`` only in bit 0. It lies between 1 and 30.

Lookups and decode
------------------

Each lookup port reads its own copy of the table, a ``dbf_ram_1r1w`` of
``NUM_MODULI`` words of 128 bits, so the ports never contend. At the full
size each copy fills exactly two 64-bit columns of the register file macro.
The index presented in cycle ``t`` is answered in cycle ``t + 1``. An index
at or above ``NUM_MODULI`` returns ``lookup_loaded`` low. To save power a copy is read only
when its port's index changes, and once more after every store.

The store writes the four copies, the valuation and the loaded flag at the
same clock edge. A lookup presented in the store cycle returns the old entry
and the old flag, and one presented in the cycle of ``m_mod_done`` returns the
new entry. Because MODLOAD is serializing, no instruction reads an entry while
it is being loaded.

Resets
------

The table is retained state. ``retained_rst`` clears every loaded flag and
valuation, and the constant words are left undefined. ``rst`` alone abandons a
load in progress without a push, a report or any change to the table, and the
entries stay loaded. The store is held off while ``rst`` is high, because the
sequencer may come back from power-off in any state and is not reset until the
first edge of the power-up reset. A record offered in the first cycle after either reset ends is taken
in that cycle.

Verification
------------

The unit testbench (``make test-tcu``) loads the moduli 786,433, 1,179,649,
65,537, ``2^16 + 1`` and ``2^31 - 1``, 64 random NTT-friendly primes, 40 random
primes and 40 random odd moduli, and 30 bad records (even, too small, too
large and roots out of range), all under random stalls from the NTT side. The
expected constants come from the testbench's own arithmetic: the extended
Euclidean algorithm for ``q_inv_neg``, ``(2^32 mod q)^2 mod q`` for ``r2``, a
64-bit division for ``mu`` and repeated halving for ``v``. Every cycle it checks all four lookup ports against
its model of the table, and it checks ``mod_loaded`` and ``mod_valuation``. It
also resets the compute domain in the middle of a load and offers a record in
the first cycle after each reset. Two 16-cycle compute resets start with the
sequencer forced into its store state and random record registers, once at a
loaded index and once at one never loaded, and the table, flags and
valuations must not change. The same testbench runs with a table of 16
moduli (``make test-tcu_small``), where records and lookups also name indices
beyond the table.

The bound checker ``dbf_tcu_sva`` asserts that a pushed entry is legal and
consistent (``q q_inv_neg = -1 mod 2^32``, ``r2 < q``, ``v`` exact), that the
push handshake holds its payload, that loaded flags rise only with a report
and fall only in the retained reset, and that each lookup flag matches the
table in the cycle it was asked for.
