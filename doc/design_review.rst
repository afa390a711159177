Design review
=============

The architecture was reviewed before design work by working concrete cases through it: operations that meet on one piece of state, full queues, and errors and resets in mid-operation. Every fault found is listed here with the case that shows it, its severity, the fix now in *Architecture* and *Interface* (or the reason for none), and the test or run that covers it. Rows 15 to 20 were found in a later pass of the review, and the probe model (*Protocol models*) settled rows 15 and 19. Rows 28 to 35 are faults that tests of the built design found, rows 36 to 43 faults that later tests, synthesis runs and reasoning found, rows 44 and 45 faults of the circuit protocol under load, rows 46 to 55 the review of the changed circuit protocol, rows 56 to 69 faults that later tests, synthesis runs, a model and reading the RTL found, rows 70 to 75 the mesh-wide fault records and reach sets, rows 76 to 79 the probe unit's and slot pool's timing, rows 80 to 82 the heads kept until their link takes them, row 83 a count that a mesh reset repeated, rows 84 to 95 the review of the circuits that carry use case 1 load (circuit tags, recovery VCs freed behind the tail, held runs and two switch contexts per normal VC), rows 96 and 97 faults that the probe model and the build of the circuit tags found, and rows 98 to 110 faults at resets, in the stream NI, the link's silence timer, a probe checker and a crossing, found by tests of the built design and by reading it, listed with their fixes in the same way.

