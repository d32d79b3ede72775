NTT unit
========

The NTT unit ``dbf_ntt`` runs forward (NTT) and inverse (INTT) negacyclic
transforms of one limb at a time through one pipeline of ``log2 L`` layers of
``L/2`` radix-2 butterflies. A limb of ``N = R L`` words takes two passes of
``R`` beats, one beat per cycle, and each beat carries one row of ``L`` words.
The unit holds its own transpose frames, builds its own twiddle factor tables
when a modulus is pushed to it, and computes every twiddle on the fly. The file
list is ``rtl/ntt/ntt.f``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Reduced size
     - Meaning
   * - ``LANES``
     - 256
     - 16
     - lanes ``L``, butterfly layers ``log2 L``
   * - ``BANK_DEPTH``
     - 32,768
     - 256
     - scratchpad rows, sets the row address width
   * - ``NUM_MODULI``
     - 64
     - 64
     - modulus table entries

The unit has an issue port and a done port, a scratchpad client of rank
``DBF_CLIENT_NTT``, a chain input and output and the modulus push, all as
given in the microarchitecture document. It reads the scratchpad only in row
mode, never boosts its reads and writes whole rows with every mask bit set.

Arithmetic
----------

With ``n = l R + r`` (row ``r``, lane ``l``) and ``E = j + L t`` (``j < L``,
``t < R``), the exponent ``(2E + 1) n`` of ``psi_N`` splits so that

``A[j + L t] = sum over r of omega^(t r) psi_N^((2j + 1) r) B[r][j]``, with
``B[r][j] = sum over l of psi_L^((2j + 1) l) a[l R + r]``,

where ``psi_L = psi_N^R`` and ``omega = psi_N^(2L)``. Pass one computes the
``L``-point negacyclic transform ``B`` of each row. Pass two computes, for
each ``j``, an ``R``-point transform whose twist ``psi_N^((2j + 1) r)`` is
merged into the butterfly twiddles. The inverse runs the two steps in reverse
order, and every active inverse layer halves its sums and, through its beat
factor, its differences, so the result carries exactly ``N^-1``.

All four passes use the same layer order, with butterfly ``u`` of layer ``h``
joining lanes that differ in bit ``log2 L - 1 - h``. Forward layers are
Cooley-Tukey (``a + w b``, ``a - w b``) and inverse layers Gentleman-Sande
(``(a + b)/2``, ``(a - b) w/2``). An ``R``-point pass uses ``log2 R`` layers and
passes the others through (the multiplier is given the Montgomery one):

.. list-table::
   :header-rows: 1

   * - Pass
     - Reads
     - Active layers
     - Lane groups
     - Writes
   * - forward one (row ``n2``)
     - scratchpad row ``n2``, lane ``l`` as is
     - all
     - one group of ``L``
     - frame row ``n2``, output ``j`` (butterfly lane ``brv(j)``) in bank ``(j + n2) mod L``
   * - forward two (beat ``g``)
     - bank ``b`` at frame row ``(b - g) mod R``, rotated by ``g``
     - last ``log2 R``
     - ``L/R`` groups of ``R`` adjacent lanes, group ``m`` at position ``brv(m)``
     - scratchpad row ``g``, lane ``x`` from butterfly lane ``brv(x)``
   * - inverse one (beat ``g``)
     - scratchpad row ``g``, lane as is
     - first ``log2 R``
     - ``L/R`` groups of lanes equal modulo ``L/R``
     - bank ``b`` at frame row ``(b - g) mod R``
   * - inverse two (row ``n2``)
     - frame row ``n2``, rotated by ``n2``
     - all
     - one group of ``L``
     - scratchpad row ``n2``, lane ``x`` from butterfly lane ``brv(x)``

Here ``brv`` reverses ``log2 L`` bits. In inverse pass one, word ``x = m R + n2``
of the frame row comes from butterfly lane ``brv_r(n2) L/R + m``
(``r = log2 R``), and forward pass two places ``brv(m)`` for the group number
in the top ``log2 L - r`` bits of its input lanes. The lane orders of all four
passes are fixed wiring, a four-way size multiplexer or a rotator.

