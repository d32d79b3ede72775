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

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Reduced size
     - Use
   * - ``LANES``
     - 256
     - 16
     - words per row (``L``), so a row packet is ``L / 16`` beats
   * - ``BANK_DEPTH``
     - 32,768
     - 256
     - rows in the scratchpad, which sets ``ROW_W``

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst``
     - in
     - 1
     - gated unit clock and compute-domain reset
   * - ``s_issue_*``, ``m_done_*``
     - 
     - 
     - issue and done ports of the microarchitecture specification
   * - ``cfg_xch_timeout``
     - in
     - 32
     - the XCH_TIMEOUT register
   * - ``m_rd_req_*``, ``s_rd_rsp_*``, ``m_wr_req_*``
     - 
     - 
     - scratchpad client, rank ``DBF_CLIENT_XCH``, whole rows only
   * - ``m_local_t*``
     - out
     - as the ring
     - packets to the forwarder (``tvalid``, ``tready``, ``tdata``, ``tlast``, ``tdest``, ``tuser``)
   * - ``s_local_t*``
     - in
     - as the ring
     - packets for this cluster (``tvalid``, ``tready``, ``tdata``, ``tlast``, ``tid``, ``tuser``)
   * - ``recv_number``, ``recv_number_step``
     - in, out
     - 8, 1
     - receive number kept in the forwarder, advanced once per RECV
   * - ``cts_peer``, ``cts_tag``
     - out
     - 2, 16
     - kept clear-to-send looked up by the waiting SEND
   * - ``cts_hit``, ``cts_number``
     - in
     - 1, 8
     - the entry of ``cts_peer`` is valid with tag ``cts_tag``, and its number
   * - ``cts_take``
     - out
     - 1
     - empty that entry

The forwarder passes ring traffic beat by beat, and a beat for another
cluster always goes ahead of a local beat. It holds the output for no packet,
because a ring whose hops each hold their output for a local packet
deadlocks once the next hop of every one is full of forwarded beats. The
receive engine matches each beat on its own, so interleaved packets need no
reassembly.

The ring input slice, the local delivery slice and the ring output slice each
run on a gated clock (``dbf_clock_gate``). A gate is open in reset, while its
slice holds a beat or is offered one, and while the slice's ``ready`` is low.
A closed gate holds back no change of state, so the forwarder keeps one beat a
cycle, and an idle ring clocks only the kept clear-to-send entries and the
receive number.

``dbf_xch_fwd`` carries the other end of the last five rows and an input
``local_open``, which the cluster drives high while the unit clock runs and
the compute domain is out of reset. While ``local_open`` is low the forwarder
discards data beats for this cluster, including any it still holds, ignores
``s_local_*``, ``cts_take`` and ``recv_number_step``, and closes a local
packet that the reset cut. Clear-to-send packets are written to the kept
entry of their TID whatever ``local_open`` is, and other kinds are discarded.

Operation
---------

A SEND and a RECV run side by side, each engine on one instruction at a
time. ``s_issue_ready`` follows the opcode on offer (the send engine is idle
for a SEND, the receive engine for a RECV). Both report through one done
port in the order they were taken, so a finished SEND waits behind an older
RECV that is still running, and the reverse. An engine becomes idle only
when its report has been taken.

A SEND is reported only while the output register slice is empty, whatever
the other engine is doing. A compute-domain reset clears the slice, so a
beat still held there when the status was given would be lost although the
SEND had reported OK. A RECV report is held the same way unless the send
engine holds an instruction. The cluster stops the unit clock a few cycles
after the last report is taken, and a beat left in the slice would then wait
for the next instruction, but while a SEND runs its own report keeps the
clock running until the slice has drained.

The send engine presents ``AUX[1:0]`` and ``IMM[15:0]`` to the kept
clear-to-send and waits for ``cts_hit``. It then takes the entry and its
number in one cycle and reads the limb's ``R`` rows in order. A read is
requested only while the row buffer has room for every row in flight, so
read data always has a place. With ``B`` beats a row, the buffer holds
``1 + (DBF_SPM_RD_LATENCY + 3 + B) / B`` rows, which is 11 rows at the
reduced size and two at the full size, enough to send one beat every cycle.
Each row leaves as one packet with TUSER carrying the kind, tag, number and
LOGN. The SEND finishes OK when the last beat of its last row has been taken
by the forwarder, and its report follows in the next cycle at the earliest.
Through traffic that holds back the SEND's last beats therefore delays its
report as well.

The receive engine takes ``recv_number + 1`` as its number and advances the
forwarder's counter in the same cycle. It sends one clear-to-send, then
matches every arriving beat against the posted source, tag and number. Beats
that do not match are taken and dropped at once, so the ring never waits on
them. Matching beats are assembled into the row register, which is also the
write request, and a beat is taken only while that register is free or is
being granted, so a row that waits for its write holds back the next row
and nothing else. The RECV finishes once the write of its last row has been
granted.

