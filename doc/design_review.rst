Design review
=============

The architecture was reviewed before design work by working concrete cases through it: operations that meet on one piece of state, full queues, and errors and resets in mid-operation. Every fault found is listed here with the case that shows it, its severity, the fix now in :doc:`architecture` and :doc:`interface` (or the reason for none), and the test or run that covers it. A test marked pending is not written yet, and nothing in this table has been run.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 1
     - A new head enters a normal VC while the previous packet's tail is still queued there and overwrites the VC's route state, so the tail leaves on the new packet's port. Single-flit packets make it common.
     - high
     - Route fields travel with each head in its slot, and a VC's route state is loaded when a head reaches the front, with a bypass for an empty VC. A recovery VC is reused only after all its credits are back.
     - ``lnc_ibuf`` and router tests with back-to-back packets of different routes on one VC, single flits included, and an assertion that route state changes only at a head at the front (pending)
   * - 2
     - The test engine swaps a spare into an entry in the same cycle that a flit is written to that entry under the old map. The flit is lost and stale spare data is read.
     - high
     - The swap is made only when the entry holds no flit, is not the VC's write entry and has no write in flight toward it.
     - directed ``lnc_ibuf`` test that lines a write up with the swap, and an assertion that no write lands on a slot being taken out (pending)
   * - 3
     - A probe finds the destination's local recovery VC busy, backtracks until no hop is uncommitted and is killed, so a packet between connected tiles is lost.
     - high
     - The switch router keeps released flits until COMPLETE, so a KILL before COMPLETE loses nothing, and it retries in hold mode. Busy refusals always lead to a retry (see also 19).
     - corner-case test with two sources contending for one destination's recovery VC, and the use case 1 acceptance run with the exactly-once check (pending)
   * - 4
     - With K = 1 the acknowledgment and the uncommitted count disagree by one hop, so the hop just entered is committed and then released by a NACK, stranding data and credits.
     - high
     - A probe entering hop m commits hop m - K, so exactly min(m, K) hops are uncommitted. A NACK for a committed hop is an error.
     - probe model (:doc:`models`), assertion in ``lnc_probe``, probe test at every K from 0 to 4 (pending)
   * - 5
     - A killed response gives an error notice addressed to the target, which completes an unrelated tag of the target's own, and the real response later completes a reissued tag with wrong data.
     - medium
     - Notices are built only from class 0 packets. A lost class 1 packet is dropped and counted, and the initiator's timeout answers. Stream credit returns are running totals.
     - test that kills a response circuit and checks that only the timeout completes the transaction, once (pending)
   * - 6
     - A link dies under a committed circuit. The switch router sends a SLVERR notice and the destination also answers the poisoned packet, so the transaction completes twice and the second completion hits a reissued tag.
     - high
     - KILL is marked cut when a flit had crossed the dead hop, and then no notice is sent. Downstream closes with a poisoned tail only if it had received a flit. Tags completed with an error are held for the drain bound.
     - use case 3 test that kills a link under a worm and under a circuit before data, with data crossing and after COMPLETE, checking one completion per transaction (pending)
   * - 7
     - On 8 x 8 with K = 1, detour limit 1 and five chosen dead links, the probe from (3,3) is stuck at (4,4) with every hop behind it committed, and the packet is killed though a path south exists.
     - high
     - A stuck front sends KILL, and the lossless retry runs in hold mode, which can backtrack to the switch router and try the other side.
     - directed test with that fault set at K = 1 (pending)
   * - 8
     - With one VC per class and no spares left, a VC's depth reaches zero while a worm is in it. The rest of the worm waits upstream forever and the link still counts as live.
     - high
     - Before a VC reaches zero a slot is moved to it from the deepest VC of the port. A port that cannot give every VC one slot fails and its link dies. Spares run out sooner than one per test would suggest, because a test keeps two slots out.
     - ``lnc_ibuf`` and ``lnc_bist`` test that retires slots under traffic until the port fails, with the credit invariant asserted throughout (pending)
   * - 9
     - A mesh reset clears a crossing FIFO's read pointer while the tile side keeps its write pointer, so stale requests are replayed. A 1-bit epoch wraps after two tile resets and a stale response completes a new read.
     - high
     - Every crossing is reset from both sides and its ports stay not ready until both sides are out of reset. Tags carry a 4-bit epoch, tags outstanding at a reset are held for the drain bound, and the target drops responses of slave transactions issued before a mesh reset.
     - reset tests of each domain alone in mid-traffic, an access in the first cycle after each reset, and two tile resets in quick succession (pending)
   * - 10
     - An uncorrectable error in a slot holding a head or tail loses the flit kind, so a following body flit is routed as an unpoisoned head.
     - medium
     - The flit kind is stored three times and read by majority.
     - ``lnc_ibuf`` test that forces two bits in one slot word and checks that the packet arrives poisoned and framed (pending)
   * - 11
     - Use case 1 puts about 0.05 circuits per cycle through a port beside a dead edge link, each holding the hop for 6K + 8 cycles or more, a load of 1.0 on a single recovery VC at K = 2.
     - high
     - Three recovery VCs of four slots per class by default. Row 15 lengthens the hold, which :doc:`known_issues` tracks.
     - use case 1 acceptance run (8 x 8, six dead links, 0.1 load) reporting probe refusals and the latency ratio (pending)
   * - 12
     - Stage 2 is about 33 gate levels (2.35 ns) against the 1.876 ns period: credit gating, priority arbitration on a 5-bit key, output arbitration, speculative masking, redirection lookup and RAM address fan-out.
     - high
     - The priority is reduced to a registered 2-bit class in stage 1, arbiters are masked round-robin, each VC keeps a registered front-slot address, and speculation is masked by requests.
     - router synthesis at the slow corner with the stage 2 path reported (pending)
   * - 13
     - A fused-off destination returns SLVERR, late: committed hops force a KILL and busy refusals cause retries, so the answer comes after many TTLs.
     - high
     - NACK and KILL carry causes, one TTL budget covers all attempts and backoff is bounded. The reachability search of row 19 now decides DECERR.
     - tests of a fused-off destination and of a destination cut off in operation, under background load, checking DECERR within the DECERR bound (pending)
   * - 14
     - A master streaming writes on one AWID gets about 0.36 beats per cycle between adjacent tiles, and the held AW stalls W for every later write.
     - medium
     - None. The network does not order packets of one flow, so same-ID writes wait for the previous B. Pipelining them belongs with end-to-end retransmission (later work).
     - throughput test of a single-AWID write stream reporting the figure for the README (pending), listed in :doc:`known_issues`
   * - 15
     - A short packet's tail passes a circuit hop and releases it before COMPLETE or KILL arrives, so the backward message finds no record. The switch router never frees its copies, or a KILL cannot discard the circuit's flits.
     - high
     - A hop's record and recovery VC are kept until both the tail and COMPLETE (or KILL) have passed it. The hold then grows with path length, estimated in :doc:`architecture`.
     - probe model (:doc:`models`), and single-flit and two-flit packets through circuits at every K with a link killed after the tail (pending)
   * - 16
     - A tile reset in mid-packet leaves a worm without a tail in the network, holding VCs along its path forever.
     - high
     - The NI's mesh side ends every partly injected packet with a poisoned tail before it accepts new flits, and sinks the rest of every partly ejected packet.
     - tile reset during the injection of a long write and during the ejection of a long read response (pending)
   * - 17
     - A write times out or its tile is reset, the master writes the same address again, and the old write, delayed in the network, lands after the newer one.
     - high
     - New requests from that NI to the affected tiles are held for the drain bound. The target discards slave responses older than NI_TIMEOUT so that late responses also drain in time. Ordering at the slave between writes with different IDs stays free, see :doc:`known_issues`.
     - test that stalls a write in the network past its timeout by force, then writes the same address again (pending)
   * - 18
     - Two reads with one ARID to one tile take different VCs or a circuit, and the second reaches the target first. A write from another master between them lets the later read return older data than the earlier one.
     - medium
     - A read is held while an earlier read with the same ARID to the same tile is outstanding. Reads with one ID to different tiles may still overlap.
     - test with two same-ID reads, the first delayed through a circuit, and a write from another tile between them (pending)
   * - 19
     - Under load, busy refusals decide the outcome. An unreachable destination returns SLVERR, and a packet to a connected tile runs out of TTL while waiting for recovery VCs and is dropped.
     - high
     - Reachability is decided by a TTL-limited search that reserves no VC, and DECERR comes only from its result. Reachable packets retry with age priority for recovery VCs, and an attempt refused at the switch router's own ports also costs TTL.
     - use case 1 run with hot-spot load on one fault, and a fused-off destination under load (pending)
   * - 20
     - A stream receiver's last credit return is lost, or the last segment of a burst is lost, and the sender waits for credit forever.
     - high
     - While credits are outstanding the sender sends a sync packet with its last sequence number. The receiver answers with its running total and times out any gap, skipping the segment with an error mark and returning its credit.
     - stream test that drops the last credit return and, separately, the last segment by force (pending)
   * - 21
     - Two tiles hold different K. An acknowledgment started with one K commits a hop that the probe, counting with the other K, still treats as uncommitted, as in row 4.
     - medium
     - K must be equal in every tile and changed only while no probe is in flight. There is no hardware check, see :doc:`known_issues`.
     - register test that a K above 4 is refused (pending)
   * - 22
     - A mesh reset drops a VALID already asserted on ``m_axi`` or abandons a write burst after its AW, which AXI forbids and which can hang the slave.
     - high
     - A VALID stays asserted until accepted, and a started write burst is finished with WSTRB zero on the beats whose data was lost.
     - mesh reset during an ``m_axi`` write burst with slave backpressure (pending)
   * - 23
     - A slave answers after the initiator's timeout and after the tag's drain hold has ended, so the late response completes a reused tag.
     - high
     - The target discards a response that its slave returns more than NI_TIMEOUT cycles after the request arrived. Every tile must hold the same NI_TIMEOUT.
     - test with a slave model that delays one response past NI_TIMEOUT while the tag is reused (pending)
   * - 24
     - The local input pool fails. The NI can no longer inject and its requests wait forever.
     - medium
     - A failed local port kills the router's four links, so the tile becomes unreachable and its NI completes new requests with DECERR.
     - ``lnc_ibuf`` and ``lnc_bist`` test that fails the local pool (pending)
   * - 25
     - A stream destination becomes unreachable. Its channel never gets credit back and its beats hold ``s_axis`` for every other channel.
     - medium
     - While the destination is unreachable, the sender accepts and drops that channel's beats and counts one DECERR per message.
     - stream test with a destination cut off in operation (pending)
   * - 26
     - The reorder buffer releases a read burst before the whole response has arrived, and a poisoned tail or a mesh reset then needs to change beats already delivered.
     - medium
     - A burst is released on R only when its whole response is in the buffer.
     - test that poisons the last flit of a read response (pending)
   * - 27
     - The target issues a write while its request packet is still arriving, and a poisoned later flit leaves the write partly performed.
     - medium
     - A write is issued on ``m_axi`` only after its whole request packet has arrived.
     - test with a poisoned tail on a write request (pending)