Pipeline
--------

Each beat enters the pipe with a tag that holds its instruction's queue
entry, pass, direction, size, beat index, active-layer mask, modulus index,
frame base, destination row and the modulus constants ``q``,
``-q^-1 mod 2^32`` and ``2^32 mod q``. The tag moves down with the data, so
every stage takes its modulus, direction and size from its own beat and
neither a change of size, direction nor modulus drains the pipe.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0 to 7
     - tag only: factor table reads and beat factors for layer 0
   * - 8
     - row data joins from the join queue (scratchpad or chain) or the frame banks
   * - 9
     - input lane order registered
   * - ``9 + 10 h`` to ``18 + 10 h``
     - layer ``h``: add and subtract (1), Montgomery multiply (8), add and subtract (1)
   * - ``9 + 10 log2 L``
     - output lane order and frame rotation registered
   * - ``10 + 10 log2 L``
     - frame write (pass one) or push into the result queue (pass two)

A beat reaches its frame write or result queue 90 cycles after it enters at
full size and 50 at reduced size. All stages advance together, on a decision
taken two cycles ahead from the count register of the result queue. The pipe
moves in cycle ``t + 2`` if the queue holds at most four rows in cycle ``t``,
because up to two more rows can be pushed before the decision takes effect,
and the queue has seven rows. Row data for pass one is always in the join
queue when its beat reaches stage 8 (see below), so the decision does not
look at it, and the bound checker asserts that it is never missing. Every
butterfly and every twiddle multiplier runs on its own clock gate
(``dbf_clock_gate``), which is open only in a cycle in which the pipe moves
and a valid beat is inside that layer, so idle multipliers hold their inputs
and the enable reaches one gate cell per instance.

The decision is registered in one root copy per group of consumers and again
in leaf copies (``dbf_copy_reg``), each of which enables at most 32 bits: a
32-bit slice of one stage's tag, the valid bits of 16 stages, or one lane of
the layer input or output register. The root copies therefore hold the
value of ``advance`` for the next cycle. The valid bits
of the next cycle are formed from the current leaf copies, and each layer
gets its launch, twiddle, butterfly and recurrence enables one cycle ahead
as the root copy ANDed with those bits, which it registers in its own copies:
one per launch word, one per twiddle multiplier, one per group of 32
butterflies and one per recurrence slot.

Pass-one rows read from the scratchpad return ``DBF_SPM_RD_LATENCY`` cycles
after the grant and are placed in a ten-row join queue. The queue input
takes the scratchpad row or the chained row under a select that the unit
forms from its own line of read grants, delayed by ``DBF_SPM_RD_LATENCY``
and held in one copy per group of 32 lanes and then one per lane, so that
the response valid of the scratchpad does not drive all lanes. The output
register of the last layer takes the pass flag of its beat through group
and lane copies in the same way. These copies are formed from the stage
tags two cycles ahead with the root and leaf copies of ``advance``, so they
equal the flag of the beat at the last layer in every cycle. The output
register loads on every ``advance``, because an idle last layer holds its
outputs.

The join queue and the result queue (``dbf_ntt_queue``) keep their rows in
``dbf_ram_1r1w`` and the head row in the RAM's read register, which holds
until the head is taken. A row pushed into an empty queue is at the head two
cycles later.

A beat is sent down the pipe in the cycle its read is granted. When the
grant falls in a stall, the beat is held back and sent in the next cycle in
which the pipe advances. Its row is pushed ``DBF_SPM_RD_LATENCY`` (6) cycles
after the grant and is at the head of the queue two cycles later, while the
beat needs at least nine cycles to reach stage 8, so the row is there
first. The queue holds the rows of the beats in stages 0 to 8 and of a held
beat. A held beat's request was raised in an advancing cycle that
sent no beat, so stage 0 is empty while it waits, and the queue never holds
more than nine rows of its ten. A chained row is moved into the same queue
when its beat enters. A pass that reads the chain starts a beat only when no
scratchpad read is still outstanding, which keeps the queue in beat order.

