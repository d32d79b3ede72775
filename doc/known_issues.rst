Known issues
============

This is the one list of failing tests, missed targets and features not yet
built. Each line gives the reason. The test runner reads the names of known
failing tests from ``dv/known_failures.txt``, which must agree with this
list.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - Modular systolic array (ROWLOAD, BCONV, MATMUL)
     - not built; its instructions finish with UNIT_ABSENT, and the array utilization targets are not measured
   * - Key-expansion unit (KEYEXP)
     - not built; finishes with UNIT_ABSENT
   * - Power-of-two limb unit (P2LIFT, P2RECOVER)
     - not built; finishes with UNIT_ABSENT
   * - Automorphism unit (AUTO)
     - not built; finishes with UNIT_ABSENT
   * - Exchange unit (SEND, RECV)
     - not built; finishes with UNIT_ABSENT, and packets addressed to the cluster are absorbed by the forwarding slice
   * - coverage, formal and pnr targets
     - not yet added; they join once every unit runs at the top level
   * - Power targets (clock-enable share during an NTT stream, quiesced power)
     - not measured
