Dibbler-FHE reference model
===========================

The reference model is a transaction-level C model of one cluster. It runs
instructions one at a time in window order and keeps the architectural state
that the interface specification defines: the scratchpad, the row register
file, the modulus table, the poison bits and a sparse byte-addressed image of
memory. Timing, arbitration, the window and the completion ring are not
modelled. A testbench replays the model in the order of the SEQ field of the
completion records, skips CANCELLED records, and compares statuses,
scratchpad words and memory. The model covers every opcode at both shipped
builds and at any other build with a power-of-two lane count of 8 or more.

The arithmetic of the array, automorphism, key-expansion, power-of-two and
exchange operations is defined in the operations document. The model is
written in C99, uses ``__int128`` for the 72-bit sums and the Garner
recovery, and needs no library beyond the C library.

Interface
---------

.. list-table::
   :header-rows: 1

   * - Function
     - Use
   * - ``dbf_model_new``, ``dbf_model_free``
     - build a model from lanes, bank depth, array rows and columns, row register file depth and table size
   * - ``dbf_model_set_cluster_id``, ``dbf_model_set_units``
     - cluster number on the exchange ring, and the UNITS bits of the build (all units by default)
   * - ``dbf_model_mem_write``, ``dbf_model_mem_read``
     - memory image, bytes never written read as zero
   * - ``dbf_model_mem_defined``
     - 0 when a byte in the range holds a word that a STORE took from an undefined scratchpad word
   * - ``dbf_model_mem_error``, ``dbf_model_mem_error_clear``
     - give SLVERR (2) or DECERR (3) to every burst touching a byte range
   * - ``dbf_model_mem_hold_failed_stores``
     - while set, keep the range of every failed store and give each later overlapping load its status and poison, for loads that entered the window before that store left it, which the caller knows and the model does not
   * - ``dbf_model_spm_read``, ``dbf_model_spm_write``
     - scratchpad word by row and lane, a write makes the word defined
   * - ``dbf_model_spm_defined``, ``dbf_model_spm_word_defined``
     - 1 when every word of the row, or the word, is defined
   * - ``dbf_model_rowreg_read``, ``dbf_model_mod_loaded``, ``dbf_model_mod_q``
     - row register file word and modulus table entry
   * - ``dbf_model_exec``
     - run one instruction of a ring and return its statuses
   * - ``dbf_model_reset``
     - cluster reset (0) or SOFT_RESET (1)
   * - ``dbf_model_poisoned``
     - poison bit of a buffer
   * - ``dbf_model_xch_supply``, ``dbf_model_xch_take``
     - a limb for a later RECV, and the oldest limb that a SEND has sent
   * - ``dbf_model_xch_fail``, ``dbf_model_xch_link``
     - fail the next SEND or RECV of one peer and tag, and join two models as a pair of clusters
   * - ``dbf_model_shake128``
     - SHAKE128 of a byte string

``dbf_model_exec`` returns 0 when it holds a chained producer until the next
instruction of the same ring, 2 when a pair has run (producer status first)
and 1 for a single instruction. Rings are independent, so a producer held for
one ring does not affect instructions of another.

The SystemVerilog package ``dbf_model_pkg`` imports the same functions
through ``dbf_model_dpi.c`` under the prefix ``dbf_dpi_``. Instructions pass as
``bit [255:0]``, the two statuses as ``bit [15:0]`` with the first in bits
7:0, memory as 64-byte beats with a byte strobe, and exchanged limbs as open
arrays of words in row order.

Execution rules
---------------

The interface specification leaves some outcomes open. The model settles
them as follows, and the RTL must give the same outcome.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome in the model
   * - order of checks
     - decode checks in the order of the status table, without POISONED, then UNIT_ABSENT, then POISONED at issue, then the unit's own checks and the errors that arise while running
   * - buffer range with LOGN out of range
     - the span is computed from the LOGN field as given (one buffer below the smallest size), so BUFFER_RANGE can come before LOGN_RANGE
   * - unit checks
     - SMUL and RESCALE with IMM not below ``q`` fail with ILLEGAL_FIELD after POISONED, and write nothing
   * - unused fields
     - ACC, FORM, SPLIT, LOGN and MOD must be zero where the opcode does not use them, and CSEL outside a consumer, or the instruction fails with ILLEGAL_FIELD. MATMUL ignores LOGN.
   * - pair decode
     - Both halves are decoded, then the pair rules are checked. A half that fails takes its own status, also when the other half fails too, and a half that passes takes CHAIN_PARTNER. A broken pair rule gives CHAIN to the producer and CHAIN_PARTNER to the consumer. The poison check at issue follows the same rule.
   * - pair operands
     - the streamed source and the producer's destination are neither range-checked nor checked for poison
   * - pair failing after issue
     - the consumer's destination words become undefined, and no poison bit changes
   * - partial overlap
     - element-wise and transform operations read every source word before they write, whatever the overlap. P2LIFT and P2RECOVER do the same where the single limb sits exactly on one limb of the group, and any other overlap of destination and source fails with OVERLAP at decode
   * - memory error on a load
     - every destination word becomes undefined and every destination buffer poisoned, and the status is AXI_SLVERR when any touched fault is SLVERR, else AXI_DECERR
   * - memory error on a store
     - a burst that touches a fault writes no byte, and the other bursts land
   * - memory error on MODLOAD
     - the entry keeps its old value
   * - bad modulus record
     - the entry keeps its old value
   * - undefined inputs
     - an output word is undefined when an input word it depends on is undefined, and every transform output is undefined when any input word is
   * - array operand beyond its bound
     - every output of the command is undefined
   * - resets
     - both resets make every scratchpad and row register file word undefined, unload the table, clear poison and drop held producers; memory and exchange queues are kept