The read request for the next beat is raised only in a cycle in which the
pipe advances. Once raised, it stays asserted with the same row until it is
granted, even if the pipe stalls meanwhile. After a grant in a stall, the
next read is requested no earlier than the cycle after the held beat has
entered the pipe. Write requests and chained result rows come from the head
of the result queue and stay asserted until they are taken.

Twiddle generation
------------------

Every twiddle is the product of a position factor and a beat factor, formed
by one Montgomery multiplier per distinct twiddle of the layer, eight cycles
ahead of the beat. The position factors are ``P[b] = omega_L^brv(b)`` for
``b < L/2``, with ``omega_L = psi_L^2`` and ``brv`` over ``log2 L - 1`` bits.

.. list-table::
   :header-rows: 1

   * - Pass
     - Twiddle of butterfly ``u`` in layer ``h``
     - Position factor
     - Beat factor
   * - forward one
     - ``P[b] psi_L^(2^(log2 L - 1 - h))``
     - ``P[b]``, ``b`` the block of ``u``
     - constant per layer
   * - forward two
     - ``P[b] psi_N^((2g + 1) 2^(log2 L - 1 - h))``
     - as forward one
     - per beat
   * - inverse one
     - ``omega_L^-(2^h o) psi_N^(-(2g + 1) 2^h) / 2``
     - ``P[0]`` for ``o = 0``, otherwise ``-P[brv(L/2 - 2^h o)]``
     - per beat, halved
   * - inverse two
     - ``omega_L^-(2^h o) psi_L^(-2^h) / 2``
     - as inverse one
     - constant per layer, halved

Here ``o`` is the offset of ``u`` in its block. Because ``omega_L^(L/2) = -1``,
the inverse position factors are forward ones with the sign changed, and a
butterfly with ``o > 0`` forms ``b - a`` instead of ``a - b`` in place of the
negation. Layer ``h`` thus reads the first ``max(2^h, L / 2^(h+1))`` entries of
``P`` in both directions and has as many twiddle multipliers, 480 in all at
full size and 24 at reduced size.

The beat factor of beat ``g`` is read from a seed table for ``g < 9`` and
otherwise computed as the factor of beat ``g - 9`` times a per-pass step, by
one more multiplier per layer. The interval of nine beats covers the eight
multiplier stages and one register, so a result is ready when it is needed
even if beats arrive back to back, and a pass that stalls part way is
unaffected because the recurrence is indexed by beat, not by cycle. An
``L``-point pass reads its constant beat factor as a seed on every beat.

Each layer holds its own three tables, sized for the configurations that are
active in that layer. A forward ``R``-point pass of size ``2^(2 log2 L - 3 + s)``
is active in layer ``h`` when ``s >= 3 - h``, and an inverse one when
``s >= h - log2 L + 4``.

.. list-table::
   :header-rows: 1

   * - Table (per layer)
     - Words per modulus
     - Contents
   * - position factors
     - ``max(2^h, L/2^(h+1))``
     - the first entries of ``P``, one row read per beat
   * - seeds
     - 2 plus 9 per active ``R``-point configuration
     - ``L``-point factors of both directions, factors of beats 0 to 8
   * - steps
     - 1 per active ``R``-point configuration
     - ratio of the beat factor over nine beats

Summed over the layers a modulus uses 480 words of position factors, 484 of
seeds and 52 of steps at full size, 1,016 words in all, and 232 words at
reduced size. No table holds ``N`` words.

Table build
-----------

A modulus push is taken when the builder is idle. The builder computes
``2^32 mod q`` and the Montgomery form of ``psi``, and fills a scratch table of
``psi^k`` for ``k < L`` and one of ``psi^(L k)`` for ``k < 2L`` by doubling.
Round ``j`` multiplies entries ``0`` to ``2^j - 1`` by ``base^(2^j)`` into
entries ``2^j`` to ``2^(j+1) - 1``, one product per cycle, while the same
multiplier squares the base for the next round. It then computes every table
entry as the product of two scratch words, one entry per cycle. Seed and step
words pass through one more register on their way to the layer tables, because
their fan-out into every layer does not fit in the cycle of the halving adder,
and the build still ends after the last of them is written. The exponent of
each entry is taken modulo ``2^w``, where ``w = min(v, 2 log2 L + 1)`` and ``v``
is the valuation pushed with the modulus, and sizes with ``log2 N + 1 > w`` get
unused entries. ``s_issue_ready`` is low while the builder is busy, 807 cycles
at reduced size and 2,359 at full size. ``psi^-1`` is not needed, because
inverse powers are read as ``psi^(2^w - e)``.

