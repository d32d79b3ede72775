Dibbler-FHE operations
======================

This document gives the arithmetic of the array, automorphism, key-expansion,
power-of-two and exchange operations. Fields, decode checks, data layout and
status codes are those of the interface specification, and the symbols ``L``,
``D``, ``N`` and ``R = N / L`` have the same meaning. ``AR`` is the number of
array rows and ``RD`` the depth of the row register file per array row.

Row register file
-----------------

The row register file holds ``AR`` rows of ``RD`` signed 32-bit words, and
``G = L / AR`` lanes of a scratchpad row belong to each array row.

.. list-table::
   :header-rows: 1

   * - Build
     - ``AR``
     - ``RD``
     - ``G``
   * - full size
     - 16
     - 8,192
     - 16
   * - reduced size
     - 4
     - 512
     - 4

ROWLOAD copies ``n = IMM[15:0]`` scratchpad rows, starting at the first row of
buffer SRC0, into the file. Word ``b`` of source row ``i`` is written to array
row ``b div G`` at word ``AUX[15:0] + i G + (b mod G)``. A count of zero, or
``AUX[15:0] + n G > RD``, fails with ILLEGAL_FIELD. The source rows must end
inside the row space (BUFFER_RANGE) and their buffers must not be poisoned.
The file keeps its contents until the next ROWLOAD overwrites them, and is
undefined after either reset.

Modular matrix product
----------------------

BCONV and MATMUL compute one modular matrix product

``c[i][n] = (sum over j < K of w[i][j] x[j][n]) R^-1 mod m_i``, with ``R = 2^64``,

for every output ``i < M`` and every word index ``n``, with ``K = IMM[15:0]``
and ``M = IMM[31:16]``. Operands and results are indexed by scratchpad
position, so the product applies in either form. Results lie in ``[0, m_i)``.

* BCONV works on limbs of size ``N`` (LOGN). ``x[j]`` is the limb at buffer
  ``SRC0 + j N / N_min``, ``c[i]`` the limb at buffer ``DST0 + i N / N_min``,
  and ``m_i`` is modulus entry ``MOD + i``.
* MATMUL works on whole scratchpad rows, so that ``K`` up to 4,608 fits in
  the row space. ``x[j]`` is row ``j`` and ``c[i]`` row ``i`` counted from the
  first rows of buffers SRC0 and DST0, ``n`` runs over the ``L`` lanes, and
  every ``m_i`` is entry MOD. LOGN is ignored. A product with more columns is
  issued as one MATMUL per ``L`` columns.

Both operands are signed 32-bit integers. Scratchpad words lie in
``[0, 2^31)`` and are therefore non-negative. The weight ``w[i][j]`` is read
from array row ``i mod P`` at word ``(i div P) K + j`` of the row register
file, where ``P = AR`` and, with SPLIT set, ``P = AR / 2``. In split mode the
upper half of the file is not read. SPLIT changes the schedule only, never
the result.

The sum is formed exactly as a signed integer, which a 72-bit accumulator
holds when the declared bounds ``Amax = ADDR[31:0]`` and ``Bmax = ADDR[63:32]``
satisfy ``K Amax Bmax < 2^71``. The bound is computed exactly, and a command
that breaks it fails with OVERFLOW_BOUND before any operand is read. An
operand with ``|x| > Amax`` or ``|w| > Bmax`` leaves every output of the
command undefined.

Because the reduction divides by ``R``, a weight must be stored pre-scaled by
``R mod m_i`` to give the plain product. A pre-scaled weight is a full residue,
so at ``K = 4,608`` with full-residue data the bound admits it only for
moduli below about 2^29.4 (``K m^2 < 2^71``). For larger moduli the host
stores unscaled weights, small and signed, which give ``c R^-1``, and follows
the command with SMUL by ``R mod m_i`` (``2^64 mod m_i``) on each output
limb.