A clear-to-send is merged into the unit's packet stream only between data
packets, and both reach the forwarder through one register slice. A SEND
that names the cluster itself takes the kept clear-to-send of its own
cluster, normally that of the RECV beside it once it has come round the
ring, and its rows come round the same way.

.. list-table::
   :header-rows: 1

   * - Status
     - Cause
   * - OK
     - every row sent, or every row received and written
   * - XCH_TIMEOUT
     - a SEND saw no matching clear-to-send for XCH_TIMEOUT cycles, or a
       RECV saw no matching beat for XCH_TIMEOUT cycles since its
       clear-to-send or its last matching beat, with no row write pending
   * - XCH_PROTOCOL
     - a matching beat with another LOGN, with TLAST on a beat other than
       the row's last, or with the cut bit TUSER[31] set

A matching beat in the cycle the limit is reached still counts. The send
engine counts from the cycle after it takes the SEND, and the receive engine
from the cycle after it hands its clear-to-send to the register slice. The
forwarder writes an arriving clear-to-send into its kept entry two cycles
after the beat is taken on ``s_xch``, and passes a data beat to the receive
engine two cycles after it is taken there. A clear-to-send with nothing
ahead of it is offered on ``m_xch`` one cycle after the count starts. A SEND
therefore takes a clear-to-send that arrives on ``s_xch`` at most
XCH_TIMEOUT - 1 cycles after the SEND was taken, and a RECV takes a first
row that arrives from 3 cycles before to XCH_TIMEOUT - 3 cycles after its
clear-to-send is first offered, at both sizes. A failed
RECV reports after any row write already requested has been granted. The
command processor then poisons the destination buffers as it does for a
failed LOAD and needs no change for RECV.

Resets and power
----------------

A compute-domain reset returns both engines to idle and drops their
instructions without a report. ``m_local_tvalid`` and ``s_local_tready`` are
held low while ``rst`` is high, because the registers behind them clear
only at the next edge. The forwarder keeps forwarding, keeps the receive
number and the kept clear-to-send, and discards data for this cluster until
``local_open`` rises. A packet that the send engine had started is closed by
the forwarder with one beat of zero data that carries TLAST, the packet's
TDEST and TUSER, and the cut bit TUSER[31], so every packet on the ring
ends. The receiver of such a packet fails with XCH_PROTOCOL at the closing
beat, whichever beat the reset cut at, and does not write the row. When the
reset comes between rows, or at the reduced size where a row is one beat, no
packet is cut and the receiver fails with XCH_TIMEOUT instead. A SEND that
has reported OK is never cut, because of the report rule above.

The unit clock gate opens for an issued instruction and closes a few cycles
after the last report, as for every unit. A receive is only posted while
an instruction runs, so data that arrives while the gate is closed cannot
match and is discarded by the forwarder. Quiescence waits for the window to
drain, so a SEND or RECV in flight delays the Q-channel accept until it
finishes or times out.

Protocol decisions
------------------

The specification left the following open. Where a choice was checked, the
check is named.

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
* The forwarder arbitrates beat by beat and lets packets of different
  sources interleave. With arbitration per packet, the unit testbench at
  ``LANES`` 128 (eight beats a packet) deadlocked within the first transfers
  in both directions with a third cluster forwarding through both sides,
  each forwarder holding its output for a local packet while its next hop
  was full of forwarded beats. The protocol model has one-beat packets and
  no third cluster, so it cannot show this.
* Forwarded beats always go first, as the specification asks, so a
  cluster's own packets can wait as long as through traffic fills its
  output, and the RECV at the other end can time out meanwhile.
* A SEND that finishes OK has only put its rows on the ring. The receiver's
  status is the one that tells whether the limb arrived.
* A cut packet is marked by a TUSER bit on its closing beat, not by its
  length alone. A packet cut after all but its last beat has the length and
  TLAST of a whole row, and without the bit its receiver would write the row
  with its last 16 words zero.
* The rows carry the sender's LOGN in TUSER[30:26], so a RECV can fail a
  mismatched limb with XCH_PROTOCOL.
* The receive time-out runs from the clear-to-send and restarts at every
  matching beat, and no time-out is taken while a row write is pending. The
  send time-out covers only the wait for the clear-to-send.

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

Verification
------------

The unit testbench (``dv/unit/xch``, target ``test-xch``) joins two units,
each with its own ``dbf_xch_fwd`` and a behavioral scratchpad port, on a
ring that also holds a behavioral third cluster. Each unit runs on a gated
clock that opens for an offered instruction and closes eight cycles after
the last report, and ``local_open`` follows the gate as in the cluster. That cluster injects packets
addressed to itself, which pass through both forwarders, and checks that they
return unchanged and in order. It discards the packets that the units send
to it, so a RECV that names it as source waits on a silent peer. Ring hops stall at random, scratchpad grants
are random, and the done port takes reports at random. Expected limbs are the
sender's scratchpad rows, and a failed or discarded transfer is checked by
the absence of writes to the destination rows. The command processor stand-in
checks that reports arrive in issue order.