A push must not name an index that an instruction still in the unit uses,
because the tables of that index are undefined until its build ends. The
command processor meets this rule by running MODLOAD alone.

Frames
------

The frames are ``L`` banks of ``3 L`` words (``dbf_ram_1r1w``), each bank with
its own row address. A bank is read in the cycle before its beat reaches
stage 8 and written while the beat sits at the last stage. Bank ``b`` reads
or writes row ``start + ((b - beat) & span)`` modulo ``3 L``. A beat that
uses the same row in every bank has its beat index folded into ``start``
and a zero ``span``, and any other beat has its base row as ``start`` and
``R - 1`` as ``span``.
The frames keep their own copies of ``start``, the beat index and ``span``
for the read beat and for the write beat, one copy per group of 8 banks,
and compute every bank's row from the copy of its group. The read and write
valid bits pass through one more copy per bank, and ``advance`` through one
copy per four banks, because a bank's enables reach every tile of its RAM. ``dbf_ntt`` forms these inputs from the stage tags one cycle
ahead (addresses) and two cycles ahead (valid bits), so that every copy
equals the state of the stage it mirrors.

A bank is read only in a cycle in which its pass-two beat moves from stage 7
to stage 8, and its read register then holds the word for as long as the
beat waits at stage 8. A bank is written only in the cycle in which its
pass-one beat leaves the last stage. Because of the ring order below, no
frame row is read while a write to it waits at the last stage, so the
earlier write cannot be seen. ``make synth-ntt_frames`` and ``make
synth-ntt`` measure the fan-out of the frames and of the unit's own nets
(doc/synthesis.rst).

The ``3 L`` frame rows form a ring in which a limb of
``R`` rows is allocated in instruction order when its pass one starts and
freed when the last beat of its pass two enters the pipe. Pass one of a later
limb writes into the freed rows only after those reads, because all stages
move together and frame writes happen more than 80 stages after frame reads.
The ring head always names one of the ``3 L`` rows, so a limb that ends on
the last row returns the head to row 0.

Scheduler
---------

The unit takes up to eight instructions. It runs one pass at a time, with one
idle cycle between passes, and chooses the next pass as follows:

#. Pass two of the oldest instruction whose pass one has been written to its
   frame, if there is one.
#. Otherwise pass one of the next instruction, if the frame ring has room for
   it and, when its input is chained, the first chained row is valid.

Pass two runs in instruction order, so results and done reports keep the
issue order. While a pass two waits for its pass one to drain, further pass
ones fill the pipe, up to the frame ring and the instruction queue. A chained
pass one never starts before its producer has delivered a row, so a pair that
feeds the NTT and a pair fed by it cannot wait on each other. An instruction
is reported done, always with status OK, after the write grant or chain
transfer of its last row. Chained rows leave straight from the head of the
result queue, so no row of a reported instruction stays in the unit.

Resets
------

``rst`` is the compute-domain reset. It clears the scheduler, the pipe, the
queues and the builder, and instructions still in the unit are dropped without
a done report. The constants and factor tables are derived from the modulus
table and are retained with it, so they are kept through ``rst`` and serve
new instructions with no new push.

No RAM of the unit is read or written while ``rst`` is high. The enables
of the queues, the frame banks, the factor tables and the builder's scratch
tables come from registers
that hold their last value, or a random one after power-up, until the first
edge of the reset, so each enable is gated with ``rst`` at the RAM wrapper.
A read in that cycle could otherwise take an address beyond the end of a
RAM whose depth is not a power of two (the queues, the frames, the seed
tables and most step tables), and a write could change a retained table.