Base conversion (Eq. 1 of "CKKS Acceleration for Next-Wave Homomorphic
Encryption", section "RNS-CKKS Scheme") maps limbs ``y[j]`` mod ``q_j`` to
moduli ``p_i``. The host first
multiplies each input limb by ``qhat_j^-1 mod q_j`` with SMUL, giving ``x[j]``,
and loads ``w[i][j] = (qhat_j mod p_i) R mod p_i``, where ``qhat_j`` is the
product of the input moduli other than ``q_j``.

.. list-table::
   :header-rows: 1

   * - Check
     - BCONV
     - MATMUL
     - Status
   * - ``M`` is zero, or ``MOD + M`` exceeds the table (BCONV)
     - yes
     - ``M`` only
     - ILLEGAL_FIELD
   * - ``K`` operands from SRC0, ``M`` results from DST0 inside the row space
     - limbs
     - rows
     - BUFFER_RANGE
   * - LOGN in the build's range
     - yes
     - no
     - LOGN_RANGE
   * - every output modulus loaded
     - yes
     - yes
     - MOD_NOT_LOADED
   * - ``K`` in range, and ``ceil(M / P) K <= RD``
     - 1 to 15
     - 64 to 4,608
     - K_RANGE
   * - ``K Amax Bmax < 2^71``
     - yes
     - yes
     - OVERFLOW_BOUND
   * - destination span disjoint from the source span
     - yes
     - yes
     - OVERLAP

Automorphism
------------

AUTO applies ``X -> X^k`` with odd ``k = IMM`` below ``2N`` to the limb at
SRC0 and writes the limb at DST0, using modulus MOD.

* Coefficient form (FORM 0): coefficient ``n`` of the source moves to
  position ``t = n k mod N``, negated mod ``q`` when ``floor(n k / N)`` is odd,
  because ``X^N = -1``.
* Evaluation form (FORM 1): the destination value at evaluation index ``E``
  is the source value at ``E' = (E k + (k - 1)/2) mod N``. This is the same
  map as the coefficient form seen through the transform, so
  ``NTT(AUTO0(a)) = AUTO1(NTT(a))`` for every limb ``a``.

The destination must not overlap the source (OVERLAP).

Key expansion
-------------

KEYEXP fills the limb at DST0 with words uniform in ``[0, q)`` for modulus
``q`` = entry MOD. Each pair of rows ``2g`` and ``2g + 1`` of the limb, with
``g`` from 0 to ``R/2 - 1``, has its own SHAKE128 instance (FIPS 202), which
absorbs the 42-byte string below and is squeezed as one bit stream.
Multi-byte fields are little-endian.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Content
   * - 0 to 31
     - seed, words 0 to 7 of the first row of buffer SRC0, word 0 first
   * - 32 to 33
     - key, IMM[15:0]
   * - 34
     - digit, IMM[23:16]
   * - 35
     - limb, IMM[31:24]
   * - 36 to 39
     - the modulus ``q``
   * - 40 to 41
     - pair index ``g``

Bit ``i`` of the output stream is bit ``i mod 8`` of output byte ``i div 8``.
For a modulus of bit length ``b``, the stream is cut into candidates of
``b + 3`` bits, each read least significant bit first. With
``k = floor(2^(b+3) / q)``, which lies in 8 to 16, a candidate ``c < k q`` is
kept as ``c mod q`` and any other is dropped. Kept words fill lanes 0 to
``L - 1`` of row ``2g`` and then lanes 0 to ``L - 1`` of row ``2g + 1``, in
order. Candidates after the last kept word of the pair are unused. The words
are uniform, so the form of the limb does not matter.

Power-of-two limbs
------------------

A limb mod ``2^beta`` holds words in ``[0, 2^beta)``, with ``beta = IMM[5:0]``
from 0 to 31 (BETA_RANGE above 31). Its products are computed on ``m``
scratch primes, entries MOD to ``MOD + m - 1``, where ``m`` is the smallest
integer with ``31 m > 2 beta + log2 N + 1``. ``m`` is at most 3 for every
supported size. Every entry used must lie in the table (ILLEGAL_FIELD) and be
loaded (MOD_NOT_LOADED).

Limb ``i`` of the ``m`` scratch limbs sits at buffer DST0 (for P2LIFT) or
SRC0 (for P2RECOVER) plus ``i N / N_min``.

P2LIFT reads the limb at SRC0 and writes ``m`` limbs from DST0. A source word
is first taken mod ``2^beta``. Word ``a`` is centered to ``c = a`` when ``a < 2^(beta-1)`` and ``c = a - 2^beta`` otherwise,
and limb ``i`` receives ``c mod p_i``.

P2RECOVER reads ``m`` limbs from SRC0 with residues ``x_i`` mod ``p_i`` and
writes one limb at DST0. A residue at or above its prime leaves the word
undefined, and the primes must be prime, because the unit inverts them by
Fermat's theorem. Garner's method gives the unique ``x`` in
``[0, P)``, ``P = p_0 ... p_(m-1)``, with ``x = x_i mod p_i``. ``x`` is centered
to ``x - P`` when ``2 x > P``, and the word written is the centered value mod
``2^beta``.

Both work element by element, and their outcome is that of reading every
source word before writing any. With ``B = N / N_min`` buffers a limb,
P2LIFT is accepted when its destination ``[DST0, DST0 + m B)`` and its source
``[SRC0, SRC0 + B)`` are disjoint or ``SRC0 = DST0 + k B`` with
``0 <= k < m``, and P2RECOVER when ``[DST0, DST0 + B)`` and
``[SRC0, SRC0 + m B)`` are disjoint or ``DST0 = SRC0 + k B`` with
``0 <= k < m``. Any other placement fails with OVERLAP, at ``beta = 0`` as
well, where ``m = 1``. At ``beta = 0`` neither reads nor writes the
scratchpad, and each finishes OK after its decode checks, leaving the
destination unchanged.

In a chained pair a power-of-two half carries one limb, so it must have
``m = 1`` and ``beta > 0``, or the pair fails with CHAIN. A chained P2LIFT
streams its single lifted limb, and a chained P2RECOVER takes its single
limb from the NTT. The streamed side of a chained half names no buffer, so
OVERLAP is checked on its scratchpad side alone.

Exchange
--------

SEND streams the limb at SRC0 to cluster ``AUX[1:0]`` with transfer tag
``IMM[15:0]``, and RECV writes the limb it receives from cluster ``AUX[1:0]``
with the same tag to DST0, in the same row order. A transfer moves the limb
unchanged. The rows carry the sender's LOGN, and a RECV whose LOGN gives a
different row count fails with XCH_PROTOCOL. A RECV that fails leaves its
destination undefined and poisons its buffers, and a SEND that fails leaves
the receiver's posted buffer unwritten. The clear-to-send and time-out rules
are those of the interface specification.