.. list-table::
   :header-rows: 1

   * - Section
     - What it checks
   * - sizes
     - every LOGN, RECV or SEND offered first, with and without stalls, and the beat rate without stalls
   * - swap
     - both sides SEND and RECV at once
   * - order
     - a SEND that ends behind an older RECV on the same side is reported after it
   * - time-outs
     - a lone RECV and a SEND whose tag differs from the kept clear-to-send end with XCH_TIMEOUT, with no write
   * - stale clear-to-send
     - model counterexample 1 and the late SEND after the retry
   * - size mismatch
     - XCH_PROTOCOL with no write
   * - receiver reset
     - model counterexample 2, a RECV offered in the first cycle after the reset and a new number for it
   * - late reissue
     - a RECV cut by its reset and reissued only after the cut SEND has finished, on a ring that is ready 8% of the time, completed by a second SEND
   * - sender reset
     - a reset in mid-packet, XCH_PROTOCOL at the full size (XCH_TIMEOUT at the reduced size), and a SEND offered in the first cycle after it
   * - report and reset
     - a SEND beside a RECV from the silent third cluster, a burst of through
       traffic from that cluster holding back the last 1 to 6 of the SEND's
       beats, and the sender reset from the cycle after its report is taken;
       the RECV must end OK with the whole limb (2^13 at the full size, 2^8
       at the reduced size)
   * - cut rows
     - the sender reset once 0 to ``B - 1`` beats of the last row of a
       2^13 limb (2^5 at the reduced size) have reached the forwarder; the
       RECV must fail with XCH_PROTOCOL (XCH_TIMEOUT after 0 beats) with
       every row but the last written
   * - kept clear-to-send
     - a clear-to-send that reached the sender before its reset releases the SEND issued after it
   * - random
     - random transfers and swaps under random stalls
   * - SEND to itself
     - a SEND and a RECV that name side 0 itself, with either offered
       first, both OK with the limb copied and every beat put on the ring;
       alone, each ends with XCH_TIMEOUT, with no beat sent and no row
       written
   * - time-out boundaries
     - beats from the third cluster placed on side 0's ring input at a
       chosen edge. For XCH_TIMEOUT 0, 1, 2, 3, 5, 100, 1,000 and 65,539 a
       first row XCH_TIMEOUT - 3 and XCH_TIMEOUT - 2 cycles after the
       clear-to-send left, and a clear-to-send XCH_TIMEOUT - 1 and
       XCH_TIMEOUT cycles after the SEND was taken. The expected status comes
       from the rule of the interface specification, with the limb compared
       or no row written, and a clear-to-send that came too late must serve
       a second SEND at once. Also a lone first beat 4 cycles before the
       offer, which must be discarded, and at XCH_TIMEOUT 40 a clear-to-send
       held 10 cycles on the ring output, with the wait counted from its
       offer

``dbf_xch_sva`` is bound to the unit in this testbench and at the top level.
It checks that requests and reports hold until taken, that every scratchpad
request is a row request with ``k`` and ``c`` zero, that read data only
follows a granted read, that writes stay inside the posted limb, that the
local port is closed in reset, that the kept clear-to-send is taken only on a
hit, that packets have their stated length, that a SEND reports OK only after
the forwarder has taken every beat of its rows and that a matching beat with
the cut bit fails the receive. The forwarder's checker requires the cut bit
on every closing beat and on no beat from the unit, and that a slice whose
clock is closed takes and holds no beat and would change none of its
registers. ``dbf_axis_sva`` checks
both local links and the ring output of each side.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``make test-xch_reduced`` (seeds 1 to 4)
     - pass, 1.000 beats per cycle at 2^8 without stalls
   * - ``make test-xch_full`` (seed 1)
     - pass, 1.000 beats per cycle at 2^16 without stalls
   * - ``make formal-xch``, ``formal-xch_recv_lanes16``, ``formal-xch_recv_lanes32``
     - pass, with the forwarder's clock gates held open (see the verification plan, "Formal proofs")
   * - ``make model``
     - pass, as listed above, and not rerun after the report rule and the
       cut bit, which change no message of the model (its packets are one
       beat and leave the sender at once)
   * - ``make lint-verilator-reduced``, ``lint-verilator-full``, ``lint-slang-reduced``
     - no warning
   * - ``make test-top_exchange``, ``test-top_xch_transfer``, ``test-top_xch_transfer_late_reset``
     - pass, with 61, 2,326 and 2,326 checks
   * - ``make synth-xch`` (full size, slow corner, before placement)
     - worst setup slack +1,268 ps at 2.5 ns, 123,784 cells, most of them
       the row registers and their beat multiplexers (not rerun with the
       report rule and the cut bit)

The top-level transfer tests between two clusters are written separately
from this unit's testbench.