Tests are named as registered in ``dv/*/tests.mk`` and run with ``make test T=<name>``. Most ``lnc_ibuf`` tests are also registered for the local, minimum and maximum configurations (for example ``ibuf_local_retire``, ``ibuf_min_retire`` and ``ibuf_max_retire`` beside ``ibuf_retire``). Model runs are named as ``make model`` prints them, where ``probe_s<n>_k*`` stands for scenario n of the probe model at K = 0 to 4. The counterexample cases of ``dv/tests/cases`` run as the ``circuit_case_*`` tests. A test marked pending is not written yet. This table does not record results, and a failing test is listed in *Known issues*.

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
     - ``ibuf_routes`` and ``router_back_to_back`` (back-to-back packets of different routes on one VC, single flits included), ``router_random`` for recovery VCs, and the ``lnc_ibuf_chk`` assertion that route state changes only when a head is at the front
   * - 2
     - The test engine swaps a spare into an entry in the same cycle that a flit is written to that entry under the old map. The flit is lost and stale spare data is read.
     - high
     - The swap is made only when the entry holds no flit, is not the VC's write entry and has no write in flight toward it.
     - ``ibuf_swap_race``, ``ibuf_alone`` and ``ibuf_parked``, with the ``lnc_ibuf_chk`` assertion that no write lands on an entry being swapped or removed
   * - 3
     - A probe finds the destination's local recovery VC busy, backtracks until no hop is uncommitted and is killed, so a packet between connected tiles is lost.
     - high
     - The switch router keeps released flits until COMPLETE, so a KILL before COMPLETE loses nothing, and it retries in hold mode. An attempt that met a busy refusal is always retried (see 19).
     - ``make model`` (``probe_s1_k*``), case ``model_busy_ttl_reachable.txt``. ``circuit_case_busy_ttl_reachable``, ``circuit_last_rvc`` (two probes from opposite ends for one recovery VC), ``probe_kill_retry`` and ``probe_busy_retry``, and the exactly-once check of ``circuit_use_case1_short``
   * - 4
     - With K = 1 the acknowledgment and the uncommitted count disagree by one hop, so the hop just entered is committed and then released by a NACK, stranding data and credits.
     - high
     - A probe entering hop m commits hop m - K, so exactly min(m, K) hops are uncommitted. A NACK for a committed hop is an error.
     - ``make model`` (every ``probe_s<n>_k*`` run checks commitment at K = 0 to 4). ``circuit_boot_link_k0`` to ``circuit_boot_link_k4`` (one-flit, two-flit and long packets through a circuit at every K), ``probe_k0`` and ``probe_k2``, the ``lnc_probe_chk`` assertion that no NACK arrives for a committed hop, and the link monitor of ``dv/circuit``
   * - 5
     - A killed response gives an error notice addressed to the target, which completes an unrelated tag of the target's own, and the real response later completes a reissued tag with wrong data.
     - medium
     - Notices are built only from class 0 packets. A lost class 1 packet is dropped and counted, and the initiator's timeout answers. Stream credit returns are running totals.
     - ``ni_faults`` checks that a dropped response is answered once, by the timeout. ``probe_decerr`` and ``circuit_unreachable`` (class 0 gets a notice, class 1 is dropped and counted)
   * - 6
     - A link dies under a committed circuit. The switch router sends a SLVERR notice and the destination also answers the poisoned packet, so the transaction completes twice and the second completion hits a reissued tag.
     - high
     - KILL is marked cut when a flit had crossed the dead hop, and then no notice is sent. No message goes backward on a hop after COMPLETE has passed it, so the switch router never sends a SLVERR notice. Downstream closes with a poisoned tail only if it had received a flit. Tags completed with an error are held for two to three drain bounds.
     - ``make model`` (``probe_s5_k*``, a link death at any step), case ``model_cut_fragment_complete.txt``, ``ni_poison`` for one completion per poisoned packet. ``circuit_death_circuit`` (a link dies under a committed circuit, one completion, no notice), ``circuit_death_worm``, ``top_uc3_cut``
   * - 7
     - On 8 x 8 with K = 1, detour limit 1 and five chosen dead links, the probe from (3,3) is stuck at (4,4) with every hop behind it committed, and the packet is killed though a path south exists.
     - high
     - A stuck front sends KILL, and the lossless retry runs in hold mode, which can backtrack to the switch router and try the other side.
     - ``make model`` (stuck fronts retried in hold mode on 3 x 3 at K = 0 to 4). ``circuit_review_row7`` at K = 1 and detour limit 1, with links (3,3)-(4,3), (4,4)-(5,4), (4,4)-(4,5), (4,3)-(5,3) and (4,3)-(4,2) dead, because the case does not name its five links. Every packet arrives
   * - 8
     - With one VC per class and no spares left, a VC's depth reaches zero while a worm is in it. The rest of the worm waits upstream forever and the link still counts as live.
     - high
     - Before a VC reaches zero a slot is moved to it from the deepest VC of the port. A port that cannot give every VC one slot fails and its link dies. Spares run out sooner than one per test would suggest, because a test keeps two slots out.
     - ``ibuf_retire`` (slots retired under traffic until the port fails, slots lent between VCs) and ``ibuf_shrink``, with the credit invariant of ``lnc_ibuf_chk``. ``bist_min_exhaust`` and ``bist_local_exhaust`` retire slots with the test engine until the port fails, and ``bist_mesh_2x2_retire`` retires six slots past the spares with the mesh credit checker on
   * - 9
     - A mesh reset clears a crossing FIFO's read pointer while the tile side keeps its write pointer, so stale requests are replayed. A 1-bit epoch wraps after two tile resets and a stale response completes a new read.
     - high
     - Every crossing is reset from both sides and its ports stay not ready until both sides are out of reset. From when a reset reaches the other side, no word written before it is read. Tags carry a 4-bit epoch, and the target drops responses of slave transactions issued before a mesh reset.
     - ``common_cdc_fifo``, ``ni_tile_reset``, ``ni_double_tile_reset``, ``ni_mesh_reset``, ``ni_reset_first_cycle``, ``regs_reset``, ``top_tile_reset`` and ``top_mesh_reset`` (each domain alone in mid-traffic, requests in the first cycle after the reset, two tile resets in quick succession)
   * - 10
     - An uncorrectable error in a slot holding a head or tail loses the flit kind, so a following body flit is routed as an unpoisoned head.
     - medium
     - The flit kind is stored three times and read by majority.
     - ``ibuf_ecc_double`` (two stuck data bits and a stuck kind bit in one slot, flits come out poisoned and framed)
   * - 11
     - Use case 1 puts about 0.05 circuits per cycle through a port beside a dead edge link, each holding the hop for 6K + 8 cycles or more, a load of 1.0 on a single recovery VC at K = 2.
     - high
     - Three recovery VCs of four slots per class by default. Row 15 lengthens the hold, and the probe model estimates refusal rates of 19% to 27%, which *Known issues* tracks.
     - ``circuit_use_case1`` (8 x 8, six dead links, 0.1 load) reports launches, NACKs and the latency ratio. It fails its latency target (5.67 against 2, see *Known issues*) with no NACK or KILL counted
   * - 12
     - Stage 2 is about 33 gate levels (2.35 ns) against the 1.876 ns period: credit gating, priority arbitration on a 5-bit key, output arbitration, speculative masking, redirection lookup and RAM address fan-out.
     - high
     - The priority is reduced to a registered 2-bit class in stage 1, arbiters are masked round-robin, each VC keeps a registered front-slot address, and speculation is masked by requests. After synthesis, the link word is captured in every cycle, the next VC front state is selected by the grant, and the priority arbiter works in one pass. Stage 2 still misses, see *Known issues*.
     - ``make synth TOP=lnc_router_syn`` shows stage 2 missing by 175 ps in the stage report (171 ps before the changes) and the whole design by 52 ps in the layout estimate
   * - 13
     - A fused-off destination returns SLVERR, late: committed hops force a KILL and busy refusals cause retries, so the answer comes after many TTLs.
     - high
     - NACK and KILL carry causes and the busy flag. DECERR comes only from an attempt that met no busy refusal, and every other attempt is retried (see 19).
     - ``make model`` (``probe_s3_k*`` and ``probe_s4_k*``, unreachable destinations with a competing packet). ``circuit_unreachable`` (a fused-off router and a cut-off tile, notices within B_DECERR at zero load, then under background load) and ``circuit_case_busy_ttl_unreachable``
   * - 14
     - A master streaming writes on one AWID gets about 0.36 beats per cycle between adjacent tiles, and the held AW stalls W for every later write.
     - medium
     - None. The network does not order packets of one flow, so same-ID writes wait for the previous B. Pipelining them belongs with end-to-end retransmission (later work).
     - ``top_same_awid_writes`` measures the rate, listed in *Known issues*
   * - 15
     - A short packet's tail passes a circuit hop and releases it before COMPLETE or KILL arrives, so the backward message finds no record. The switch router never frees its copies, or a KILL cannot discard the circuit's flits.
     - high
     - A hop's record and recovery VC are kept until both the tail and COMPLETE have passed it, or until NACK or the ABORT after a KILL. No message goes backward on a hop after COMPLETE has passed it. Hop 1 is then held about max(6K + F + 9, 6n) cycles, see *Architecture*.
     - ``make model`` (``probe_s1_k*`` to ``probe_s5_k*``, and ``probe_tail_frees_hop``, which restores the old rule and must find its counterexample), case ``model_tail_release_complete.txt``. ``circuit_case_tail_release_complete``, and one-flit and two-flit packets through circuits in ``circuit_boot_link_k0`` to ``circuit_boot_link_k4``
   * - 16
     - A tile reset in mid-packet leaves a worm without a tail in the network, holding VCs along its path forever.
     - high
     - The NI's mesh side ends every partly injected packet with a poisoned tail before it accepts new flits, and sinks the rest of every partly ejected packet.
     - ``top_tile_reset_long_write`` (a tile reset after 20 beats of a 64-beat write), ``ni_tile_reset``, ``ni_double_tile_reset`` and ``top_tile_reset`` (tile resets under traffic)
   * - 17
     - A write times out or its tile is reset, the master writes the same address again, and the old write, delayed in the network, lands after the newer one.
     - high
     - Every request carries its NI's count of timeouts and tile resets that found a tag open. A target refuses a request with a lower count than one it has taken from that tile, and issues a request with a higher count only when ``m_axi`` is idle. A timed-out request is therefore performed, if at all, before every later request from the same ``s_axi`` port to the same tile.
     - ``ni_timeout_write_order`` (a slave holding the first write, an old write and an old read overtaken in the network), ``ni_old_write``, ``top_timeout_write_order`` and ``top_reset_order``
   * - 18
     - Two reads with one ARID to one tile take different VCs or a circuit, and the second reaches the target first. A write from another master between them lets the later read return older data than the earlier one.
     - medium
     - A read is held while an earlier read with the same ARID to the same tile is outstanding. Reads with one ID to different tiles may still overlap.
     - ``ni_same_id_read`` (same-ID reads delayed in the network with a write from another tile between them), ``top_same_id_reads`` and ``top_fifo_order``. A delay through a circuit is not tested with same-ID reads
   * - 19
     - Under load, busy refusals decide the outcome. An unreachable destination returns SLVERR, and a packet to a connected tile runs out of TTL while waiting for recovery VCs and is dropped.
     - high
     - There is no separate search. DECERR comes only from an attempt that returns with no candidate left, or runs out of TTL in hold mode, without a busy refusal. Every other failed attempt is retried in hold mode with the TTL reloaded and a backoff that doubles after each busy failure, and claims give older packets the recovery VCs first.
     - ``make model`` (``probe_s3_k*``, ``probe_s4_k*``, and ``probe_shared_ttl_unreachable`` and ``probe_shared_ttl_reachable``, which restore the old rule and must find SLVERR), cases ``model_busy_ttl_unreachable.txt``, ``model_busy_ttl_reachable.txt``, ``model_switch_port_retry.txt``, ``model_stale_claim.txt`` and ``model_stale_fragment_refusal.txt``. ``circuit_case_busy_ttl_unreachable``, ``circuit_case_busy_ttl_reachable``, ``circuit_case_switch_port_retry``, ``circuit_case_stale_claim`` and ``circuit_case_stale_fragment_refusal`` run those cases, and ``circuit_unreachable`` a fused-off destination under background load. A use case 1 run with hot-spot load is not written at the mesh level
   * - 20
     - A stream receiver's last credit return is lost, or the last segment of a burst is lost, and the sender waits for credit forever.
     - high
     - While credits are outstanding the sender sends a sync packet with its last sequence number. The receiver answers with its running total and skips a segment still missing one drain bound after it learned of the gap, with an error mark, and returns its credit.
     - ``top_axis_credit_loss`` and ``top_axis_segment_loss`` (the last credit return and the last segment of a burst lost by force on 4 x 4), ``axis_lost_credit``, ``axis_lost_segment`` and ``axis_lost_last`` (2 x 2)
   * - 21
     - Two tiles hold different K. An acknowledgment started with one K commits a hop that the probe, counting with the other K, still treats as uncommitted, as in row 4.
     - medium
     - Every probe carries the K of its switch router, and every hop of the circuit uses it. A write of K applies from the next launch.
     - ``probe_k_carried``, ``circuit_mixed_k`` and ``circuit_mixed_k_full`` (K = (x + 2y) mod 5 per tile), the ``probe_s*_k0_k4`` and ``probe_s*_k4_k1`` model runs, ``top_k_change`` and ``top_k_change_one``
   * - 22
     - A mesh reset drops a VALID already asserted on ``m_axi`` or abandons a write burst after its AW, which AXI forbids and which can hang the slave.
     - high
     - A VALID stays asserted until accepted, a write burst already started on ``m_axi`` is finished with its real data, and requests not yet issued are dropped.
     - ``ni_mesh_reset`` and ``top_mesh_reset`` (mesh resets under traffic), with the port assertions that every VALID holds until accepted
   * - 23
     - A slave answers after the initiator's timeout and after the tag's drain hold has ended, so the late response completes a reused tag.
     - high
     - The return handle's epoch field carries the epoch of the use, taken from a window of eight 65,536-cycle slices. A use of a tag that times out or is open at a tile reset is abandoned, and its epoch stays out of use until its late answer arrives or its slice leaves the window. A late answer (response or notice) of an abandoned epoch is discarded and counted in CNT_LATE if it arrives within 524,288 cycles (see row 37). The target forwards late slave responses.
     - ``ni_stale_response``, ``ni_stale_tile_resets`` (32 tile resets with a response held), ``ni_late_window``, ``top_stale_response``, ``top_timeout`` and ``ni_timeout``
   * - 24
     - The local input pool fails. The NI can no longer inject and its requests wait forever.
     - medium
     - A failed local port kills the router's four links, so the tile becomes unreachable and its NI completes new requests with DECERR.
     - ``ibuf_local_retire`` and ``ibuf_flag_fault`` fail a pool in the unit. ``fmgr_router_death`` kills the four links and shows the router dead to its neighbors. A top-level test of a local pool failure and the DECERR that follows is not written
   * - 25
     - A stream destination becomes unreachable. Its channel never gets credit back and its beats hold ``s_axis`` for every other channel.
     - medium
     - While the destination is unreachable, the sender accepts and drops that channel's beats and counts one DECERR per message.
     - ``top_axis_dest_cut`` (a destination cut off with FAULT_SET on 4 x 4, other channels keep flowing, one DECERR per message), ``axis_decerr`` (2 x 2, a fused-off tile)
   * - 26
     - The reorder buffer releases a read burst before the whole response has arrived, and a poisoned tail or a mesh reset then needs to change beats already delivered.
     - medium
     - A burst is released on R only when its whole response is in the buffer.
     - ``ni_poison`` and ``ni_faults`` (a random flit of every kind of packet poisoned, or the packet cut short with a poisoned tail)
   * - 27
     - The target issues a write while its request packet is still arriving, and a poisoned later flit leaves the write partly performed.
     - medium
     - A write is issued on ``m_axi`` only after its whole request packet has arrived.
     - ``ni_poison`` and ``ni_faults``, as for 26
   * - 28
     - A head wins its output VC toward a port that dies before its first flit leaves. The packet has lost nothing but is dropped, and the initiator's timeout answers with SLVERR. A head granted in the cycle after the death reaches the registered dead-port mask is lost the same way.
     - medium
     - The head returns to route computation and switches to a circuit, and its output VC is given back with its credits unchanged. Switch grants take the dead-port mask unregistered, and a death forced through the fault manager reaches the link one cycle after the map shows it, so every flit granted before the death still leaves.
     - ``circuit_reroute`` (the death one cycle before, in and after the VC grant, at zero load and behind a blocker), ``router_circuit_reroute``, ``top_reroute_at``, ``top_reroute_after`` and ``top_reroute_before``
   * - 29
     - An unreachable destination's error notice has a dead XY port at the switch router. The request is dropped without a notice, and the initiator answers SLVERR by timeout where DECERR is due.
     - medium
     - The notice switches to a circuit: the context launches a class 1 probe toward the source and sends the notice on the circuit's recovery VC. A notice whose own circuit fails is dropped and counted.
     - ``probe_decerr``, ``probe_notice_circuit``, ``circuit_notice_dead_port`` and ``top_notice_dead_port``
   * - 30
     - Two packets with equal class, msg, source, destination and return handle detour through one router at the same time. An uncompleted hop of one counts as a loop for the other, which ends with DECERR although its destination is reachable. Every segment of a stream channel has the same handle.
     - high
     - A probe carries a launch tag of its switch router, switch context and a 12-bit launch sequence number that advances with every launch. Only an uncompleted hop of the same launch is a loop, and every other hop is busy.
     - ``probe_identity``, ``circuit_fused_detour_parallel``, ``axis_decerr_detour`` and the probe model runs
   * - 31
     - A router is cut while a worm fills a VC behind it. The first entry freed after the input link died takes the synthesized poisoned tail in the same cycle that its RETURN leaves, so the entry is counted both as a returned credit and as occupied, and a VC shrunk by the slot test can exceed its advertised depth.
     - medium
     - The tail is written only into a VC with a free entry whose credit has already left the pool's message register (``vc_credit``), as a sender holding a credit would write it.
     - ``circuit_death_router`` (4 x 4, a router cut under eight worms in both dimensions), ``top_uc1_kill_16x2``, with ``a_write_with_credit`` and ``a_credit_flag`` in ``lnc_ibuf_chk`` and the per-link credit checker bound in every top-level, circuit and mesh testbench
   * - 32
     - A stream channel goes quiet after losing the segment that holds TLAST, and its message stays open on ``m_axis``.
     - medium
     - The sync carries whether the channel's last closed segment ended a message, and the receiver ends the message with the added beat when it skips that segment.
     - ``axis_lost_final``, ``axis_lost_final_timeout`` and ``top_axis_quiet_loss``
   * - 33
     - Stream credits are fixed at CHANNEL_SEGMENTS and the receive timeout at the drain bound, so software cannot tune either.
     - low
     - STREAM_CREDITS and STREAM_TIMEOUT registers.
     - ``regs_stream``, ``axis_registers``, ``axis_lost_final_timeout``, ``top_axis_credit_limit`` and ``top_axis_quiet_loss``
   * - 34
     - Short stream messages reach 0.79 beats per tile cycle, because the delivery unit idles between segments.
     - low
     - The delivery unit reads ahead through a queue with per-unit marks, places are freed as they are read, and the sender waits for a credit only when it closes a segment.
     - ``axis_throughput``, ``axis_throughput_long`` and ``top_axis_perf``
   * - 35
     - Several ports send an error notice in one cycle, and CNT_NOTICE counts one.
     - low
     - The probe unit's notice and drop events are counts per cycle.
     - ``circuit_fused_detour_parallel`` (notice events against notices delivered) and ``regs_counters``
   * - 36
     - Synthesis of a tile builds each repeated module (input buffers, links, crossing FIFOs) apart against time budgets at its ports. The allocator's path to an input buffer's room flag crosses such a border, the tile misses the mesh clock by about 900 ps against about 70 ps for the router alone, and every router group comes out worse because the tool relaxes the whole clock.
     - medium
     - Every top is built flat, and the synthesis run fails if a register copy appears, so the netlist stays paired with the RTL.
     - ``make synth TOP=lnc_tile_axi_syn`` and ``make synth TOP=lnc_tile_axis_syn`` beside ``make synth TOP=lnc_router_syn`` (*Router paths in the tile* in *Synthesis*)
   * - 37
     - Late answers that never arrive keep their generations of a tag out of use until a mesh reset. After 15 such losses the tag is gone, so over a long life with link deaths the tag pool drains until the NI stalls.
     - medium
     - The epoch of a use comes from a window of eight 65,536-cycle slices. An abandoned epoch is freed when its answer arrives or its slice leaves the window, so a tag is out of use for at most one slice. An answer older than 524,288 cycles is not caught, which is listed in *Known issues*.
     - ``ni_lost_answers`` (17 answers lost on one tag, then new reads on it), ``ni_late_window`` (late answers on both sides of a slice edge) and ``top_tag_losses`` (not yet run to completion)
   * - 38
     - The initiator's address FIFOs and stages accept AR and AW while all 64 tags are in use, so up to 70 transactions are open at one ``s_axi`` port against the 64 that the specification allows.
     - low
     - The initiator counts open transactions and holds ARREADY and AWREADY low at 64. AR and AW take turns for the last place.
     - ``ni_open_limit``, ``top_stale_response`` and ``a_s_open_within_tags`` in ``lnc_axi_ni_chk``, with the testbench's open count checked at every port
   * - 39
     - A stream message whose TLAST segment ended with DECERR, or whose route was cut, stays open on ``m_axis`` until its channel sends another message.
     - medium
     - The sender sends syncs while a message is in progress. The receiver ends a message that has been quiet for NI_TIMEOUT plus the receive timeout with the added beat and drops the rest of that channel's message.
     - ``axis_cut_open``, ``axis_cut_open_stop``, ``top_axis_decerr_end`` and ``a_quiet_open``
   * - 40
     - A stream segment closed without a credit is dropped at the receiver for lack of room, counted nowhere, and its message is not marked.
     - medium
     - STREAM_DROPPED counts it. The segment past the window becomes a known gap, is skipped one receive timeout later, and its message ends with the added beat.
     - ``axis_drop``, ``regs_stream`` and ``top_axis_uncredited_drop``
   * - 41
     - Every retry toward an unreachable stream destination holds ``s_axis`` for up to a DECERR bound, so the source's other channels wait behind it.
     - medium
     - A channel marked unreachable takes its messages at one beat per cycle and drops them. One drain bound after the last notice, a sync of a new generation probes the route, and a credit answering it clears the mark.
     - ``axis_unreachable``, ``a_marked_no_wait`` and ``top_axis_dest_cut_long``
   * - 42
     - A restarting stream sender sends new-epoch syncs with the old sequence count, so a receiver can skip segments that never existed and drop the first segments of the restarted channel.
     - medium
     - No sync or probe is sent while the sender restarts.
     - found by reasoning, no test shows it
   * - 43
     - A sync notice marks a stream channel in the middle of a message, and that message is never counted in CNT_DECERR.
     - low
     - The message is owed one count, paid at the next notice, probe or TDEST change.
     - ``top_axis_decerr_end``
   * - 44
     - Under use case 1 load a probe toward an unreachable tile meets busy recovery VCs on most attempts, and DECERR comes only from an attempt without a busy refusal. DECERR comes after the drain bound (2,603 cycles against 1,015 on 3 x 3) or the initiator's timeout answers SLVERR first.
     - high
     - A router next to the destination decides from its own fault map that the tile is cut off (its router dead or every link dead). At the switch router this gives DECERR in the launch step, elsewhere the probe is answered with KILL(unreachable), which gives DECERR whatever busy refusals the attempt met, and every router it passes keeps a cut-off entry in its reroute cache. A neighbor with no live link but the one back is refused as dead, not busy. Groups of live tiles cut off together are listed in *Known issues*.
     - ``circuit_case_busy_ttl_unreachable`` (bound checked), ``circuit_case_cut_off_busy``, ``probe_verdict_launch``, ``probe_verdict_kill``, ``probe_dead_end``, ``top_uc1_unreachable`` and ``top_uc1_unreachable_8x8``
   * - 45
     - From a packet's second busy failure on, its backoff exceeds the claim timeout, so its claims lapse between its retries and younger packets can keep taking the hops it needs. A tile with one live link answers SLVERR by timeout to a reachable destination (``top_k_change_detours``).
     - high
     - A claim is kept through its claimant's grants, renewed by every attempt that reaches the port, cleared by the claimant's COMPLETE or after the claim timeout, replaced only by a packet of higher rank, and holds back one free VC while the claimant holds none. The backoff is capped at 4 BACKOFF_LIMIT, so the longest interval between two steps of a packet at one port stays below the claim timeout.
     - ``probe_claim_kept``, ``probe_backoff_cap``, ``probe_wait_limit``, ``a_claim_outlasts``, ``top_k_change_detours`` and ``top_k_change_one_detours``
   * - 46
     - KILL(unreachable) arrives after ACK(0) has bound the packet at the switch router (4 x 4, K = 2), and no rule says what to do with the held copies.
     - high
     - The context rewinds if bound, drops hold, and then sends the notice in place of the head.
     - ``probe_verdict_bound``
   * - 47
     - The DECERR bound under load fails for a cut-off tile when the router next to it has a stale map, when the switch router is away from it, or when the notice's own XY path is dead.
     - high
     - The bound is stated only where a router that knows is reached, later requests use the cut-off cache entry, and notice circuits rank highest. The remaining cases are listed in *Known issues*.
     - ``probe_verdict_kill``, ``probe_decerr``; the stale map and the first request from afar are not tested
   * - 48
     - The longest time between two steps of one packet at one port is up to 10 PROBE_TTL + 4 BACKOFF_LIMIT plus repeated waits, above the claim timeout first stated, so claims lapse without any queueing.
     - high
     - The interval counts every attempt kind, a fifth wait in a row counts as a busy failure, and the claim timeout is 12 PROBE_TTL + 8 BACKOFF_LIMIT + 512.
     - ``probe_backoff_cap``, ``probe_wait_limit`` and ``a_claim_outlasts``
   * - 49
     - The progress bound of the oldest packet assumes one flit per cycle on every hop and is above NI_TIMEOUT at the defaults.
     - high
     - It is stated as a liveness bound with its condition, and use case 1 relies on loads below the link capacity C_LINK. Listed in *Known issues*.
     - none; no test measures it
   * - 50
     - Rank is fixed when a packet switches, so a packet that keeps losing to packets of a better fixed order can wait without bound.
     - medium
     - Rank is the age at switching plus the busy failures, saturating at 15. The fixed order among packets at rank 15 is listed in *Known issues*.
     - ``probe_backoff_cap``
   * - 51
     - Successive packets of one switch context toward one destination share a claim, so a young packet can inherit an old rank.
     - medium
     - Not changed. Separating them needs an owner bit in every record, entry and probe for a priority that lasts one grant or one claim timeout, and the next packet's first renewal stores its own rank.
     - none
   * - 52
     - A claimant that already holds a VC of the port still holds back a second one, so younger packets see one VC fewer than the capacity rule states.
     - medium
     - A claim holds back a VC only while its claimant holds none of the port's VCs of that class.
     - ``probe_claim_kept`` and ``a_claim_hold``
   * - 53
     - A group of two or more live tiles cut off together still gets DECERR only from a search without a busy refusal.
     - medium
     - Every router keeps the fault record of every router and computes the set of tiles it reaches (row 70), and the launch step gives DECERR for a destination outside it.
     - ``reach_group_cut``, ``top_uc1_group_cut``
   * - 54
     - The probe model lets the younger packet retry only after the older one is done, so its claims check cannot fail.
     - medium
     - The younger packet retries at any step for its first attempts, and the model's limits are stated in *Protocol models*.
     - ``make model`` (scenarios 6 and 7)
   * - 55
     - Several statements of the changed protocol are unclear or inconsistent (an outcome list split by a paragraph, the limits of PROBE_TTL and BACKOFF_LIMIT, settings that differ while tiles are written one by one).
     - low
     - The text is corrected, and PROBE_TTL must be at least 8.
     - none
   * - 56
     - A single round robin over the probe unit's 74 stage 1 entries makes a probe arrival wait for its record's release, drain, drain step and probe step, each behind every other entry: 65 to 73 cycles in ``top_k_change_detours_short`` and 87 in a unit test, against the 64 that ``a_probe_taken`` allowed.
     - medium
     - Records with a probe arrival go first in stage 1, with a run limit of 8 steps while others wait, and a drained record takes its probe in the step that ends the drain. The waits S_A = 26, S_O = 665 and B_ARRIVAL = 62 cycles are stated in *Probe unit* and asserted (``a_arrival_step``, ``a_other_step``, ``a_probe_taken``).
     - ``model_pipe_arrival_first``, ``top_k_change_detours_short``, ``make model`` (``probe_pipe_order_*``, and ``probe_pipe_one_round_robin``, which restores the single round robin and must find its counterexample)
   * - 57
     - A drained record that takes a probe for its own tile binds its VC in the same step, and the allocator's registered discard of the draining VC then clears the binding, so the packet never reaches its target and the initiator answers SLVERR.
     - high
     - The discard of a draining VC ends when the drain is done, before any probe step.
     - ``model_pipe_arrival_first`` (a bind is checked against the previous cycle's discard), ``top_uc1_unreachable``
   * - 58
     - The probe unit's path from the record index through the record multiplexer, the decision and the table writes misses the mesh clock by 453 to 557 ps.
     - medium
     - A read stage registers the step's record, its head and its flags, with the bypass of rule 20, and the decision moves to stage 4. Entries are masked over the four stages.
     - ``make synth TOP=lnc_router_syn`` (the probe unit's worst path moved to stage 1), the probe unit tests and ``make model`` (``probe_pipe*``)
   * - 59
     - An answer held in the network for more than 8 slices (a stalled port, a switching head that keeps retrying) completes a later use of its tag whose epoch has come round, with another transaction's data.
     - high
     - Every memory build head carries the slice stamp of its request (*Packet lifetime* in *Architecture*). Routers poison expired heads as they are read from an input VC, the target sinks expired requests and the initiator takes no expired answer. A stay of 2^32 cycles in one buffer escapes the check and is listed in *Known issues*.
     - ``top_lifetime``, ``ni_expired_answer``, ``a_accept_fresh`` and ``a_accept_stamp``
   * - 60
     - A slave answers more than 8 slices after the request entered the network, and the target forwards the answer, which can complete a later use.
     - high
     - The target's slot table keeps each request's stamp, a scan marks expired slots within 64 cycles, and the slave's answer then frees the slot and is dropped.
     - ``ni_slave_past_lifetime``, ``a_slot_fresh``
   * - 61
     - A very late answer with the same epoch clears the abandoned mark of a younger use, whose own late answer can then complete a later use.
     - medium
     - An expired answer clears no abandoned epoch.
     - none; found by reasoning
   * - 62
     - In ``top_axis_dest_cut_long`` the drain never ends. The cut tile's own channels wait for credits that cannot come back (row 64), and the testbench expects the messages that the cut tile's source starts after the cut to arrive.
     - low
     - The unanswered-sync rule of row 64 ends the wait, and the testbench expects such messages dropped, by the DECERR rule of the sender, and fails if one leaves the tile.
     - ``top_axis_dest_cut_long`` (seed 1: drained at cycle 96,707, 12 messages to the cut tile dropped and counted, reachable channels waited at most 1,131 cycles against 7,936)
   * - 63
     - The notice of a later stream segment overtakes that of the message's first segment, and the message is counted twice in CNT_DECERR.
     - medium
     - Each data segment names its message in a slot of the return handle, which the router copies into its notice. The first notice naming a slot counts its message, and a slot is given again only once its old message has no segment out (``a_slot_free``).
     - ``axis_decerr_overtake``, ``axis_decerr``, ``axis_decerr_detour``
   * - 64
     - A stream channel whose credits cannot return while its segments arrive holds ``s_axis`` without a bound, because DECERR marks only the forward path.
     - high
     - A sync left unanswered for 16 NI_TIMEOUT + 2 B_DRAIN marks the channel as after a DECERR, so ``s_axis`` is held for at most 17 NI_TIMEOUT + 2 B_DRAIN + 64 cycles.
     - ``axis_lost_return``, ``axis_lost_credit``
   * - 65
     - The register block judged a counter's limit crossing from its next value, so the path to ``irq`` ran through the counter's adder and two compares and missed the mesh clock (-208 ps in the stream tile, -179 ps in the memory tile). Its read multiplexer was a chain of about 30 selects (-230 ps).
     - medium
     - The crossing is judged one cycle later from registers, so COUNTER_LIMIT and ``irq`` come one mesh cycle later, and the read data is an OR of the matched words.
     - ``regs_counters``, ``regs_stream``, ``regs_access``, ``top_error_counters``, ``make synth TOP=lnc_tile_axis_syn`` and ``lnc_tile_axi_syn``
   * - 66
     - The initiator's read release arbitrates among 64 tags and looks up the chosen one in one tile cycle.
     - medium
     - The next tag is chosen a cycle ahead into a register, and the burst in progress loads from the tag table as its predecessor's last beat issues.
     - the NI unit tests, ``top_ni_latency``, ``top_smoke``, ``make synth TOP=lnc_axi_ni_syn``
   * - 67
     - In stage 1 the late flit valid chooses the ring links of an input VC's insert, and the read and free pointers read through them.
     - medium
     - The new entry is always linked just before the write entry, and a flit written in the same cycle goes into the new entry's slot. Only the write pointer and the occupied bit wait for the valid.
     - the ``ibuf`` unit tests (an insert that meets a write in 15 of 50 runs), the ``bist`` unit tests, ``mesh_zero_load``, ``make formal`` (pool proofs)
   * - 68
     - An insert in the cycle of a rewind, on a VC with no unread flit, moves the read pointer past the held flits, so a rewound circuit loses them.
     - high
     - The read pointer follows the rewind.
     - none targeted; ``ibuf_circuit`` passes but is not shown to reach the case, listed in *Known issues*
   * - 69
     - A head wins its VC, and its link's own dead flag rises one cycle later, before the head leaves. Nothing crosses the link, yet the packet is lost and the initiator's timeout answers SLVERR.
     - medium
     - A head read from a normal VC toward a link on a VC-allocated route, and a flit of its VC read in the next cycle, stay in their input VC until the link takes them two cycles later. A head that the dead link refuses is rewound, its route cleared and its output VC given back, and it switches to a circuit.
     - ``router_circuit_late``, ``top_reroute_won_late``, ``top_reroute_won``, the kept-read rules of ``lnc_alloc_in_chk``
   * - 70
     - A group of two or more live tiles cut off together gets DECERR only from a search that met no busy refusal, so under load the initiator's timeout answers SLVERR first.
     - high
     - Every router keeps a record (router dead, four links dead) of every router, floods each record that gains a death to its live neighbors, and computes the set of tiles it reaches over live links. The launch step gives DECERR, and a probe arrival KILL(unreachable), for a destination outside a completed set.
     - ``reach_group_cut``, ``reach_random``, ``fmgr_flood``, ``top_uc1_group_cut``
   * - 71
     - A neighbor whose own link to the destination died first never learns the destination's later deaths, so it cannot give the cut-off verdict.
     - high
     - The records reach it over every other live path.
     - ``reach_stale_neighbor``, ``top_stale_neighbor``
   * - 72
     - The first request from a switch router that is not next to a cut-off tile has no DECERR bound under load.
     - medium
     - Every router holds the reach set, so the switch router decides at launch once its set is complete (T_REACH after the last death).
     - ``top_decerr_afar``, ``reach_random``
   * - 73
     - A fault record sent on a link that dies is lost.
     - medium
     - Other paths carry the record, and the far end reports the death itself after its heartbeat times out.
     - ``reach_random``, ``reach_group_cut``
   * - 74
     - A reach pass in progress holds too few tiles, so publishing it would give a false DECERR.
     - critical
     - Only a completed pass is published, and reset publishes every tile as reachable, so a stale set only claims more tiles.
     - the every-cycle safety check of the ``reach_*`` tests
   * - 75
     - The fault records sent at reset shift the link sequence that the circuit testbench's link monitor follows, so it reads flits outside a packet.
     - low
     - The monitor samples from the end of reset.
     - ``circuit_case_busy_ttl_unreachable``
   * - 76
     - Stage 1 of the probe unit encoded its pick through a chain over 74 entries, behind the link CRC and the arrival decode (layout estimate -204 ps).
     - medium
     - Each arbiter's pick is encoded by an OR per bit, and the arrival-first choice is made after them.
     - the ``probe_*`` unit tests, the ``probe_pipe`` models, ``make synth TOP=lnc_router_syn``
   * - 77
     - Stage 4 of the probe unit started with a choice by event kind, and the ``tile`` input reached its destination compares (-251 and -181 ps).
     - medium
     - Stage 3 registers the view of the step, and the router's coordinate is registered. A launch samples K, PROBE_TTL and DETOUR_LIMIT one cycle earlier.
     - ``probe_k_carried`` and the other probe unit tests, the circuit CI tests, ``make synth TOP=lnc_router_syn``
   * - 78
     - The allocator's late ``notice_sent`` reached the load enable of the notice head and, for a withdrawn notice, of the context's head.
     - low
     - The notice head loads whenever no notice is offered, and a withdrawn notice goes through ``CTX_DECERR``. The context's state flop is still reached (-202 ps, *Known issues*).
     - ``probe_notice_circuit``, ``probe_decerr``, ``circuit_notice_dead_port``, ``make synth TOP=lnc_router_syn``
   * - 79
     - The slot pool encoded its free grant with a loop behind the late read grant.
     - low
     - The waiting free and the read's free are encoded apart and chosen at the end.
     - the ``ibuf_*`` and ``bist_*`` unit tests
   * - 80
     - A kept single-flit packet is followed in the next cycle by a head of the same VC toward another port, and a recall of the first sends the second twice.
     - high
     - That head waits one cycle unless it goes to the same link.
     - ``router_circuit_late`` (fails with the wait removed)
   * - 81
     - A flit granted toward a link waits in the link's 4-entry transmit queue while the link replays, and the queue is cleared when the link detects its own death. The flit never left, but its VC has freed it.
     - medium
     - Not fixed. Listed in *Known issues*.
     - none; found by reading ``lnc_link_tx``
   * - 82
     - A kept head and the flit behind it return their credits two cycles late, and while the port is read every cycle the rest of the packet's credits stay late, so a single-VC stream whose credit loop needs the whole depth slows down.
     - low
     - Not changed. ``mesh_throughput`` gives 0.375 flits/node/cycle against 0.35, and the blocker of ``circuit_reroute`` starts 14 cycles ahead of its packet.
     - ``mesh_throughput``, ``circuit_reroute``
   * - 83
     - The NI's count crossing compares the synchronized source count with zero after a reset of the mesh side, while the tile side keeps its count, so DECERR and SLVERR events counted before a mesh reset are counted again after it.
     - medium
     - The crossing takes the source count as its base for the synchronizer's depth plus one cycle after that reset.
     - ``top_decerr_afar`` (round 1 checks CNT_DECERR after a mesh reset)
   * - 84
     - A switching packet set aside into a held run is bound, but its run is read only at a packet boundary of its VC's front. The front is in the middle of a long normal packet whose head has switched at the next router and waits for the hop that the bound run's circuit holds. Neither moves, so a recovery VC waits on a normal VC, against rule 2 of *Deadlock freedom*.
     - high
     - A held run is a read source of its own, with its own front flit, active state and route, and takes part in switch allocation beside the VCs, so it waits only on its own circuit's credits (*Switch contexts* in *Probe unit*, rule 5 of *Deadlock freedom*).
     - not built (*Known issues*); ``circuit_read_on`` (regression, failing)
   * - 85
     - ``release_held`` at COMPLETE freed the run's unread flits too, losing the packet, and flits read after hold dropped were never freed.
     - high
     - ``release_held`` frees only read flits and drops hold, and every later read of the run frees its flit.
     - not built (*Known issues*); ``router_circuit_hold``, ``router_circuit_rewind`` for the present single-packet hold
   * - 86
     - A context whose packet is longer than its VC frees its run on COMPLETE and ends before its tail has been set aside, so the rest of the packet reaches the front with no context. ``sink_packet`` likewise left the flits that arrive later.
     - high
     - A context ends only once its tail has been set aside or sunk and its run is empty, and ``sink_packet`` drops the packet's flits up to its tail as they reach the front.
     - not built (*Known issues*)
   * - 87
     - Held runs kept inside the VC's ring either block the frees of the packets read behind them, or, relinked out, make the ring's pointers show empty while the count does not, which the flag cross-check takes for a fault.
     - high
     - Runs are lists of their own with their own counts, and the VC's flags and their cross-check count the queue and both runs.
     - not built (*Known issues*); ``ibuf_*`` tests and the ``lnc_ibuf_chk`` flag cross-check for the present VCs
   * - 88
     - The bound on a packet behind a switching packet fails when the runs fill the VC: the packet behind cannot enter until a COMPLETE, or moves at the rate that the few free slots allow.
     - medium
     - A packet is set aside only while the VC keeps ``SET_ASIDE_ROOM`` (4) slots free, and otherwise stays at the front as before. The bound is the peek and the switching packet's arrival at the front.
     - not built (*Known issues*); ``circuit_read_on`` (regression, failing)
   * - 89
     - A probe arrival on one tag waits behind the ABORT step or drain of the other tag's record, which the other arbiter served at up to S_O, and the pipeline figures still gave the old entry counts.
     - medium
     - The record of the other tag is served by the arrival arbiter while its sibling holds an arrival. B_ARRIVAL counts three steps and the table gives the new counts.
     - ``probe_tag_reuse``, ``probe_tag_kill_behind_tail`` and ``model_pipe_arrival_first`` with ``a_probe_taken``; ``probe_s1_k1`` of ``make model``
   * - 90
     - With the larger tables S_O exceeds the slack of the claim timeout over the port interval I, so a claim can lapse between two steps of its claimant.
     - medium
     - C includes S_O, and ``a_claim_outlasts`` checks it.
     - ``probe_claim_kept``, ``probe_backoff_cap`` and ``a_claim_outlasts`` of ``lnc_probe_claim_chk``
   * - 91
     - C_LINK took 25 cycles of hold where the data of a circuit holds a hop's VC for about 29 with the credit return.
     - medium
     - C_LINK = NUM_RVC min(1 / T_VC, 2 / T_TAG), about 0.10 circuits per cycle at the defaults.
     - ``dv/top/uc1_capacity.py`` and ``top_uc1_group_cut`` (prints the use of C_LINK)
   * - 92
     - The link word table had no bit for the circuit tag.
     - low
     - ``circ.tag`` is bit 24 and LINK_W is 46 + FLIT_W + 16.
     - ``link_*`` tests, ``probe_tag_reuse``
   * - 93
     - Text from before the change (table sizes, the context index, the freeing of an output entry, one context per VC, a rewind that clears the VC's active state) contradicted the new rules.
     - low
     - Rewritten in *Probe unit* and *Architecture*.
     - reading of *Probe unit* and *Architecture*
   * - 94
     - A context waiting for its router's own circuits woke on the free of an output entry, which now comes only with COMPLETE, although the VC is free behind the tail.
     - low
     - It wakes when a recovery output VC becomes free for a new circuit.
     - ``probe_wait``, ``probe_wait_limit``
   * - 95
     - The specification had no figures for the probe's forward step, the ACK's step and the launch.
     - low
     - *Circuit timing* in *Probe unit* gives them (launch 11 cycles at the ports, probe forward 6 and ACK back 3 cycles a hop), from the capacity estimate. The pass-through of ACK and COMPLETE and the shorter launch are not built (*Known issues*).
     - ``circuit_probe_timing`` (regression, failing)
   * - 96
     - A probe arrives on one tag while the record of the other tag still discards after a KILL that is not cut, and the ABORT that ends the discard comes behind the probe on the same link (probe model, scenario 8 at K = 1).
     - medium
     - The arrival waits beside the VC, which the discard never empties of it because probes are not written to the slot pool, and the link goes on delivering messages. B_ARRIVAL does not count the wait for that ABORT.
     - ``dv/tests/cases/model_probe_waits_for_discard.txt``, not yet run as a circuit test (*Known issues*)
   * - 97
     - The drain of the other tag's record ends only with its own step, which can come after the next circuit's first flits have entered the VC, so the drain would discard them.
     - high
     - The step that takes a probe ends the drain of the other tag of its VC, because the upstream router sent the probe only once every credit of the VC was back.
     - ``probe_tag_reuse``, ``probe_tag_kill_behind_tail`` and the discard assertions of ``lnc_probe_chk``
   * - 98
     - A tile reset cuts a packet that the NI's mesh side is injecting. The abort follows the live tile-down level and is lost when no credit of the bound VC returns before the tile side is up again, so the source's next head is injected into the open packet (hang).
     - high
     - The abort is kept in a flop until the poisoned tail is granted, and the source's flits wait meanwhile. The ejection side already drops the rest of a packet from the first cycle the tile side is down.
     - ``ni_cut_write``, ``ni_cut_response``, ``ni_cut_response_w64``, ``top_tile_reset_inject_2x2``, ``top_tile_reset_idle_2x2``, ``a_abort_open`` and ``a_abort_first`` in ``lnc_axi_ni_mesh_chk``
   * - 99
     - A flit waiting in the write packetizer's output register while the packetizer is idle or discarding survives a mesh reset and enters the write crossing as a body flit, which the mesh side never takes from an idle source, so the write path blocks for good (hang).
     - high
     - The output register is emptied in every cycle the mesh side is down. The response packetizer already emptied its own, and the read packetizer has none.
     - ``ni_stale_write_flit``, ``ni_stale_write_discard``, ``ni_stale_write_flit_w64``, ``top_mesh_reset_w_pending_2x2``, ``a_wrq_mesh_down`` and ``a_rsp_mesh_down`` in ``lnc_axi_ni_chk``
   * - 100
     - After a mesh reset the target issues a request that arrived after the reset while its slave still holds one issued before it, so a later same-AWID write can be performed first and the older data is left in memory (silent wrong answer).
     - high
     - The target issues nothing while a request issued before the mesh reset is open on ``m_axi``.
     - ``ni_mesh_reset_order``, ``top_mesh_reset_held_2x2``
   * - 101
     - Requests still in the initiator's address queues or staging registers at a mesh reset carry no generation, so they are sent after the reset, performed and answered OKAY.
     - high
     - The initiator counts the requests queued at the reset. Each ends without entering the network, with SLVERR (DECERR for an address outside the mesh), and the W beats of such a write are taken and dropped.
     - ``ni_mesh_reset_queue``, ``top_mesh_reset_queued_2x2``, ``top_mesh_reset_w_pending_2x2``
   * - 102
     - A stream segment whose tail arrives in the cycle its number is skipped is kept in its place, which from then on stands for the segment CHANNEL_SEGMENTS later, so it is delivered inside another message without a mark (wrong data).
     - high
     - A segment whose number is skipped in the cycle of its tail is dropped and counted in STREAM_DROPPED.
     - ``axis_late_segment``, ``top_axis_late_segment_2x2``, ``a_place_seq`` in ``lnc_axis_ni_recv_chk``
   * - 103
     - When the segments between two messages are skipped, a later segment of the next message is delivered as the continuation of the open message, which is never ended with the added beat (two messages merged).
     - high
     - The receiver keeps the message slot of each place and of the open message, and a segment of another slot ends the open message with the added beat first.
     - ``axis_lost_boundary``, ``top_axis_boundary_loss_2x2``, ``a_continue_slot``
   * - 104
     - A DECERR notice for a segment sent before a stream channel moved to another TDEST marks the new generation, so messages to the reachable tile are cut or lost.
     - high
     - Notices carry the channel's generation in the stamp bits of the head, and a notice of an older generation marks nothing. Message slots keep their generation for the count of notices.
     - ``axis_dest_move``, ``axis_dest_move_w64``, ``top_axis_stale_notice_2x2``
   * - 105
     - Later segments of a channel's fourth message of several segments named slot 7 instead of 3, because the slot was taken one bit wider, so their notices were never counted.
     - medium
     - The slot is taken at the slot index width.
     - ``a_segment_slot`` in ``lnc_axis_ni_send_chk`` (every stream unit test with four or more messages of several segments on a channel)
   * - 106
     - A write that lowers HEARTBEAT_TIMEOUT applies the new value to the silence counted under the old one, while the idle neighbor still spaces its heartbeats for the old value, so healthy idle links die.
     - high
     - A lowering restarts the silence count. The rules for the value on one tile and between neighbors are stated with LINK_CFG in *Interface*.
     - ``link_heartbeat_lower``, ``top_link_cfg_lower_2x2``, ``top_link_cfg_random_2x2``, ``top_link_cfg_lower``, ``top_link_cfg_random``, ``a_silence_count`` in ``lnc_link_chk``
   * - 107
     - The claim checker compared a held claim's timer with the timeout of the current budgets, so a legal ROUTE_CFG write that lowers PROBE_TTL or BACKOFF_LIMIT fired it.
     - low
     - The checker compares each timer with the timeout it was loaded with. A held claim keeps its time, as *Probe unit* states.
     - ``probe_claim_cfg``, ``top_route_cfg_churn_2x2``, ``top_route_cfg_churn``
   * - 108
     - The target's busy vector reached its mesh-side synchronizer through the decode of the exclusive tables, so a glitch in the edge that moves a reservation could show a slot free and give its ID to another request.
     - medium
     - The busy vector and the tag unusable vector are registered in their own domain before their synchronizers.
     - ``ni_exclusive_busy`` with ``a_sync_in_registered`` in ``lnc_axi_ni_sync_chk``, a structural check, because a zero-delay simulation shows no glitch
   * - 109
     - Gray pointers launched by the mesh clock were bounded by the tile period, and the default constraints cut the clocks as asynchronous groups, so a layout whose pointer bits differ by more than a mesh period passed. The layout check judged setup only at WC and hold only at BC.
     - medium
     - Every SDC bounds the crossings in both directions by the shorter period, and the check judges setup and hold at both corners.
     - ``make pnr``
   * - 110
     - Every stream receiving channel entered the discard that follows a tile reset while the tile side was still coming up after a mesh reset or power-up, so a first message that lost its first segment was dropped to its end and counted in STREAM_DROPPED instead of being delivered with TUSER.
     - medium
     - Only a channel that has heard a sender since the mesh reset discards after a tile reset.
     - ``axis_lost_first``, ``top_axis_late_segment_2x2`` (seeds 5 and 6), ``a_discard_key`` in ``lnc_axis_ni_recv_chk``
   * - 111
     - A write command that waited in the initiator's write command FIFO for its W beats across four or eight mesh resets was taken as current again, because commands carried a 2-bit count of mesh resets. The write was issued at its target after its B had returned SLVERR at ``s_axi``.
     - high
     - At the edge where the mesh side goes down, the initiator counts the commands in each command FIFO, as it does for the address FIFOs and stages, and the packetizers drop the head while that count is not zero.
     - ``ni_mesh_resets_before_w``, ``ni_mesh_resets_before_w_w64``, ``top_mesh_resets_before_w_2x2``, ``top_mesh_resets_before_w``