The builder keeps the entry it was last pushed and a pending flag in retained
registers. The flag is set when a push is taken and cleared when its build
ends. When ``rst`` alone ends with the flag set, the builder starts that build
again from the beginning, and ``s_issue_ready`` and ``s_ntt_mod_ready`` stay
low until it ends. This completes a build that a power-down froze or cut
short, because the modulus table does not push the entry again after
power-up. ``retained_rst`` always comes with ``rst`` and also clears the flag,
so the unit is idle when both end. It leaves the tables as they are, because
every modulus must be loaded again before it is used.

Performance
-----------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - 32 back-to-back limbs of ``2^16``, mixed direction, three moduli
     - 95 % of one limb per 512 cycles
     - 99.0 %
     - ``test-ntt_full``
   * - cycles lost per change between ``2^13`` and ``2^16``
     - 16
     - -0.9
     - ``test-ntt_full``

Both figures are taken with a scratchpad that grants every request. The
throughput is the number of beats of the stream over the cycles from its
first issue to its last done report, so it includes one pipeline fill and
drain. The loss per size change is the time of a stream of 32 limbs that
alternates the two sizes, less its beats and less the fill and drain time of
one isolated ``2^16`` limb, divided by the 31 changes. It is slightly negative
because the stream hides part of the fill that the isolated limb shows. No
pass waits for the pipe to drain at a change of size, direction or modulus,
and the only cost of a change is the idle cycle between any two passes.

Verification
------------

``test-ntt`` runs the unit at reduced size and ``test-ntt_full`` at full size,
against a behavioral scratchpad with the contract's read latency and random
grants, a behavioral modulus push and random back-pressure on the chain and
done ports. Expected values come from a C reference called through DPI-C,
whose ``O(N log N)`` transform is checked against a direct evaluation of the
definition at every size up to 256 words. Both tests cover every size and
direction with each legal modulus among 786,433, 1,179,649, 65,537 and
2,013,265,921, round trips, a random stream that changes direction and
modulus on every limb and size at random, with chained inputs and outputs
and in-place transforms, a chained limb whose rows are held back until the
limb before it has finished, and a reset in mid-transform followed by a
modulus push in the first cycle after reset and clean transforms. ``rst``
alone is then raised once with every table built and once 200 cycles into the
build of a new modulus, and each time transforms follow with no new push.
Both resets together in the middle of a build must leave the unit idle.
``dbf_ntt_sva`` checks that
every result word lies below ``q``, that every tag leaves the pipe as it
entered, that the beats of a pass enter in order, that a read request holds
its row until its grant, the output handshakes, that the internal queues
never overflow, that the join queue never fills and that pass-one row data
is never missing at stage 8, and that no chained row is offered while the
unit holds no instruction. Its cover points record a read held and a read
granted while the pipe stalls. It also checks that every lane copy of the
join select equals the scratchpad's response valid, that every lane copy of
the output pass flag equals the tag of its stage, and that every bank copy
of the frame read and write valid equals the beat at stage 7 and at the
last stage. The unit testbench also compiles the library checkers, so the
checker bound to ``dbf_copy_reg`` checks that every copy of ``advance`` and
of the frame addresses follows its source one cycle later, and the checker
bound to ``dbf_ram_1r1w`` that no RAM of the unit takes an address beyond its
depth, also during reset.

The mutant that also raises the position-row write enable for every other
product of a build cannot change a table that an instruction reads. Each
extra write goes to the index being built and carries the row being
assembled, and no position product follows the last one of a build.
``make sby-ntt-row9`` proves this with SymbiYosys by 2-induction at the
reduced size with two moduli. It binds the original and the mutated enable,
both taken from the mutant table, into one builder, keeps the row that each
of them leaves for every index, and asserts that the two rows are equal for
every index whose build has ended since its push and since the last
``retained_rst``. The product of the shared multiplier is left free, so the
proof holds for any data. It assumes that the builder starts in reset and
that ``retained_rst`` comes only with ``rst``. The enable drives nothing but
``pos_wr_en``, and the tables of an index are read only after its build has
ended, as stated under Table build, so the two builders are equal at the
unit's ports.