Exchange
~~~~~~~~

A model is one cluster. A SEND appends its limb to the model's list of sent
limbs, and when the model is linked to another whose cluster number is the
peer, also to that model's receive list. A RECV takes the oldest limb of its
receive list with a matching peer and tag, fails with XCH_TIMEOUT when there
is none and with XCH_PROTOCOL when the limb has another size. A testbench
either links two models, replaying each SEND before the RECV that takes it,
or supplies the limbs itself. ``dbf_model_xch_fail`` gives the next SEND or
RECV of a peer and tag the status a testbench has forced on the ring.

Checks of the model
-------------------

``make test-model_check`` first runs a fixed-seed random program of 20,000
mostly legal instructions, with resets, memory faults and exchange traffic,
through the model built with the address and undefined-behaviour sanitizers.
It fails on any sanitizer report, on a status code or status count the
interface does not allow, on a defined result word at or above its modulus,
or when a second run of the same program ends in another state. It then
builds the model as a shared library with ``gcc -O2`` and runs the Python
checks in ``dv/model/check`` through ctypes with a fixed seed. The checks
import galois and numpy at the versions pinned in
``dv/model/requirements.txt``, and fail when either is missing.

.. list-table::
   :header-rows: 1

   * - Area
     - Reference
     - Cases
   * - NTT and INTT
     - galois NTT and INTT with the negacyclic twist
     - q = 786,433 at 2^13 to 2^16, 1,179,649 at 2^13 and 2^16, 65,537 at 2^13 and 2^15, 2,013,265,921 at 2^14 and 2^16, reduced build at 2^5 to 2^8; 65,537 at 2^16 gives MOD_ROOT
   * - element-wise
     - Python integers
     - ADD, SUB, MUL, MAC, SMUL, RESCALE, KSIP with and without ACC, edge words, in place, SMUL IMM = q
   * - BCONV
     - Python CRT
     - four input moduli to three outputs, the fast base conversion value and its distance from the exact CRT value
   * - MATMUL
     - exact Python sums and ``R^-1``
     - K = 4,608 with operands at the declared bounds, the bound met and broken by one, K_RANGE, OVERLAP
   * - AUTO
     - polynomial ``a(X^k)`` mod ``X^N + 1``, and galois NTT of it
     - both forms, k = 1, 5, 2N - 1 and a random odd k, both builds
   * - P2LIFT, P2RECOVER
     - Python integers and Garner's bound
     - beta 1 to 31, one to three scratch primes, extreme centered values, beta 0, beta 32, a full lift, transform, multiply and recovery against a negacyclic product, OVERLAP and accepted placements of a destination over a source on limbs of two buffers
   * - SHAKE128
     - hashlib.shake_128
     - inputs of 0 to 1,000 bytes across rate boundaries, outputs to 2,000 bytes
   * - KEYEXP
     - the sampling rule computed with hashlib.shake_128
     - four moduli from 65,537 to 2^30 and up, both builds, digit separation
   * - control
     - the interface specification
     - decode statuses, MODLOAD record checks, poison, AXI errors, 2-D transfers, chained pairs and their failures, UNIT_ABSENT, exchange between linked models
   * - chained pairs
     - the same two instructions run through a buffer
     - all 58 listed paths with every source that CSEL can name

``make test-model_dpi`` compiles the SystemVerilog package and a small
testbench with Verilator and calls the model through DPI-C. The testbench
computes its expected values itself: the transform of ``X`` as powers of the
root, an addition, a chained NTT into MUL, decode and exchange statuses, and
the two SHAKE128 examples of FIPS 202.

Limits
------

The model does not check that ``psi`` has the stated order or that RESCALE's
IMM is the inverse of ``p``, and neither does the cluster. The exchange model does
not represent clear-to-send packets or time-outs of its own, so a test of
those forces the status with ``dbf_model_xch_fail``.
