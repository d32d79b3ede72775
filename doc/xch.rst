Exchange unit
=============

The exchange unit (``dbf_xch``) runs SEND and RECV, which move one limb
between two clusters over the exchange ring with the clear-to-send protocol
of the interface specification (section "Exchange ring"). It has a send
engine and a receive engine that work side by side, each on one instruction
at a time. The ring itself is served by the forwarder (``dbf_xch_fwd``) in
the always-on slice, which also holds the protocol state that must outlive
the compute domain: the receive number and one kept clear-to-send per source
cluster.

Protocol decisions
------------------

The specification left the following open. Each was settled with the
protocol model below.

* A cluster has one receive posted at a time, so only the newest
  clear-to-send from a given receiver can belong to a live receive. The
  forwarder therefore keeps one entry per source and lets a newer
  clear-to-send replace an older one whatever its tag. A SEND takes the entry
  only when its tag matches.
* The receive number sits in the always-on slice and is cleared only by the
  cluster reset. When it was cleared with the compute domain, the first RECV
  after the reset reused the number of the RECV that the reset cut, and rows
  still on the ring for the old receive were written into the new one
  (counterexample 2).
* Data packets are matched on source, tag and number. Matching on the tag
  alone lets a stale clear-to-send release a SEND into a retried receive
  (counterexample 1, the case of the design review's DR-24).
* Clear-to-send packets are kept through a compute-domain reset and through
  power-down, while data packets for a cluster whose compute domain is in
  reset, powered down or gated are discarded by the forwarder. Keeping the
  clear-to-send is not needed for safety (variant 3 of the model passes),
  but it spares a time-out on both sides when the sender is reset while the
  receiver waits.
* A SEND that finishes OK has only put its rows on the ring. The receiver's
  status is the one that tells whether the limb arrived.
* The rows carry the sender's LOGN in TUSER[30:26], so a RECV can fail a
  mismatched limb with XCH_PROTOCOL.
* The receive time-out runs from the clear-to-send and restarts at every
  accepted row, and no time-out is taken while a row is being assembled or
  written. The send time-out covers only the wait for the clear-to-send.

Protocol model
--------------

``dv/formal/xch.m`` is a Murphi model of the messages, checked with rumur by
``make model`` (outside CI). Two clusters each have a send engine, a receive
engine, the kept clear-to-send, the receive number and a host program.
Cluster 0 sends tags 0 and 1 to cluster 1 and receives tag 0 from it, and
cluster 1 does the mirror image, so two transfers of one pair of clusters
and one in the other direction share each ring direction. A limb is two rows
and each ring direction holds two packets. A time-out may end any wait at
any time, the host retries a failed instruction once per engine, and one
compute-domain reset may hit either cluster at any point, after which the
host reissues what the reset cut.

The model fails on:

* a data packet written to a receive other than the one whose clear-to-send
  its SEND took (checked with a ghost attempt number carried in every
  packet);
* a row written out of order;
* a state in which no packet is in flight, no engine can move without a
  time-out and the programs are not finished, when no time-out or reset has
  happened;
* a finished run without time-out or reset in which a receive did not
  succeed;
* a state with no enabled rule.

It reports three covers, each reached: a stale data packet discarded by a
posted receive, a receive that times out after some of its rows arrived,
and a SEND that takes the clear-to-send of a receive that has already timed
out.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``make model`` (the design)
     - no error, 984,372 states, 8 s
   * - ``make model VARIANT=1`` (match on tag alone)
     - counterexample 1
   * - ``make model VARIANT=2`` (receive number cleared by compute reset)
     - counterexample 2
   * - ``make model VARIANT=3`` (kept clear-to-send cleared by compute reset)
     - no error

Counterexample 1. Cluster 1 posts RECV tag 0 with number 1 and its
clear-to-send reaches cluster 0. Cluster 1 is reset, and the host reissues
the RECV, which gets number 2. Cluster 0's SEND tag 0 takes the first
clear-to-send and sends row 0 with number 1, which the retried receive
accepts.

Counterexample 2. Cluster 0 posts RECV tag 0 with number 1. Cluster 1's SEND
takes the clear-to-send and puts row 0 on the ring. Cluster 0 is reset, its
number returns to 0, and the reissued RECV gets number 1 again. Row 0 of the
old transfer arrives and is written into the new receive.

What the model leaves out:

* more than two clusters, and forwarding through a third;
* limbs of more than two rows and packets of more than one beat;
* the wrap of the receive number, which would need 256 receives;
* scratchpad timing and the cycle count of a time-out;
* quiescence, which to the protocol is a long compute-domain reset with
  the clock stopped.

One model is enough here. The receive engine's protocol state is a single
posted receive, compared against each beat as it arrives and cleared in the
same cycle as the engine's time-out or last row, so no pipeline reads it and
writes it later. The kept clear-to-send is written by an arriving packet and
cleared by the send engine's take. When both happen in one cycle for one
source, the arriving one stays and the SEND takes the older, which is the
order "take, then arrive" that the model already explores.

Test cases from the model
-------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Expected
   * - A receive times out after its clear-to-send has reached the sender
     - The RECV ends with XCH_TIMEOUT. After it is retried, a SEND that took
       the old clear-to-send sends rows with the old number, which the new
       receive discards, and its destination stays unwritten.
   * - A late SEND after the retry
     - A second SEND with the same tag takes the retried clear-to-send and
       completes the retried receive.
   * - The receiver's compute domain is reset in mid-transfer
     - The reissued RECV gets a new number, and rows of the old transfer
       still on the ring are discarded.
   * - The sender's compute domain is reset while the receiver waits
     - The receiver keeps forwarding and its RECV ends with XCH_TIMEOUT, or
       with XCH_PROTOCOL when the reset cut a packet.
