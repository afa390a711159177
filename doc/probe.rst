Probe unit
==========

``lnc_probe`` sets up and tears down the circuits of one router. It launches the probe of every packet that switches to circuit mode here, keeps the circuit record of every input recovery VC, owns the recovery VCs of every output, and turns the circuit messages into record updates, following the rules of *Protocol models*, probes, messages, binds and switch controls. It sits beside the normal-VC datapath and adds no cycle to a normal hop. Every control it drives into the datapath comes from a register (the binds of switch contexts and of records meet in one OR), and the message and probe queues present flop outputs through a small read multiplexer.

The scheme follows "Hybrid fault-tolerant routing algorithm based on pipelined circuit switching" (sections 3.1.1 and 3.1.2), with the rules that the protocol models settled.

=========================  ===================================================================
File                       Contents
=========================  ===================================================================
lnc_probe.sv               tables, table writes, sub-unit wiring, outputs
lnc_probe_flags.sv         message flags of every record and output VC entry
lnc_probe_track.sv         datapath monitors, drain and ABORT timers, record binds, discards
lnc_probe_pick.sv          event requests, entry masks and arbiters of stage 1
lnc_probe_locate.sv        record, destination and reroute cache lookup of stage 2
lnc_probe_read.sv          table read, bypass and view of stage 3
lnc_probe_decide.sv        decision of one pipeline step (combinational)
lnc_probe_view.sv          candidate VCs and claims of the step's packet (combinational)
lnc_probe_search.sv        candidate order and choice of one search step (combinational)
lnc_probe_switch.sv        the switch contexts of one input port, peek and notice sharing
lnc_probe_context.sv       the switch context of one normal VC
lnc_probe_fifo.sv          flop queue with two ordered writes per cycle
lnc_probe_tx.sv            message queue and probe queue of every mesh port
lnc_probe_claim.sv         claims, claim timers and the backoff LFSR
lnc_probe_events.sv        launch, NACK, KILL, notice and drop events
lnc_route_cache.sv         16-entry reroute cache
lnc_probe_pkg.sv           record, output VC, claim and decision types, timing constants
lnc_probe_chk.sv           unit checker, bound by ``lnc_probe_bind.sv``
lnc_probe_switch_chk.sv    switch port checker, bound by ``lnc_probe_bind.sv``
lnc_probe_context_chk.sv   switch context checker, bound by ``lnc_probe_context_bind.sv``
lnc_probe_tx_chk.sv        queue checker, bound by ``lnc_probe_tx_bind.sv``
lnc_probe_claim_chk.sv     claim and backoff checker, bound by ``lnc_probe_claim_bind.sv``
lnc_probe_flags_chk.sv     message flag checker, bound by ``lnc_probe_flags_bind.sv``
lnc_probe_track_chk.sv     monitor checker, bound by ``lnc_probe_track_bind.sv``
=========================  ===================================================================

``rtl/router/probe.f`` lists the design files in compile order. For simulation, add the seven checkers and their six bind files (``lnc_probe_bind.sv`` binds two) after it, as ``dv/probe/tb_lnc_probe.f`` does.

Tables
------

All tables are flops. Every recovery VC of a link direction, and every local recovery VC, carries two circuit tags (``CIRCUIT_TAGS``), so the data of one circuit and the control state of one more can share it. A circuit on a hop is named by its VC and tag, and each tag has an input record at the downstream end and an output VC entry at the upstream end. With the defaults there are 68 records, 60 output VC entries and 10 claims.

Circuit records
~~~~~~~~~~~~~~~

A record exists for every tag of every recovery VC of every mesh input (48) and for every switch context (20). The index of an input record is ``(mesh_index * 2 * NUM_RVC + class * NUM_RVC + i) * 2 + tag``, so bit 0 is the tag. Switch records follow at 48 onward, ``2 * NUM_VC`` per port in the order of the port's normal VCs. The switch record count is the single parameter ``NSW`` of ``lnc_probe``, which the sub-units and the checker take from it. The record index is ``REC_W`` (7) bits wide, which holds the 78 records of the largest VC counts, and elaboration stops with an error if a build needs more.

==============  ==================================================================================
Field           Meaning
==============  ==================================================================================
valid           the record belongs to a circuit
drain           the circuit ended before its tail was read, and its VC is discarded until empty
owner           class, switch router, switch context and destination of the packet
launch_seq      launch sequence number carried by the probe
k               K carried by the probe
age             age of the packet when it switched, for claims
out_valid, out  output VC entry that the record holds
tried           mesh ports tried in this search
budget          own detour budget
u               uncommitted hops behind the front (modulo 8 in hold mode)
ttl             remaining TTL of the attempt
busy, causes    busy flag and accumulated refusal causes
hold            hold mode
committed       the output hop is committed and the input VC is bound to it
cpl             COMPLETE has passed
killed          KILL has passed, and the VC is discarded until ABORT or until its tail is read
indead          the input link is dead
out_dead        the output link died after COMPLETE
==============  ==================================================================================

Two monitors sit beside every input record. ``got`` is set once the VC shows a front flit, and ``tail_out`` once a tail is read from it, a drop read included. They follow the VC only while the record is valid and until ``tail_out`` is set, because the VC may then carry the circuit of the other tag. Both are cleared when a probe creates the record.

Output VC state
~~~~~~~~~~~~~~~

An entry exists for every tag of every recovery VC of every output, the local output included. The index of an entry is ``(port * 2 * NUM_RVC + class * NUM_RVC + i) * 2 + tag``, and ``OVC_W`` (6) bits hold the 60 entries of the defaults and of the largest VC counts.

==========  =========================================================================
Field       Meaning
==========  =========================================================================
valid       the VC and tag belong to a circuit
owner       packet, as in the record
launch_seq  launch sequence number
src         index of the record that holds the VC
com         the hop is committed
cpl         COMPLETE was received
abort_due   KILL was received, and ABORT follows after ``ABORT_DELAY`` cycles
==========  =========================================================================

Two monitors sit beside every entry. ``flit_sent`` is set by a switch grant of the VC and ``tail_sent`` by the grant of its tail. Like the record monitors they follow the VC only while the entry is valid and until ``tail_sent`` is set.

A valid entry whose tail has not been granted is the data owner of its VC, and a VC has at most one. A search finds a VC free for a new circuit when no entry of it is the data owner, at least one tag has no valid entry and ``credit_full`` shows every credit back. The new circuit takes the lowest free tag, and its probe carries that tag. The claim rules count free VCs the same way, and every valid entry of either tag counts as a holder of the port for the busy, loop and claim rules. A VC whose two tags are both valid is refused busy.

==================  ====================================================================
Table entry         Freed
==================  ====================================================================
input record        its tail was read and COMPLETE has passed, it sends NACK, or the
                    ABORT after its KILL arrives
output entry        its tail was granted and COMPLETE was received, at once on NACK,
                    after its ABORT is queued on KILL, or when its link dies
==================  ====================================================================

An entry whose tail was granted keeps only control state until COMPLETE, and it still routes KILL and COMPLETE of its circuit. The data of the next circuit can then use the VC under the other tag. A record that is still open when its output entry is freed drops its pointer, so every pointer names an entry that the record owns.

An input record that is freed before its tail was read drains for at least ``DRAIN_CYCLES`` (3) cycles, with ``discard`` set, until its VC shows no front flit, and only then takes the next probe. A record freed after its tail was read does not drain, and a killed record discards its VC only until its tail is read, because the VC may already hold the flits of the other tag's circuit. A probe arrival on one tag waits while the record of the other tag discards or drains. The step that takes the probe ends the drain of the other tag, because the upstream router sent the probe only once every credit of the VC was back, so every flit that follows belongs to the new circuit.

Packet identity
~~~~~~~~~~~~~~~

Every probe carries the launch identity of its attempt: the coordinates of the switch router, the index of the switch context that launched it, and the launch sequence number of that context. The switch context index is given in `Switch contexts`_, in the order of the switch records. A context advances its sequence number at every launch of a new attempt, both for a new packet and for every retry, and keeps it through a wait (see *Waiting for the router's own circuits*). The sequence number is never reset for a new packet.

Two probes belong to one packet when class, switch router, switch context and destination agree, and to one attempt when the sequence number agrees as well. A context holds one packet at a time, so no two packets in flight share a launch identity, whatever their msg, source and return handle. Two segments of one stream channel on separate VCs are two packets, for example.

A hop held by the same attempt is a loop while it is not completed. A hop of another attempt of the same packet, or of any other packet, is busy. A completed hop is busy as well, because a probe never meets a completed hop of its own attempt.

The sequence number is 11 bits wide and wraps after 2,048 launches of one context. A fragment of an earlier attempt would be taken for a loop only if it still held an uncompleted hop when the sequence number came round again, and no fragment lives that long:

* A context advances its sequence number only after its previous attempt has ended and a backoff or cooldown of at least one cycle has passed, and its entry is masked for four cycles while its step is in the pipeline. A wrap therefore takes more than 8,000 cycles.
* A fragment of a killed attempt is freed hop by hop by the ABORT that every hop sends ``ABORT_DELAY`` cycles after the KILL passed it, so it is gone a few cycles after the KILL reaches the switch router.
* A fragment cut off from its switch router by a dead link lasts until its front completes or fails, which takes at most the attempt time of 6 PROBE_TTL cycles (1,530 cycles at the largest TTL), and is then freed by ABORT.

Circuit tags
~~~~~~~~~~~~

A hop is one recovery VC of one class on one link direction, or a local recovery VC at the destination. The data of a circuit holds a hop only from the probe's arrival until the packet's tail has left the hop, as a wormhole packet holds a normal VC. The control state of the hop, which routes ACK, NACK, KILL, COMPLETE and ABORT, stays until the circuit's last message has passed it. Every hop VC therefore has two circuit tags (``CIRCUIT_TAGS``), so that the VC can carry the data of the next circuit while the messages of the previous one are still on their way. A circuit on a hop is named by its VC and tag.

The upstream router chooses the tag when a search takes the VC, and the probe carries it in ``tag`` of its head. The accepting router keeps it in the record, and every message that either end sends for that hop carries the VC and the tag in ``circ_msg_t``. ACK, NACK, KILL and COMPLETE go upstream, and ABORT goes downstream. A message acts only on the record or entry of its own VC and tag, and never on the other circuit of the same VC.

The rules for taking a VC and tag, for freeing records and entries, and for discard and drain per circuit are given with the tables above. With both tags of a VC in use the VC is busy, and a probe is refused as for any busy VC, so no probe waits for the control state of a hop. Because the upstream end takes a VC only after the previous circuit's tail was granted and every credit has come back, the downstream VC is empty when the next probe arrives, and a record sees in its VC only the flits of its own circuit until its tail has been read. A drop read of the tail counts as its read, so a killed record stops discarding once it has dropped its own tail.

The following cases show the rules at work.

* A freed VC is taken by a new circuit while the old circuit's COMPLETE is still coming back. The new probe carries the other tag, so the COMPLETE reaches only the old entry, which is freed once it has passed COMPLETE back.
* The old circuit is killed after its tail left the hop. KILL goes back through the old entry, which queues ABORT for the old tag. The downstream record of the old circuit has its tail read and discards nothing, so the new circuit's flits in the same VC are untouched, and the ABORT frees only the old record.
* A link dies behind the tail, before COMPLETE. The entry on the dead link sends KILL(dead) back, marked cut because flits were granted onto it, and the switch router drops its copies. The packet may still reach its destination over the hops ahead, because their records keep it until its tail has been read, so it is delivered at most once.
* A link dies ahead of the tail. The records on the dead link's far side keep the data until the datapath's synthesized poisoned tail has been read, and the switch router's copies are dropped on the cut KILL.

Probe head
~~~~~~~~~~

A probe is a single flit, and its bits 63:0 are ``lnc_pkg::probe_head_t``. The fields that the route unit reads from every head (``ptype``, ``la_port``, ``age``, ``mclass`` and ``dst``) sit where ``head_t`` has them. A probe carries no msg, return handle, source or QoS bit, and its launch identity, circuit tag and K take their bits.

=====  ==============  =========================================================
Bits   Field           Meaning
=====  ==============  =========================================================
63:56  ttl             remaining TTL of the attempt
55:52  detour          remaining detour budget
51:49  uncommitted     u, uncommitted hops behind the front
48     hold            hold mode
47:45  k               K applied by the switch router
44     busy            the attempt met a busy refusal
43:38  switch_context  switch context index at the switch router
37:27  launch_seq      launch sequence number of that context
26:25  ptype           ``PKT_PROBE``
24:22  la_port         ``PORT_LOCAL``
21:18  age             age of the packet when it switched
17     tag             circuit tag of the hop the probe crosses
16     mclass          message class
15:8   switch_tile     switch router, y in 15:12 and x in 11:8
7:0    dst             destination tile, y in 7:4 and x in 3:0
=====  ==============  =========================================================

Pipeline
--------

Messages do not enter a queue in front of the pipeline. Each arrival sets a flag of the entry it names, in the cycle it arrives, and raises the entry's request in that same cycle, so stage 1 can pick it before the flag is set:

Every message and probe names the VC and tag of its hop and sets the flag of that record or entry only, so the bounds below hold per tag.

===============  ==========================================  ======================================
Arrival          Flag                                        Bound
===============  ==========================================  ======================================
PROBE flit       ``arrival_valid`` and head of the record    one, because the sender holds the hop
ABORT            ``abort_flag`` of the record                one per circuit on the hop
ACK(d)           ``ack_count`` and the next d of the entry   K + 1 per hop, d falls by one each time
COMPLETE, NACK,  ``term_valid`` and the message of the       one, the last message of the hop
KILL             entry
===============  ==========================================  ======================================

Up to four messages and four probes are flagged per cycle, and none is lost. The checker asserts every bound.

Every record, switch context and output entry then raises at most one event request, chosen by a fixed order within the entry, and one event per cycle runs through four stages.

=====  ======  =================================================================================
Stage  Name    Work
=====  ======  =================================================================================
1      pick    choice of one request, records with a probe arrival first, registered
2      locate  record of the event, destination, reroute cache lookup, registered
3      read    the record, its view and message flags of the step, registered
4      decide  decide, write at the end of the cycle
=====  ======  =================================================================================

Stage 4 decides on the entries that stage 3 registered and reads the output VC table, the claims and the datapath monitors directly. The view is the record as the event sees it: a new record from the probe head for PROBE, a new record from the context head and the configuration for LAUNCH, the record with the NACK's TTL and causes for a NACK, and the record itself otherwise. Stage 3 registers it, and stage 4 only marks the hop refused as dead for an output death under an uncommitted hop, because that depends on the output VC table as stage 4 finds it. A launch therefore takes K, PROBE_TTL and DETOUR_LIMIT as they are in the cycle of its stage 3. When stage 3 reads the record that stage 4 writes in the same cycle, it takes the written value instead, which is the bypass of rule 20, so every step sees the writes of every earlier step. The entry of each step is masked from stage 1 while the step is in stages 2 to 4 and for one cycle after it, until a switch context has seen its outcome. Stage 4 waits while any message queue has room for fewer than two messages. The whole pipeline then holds, nothing is written, and the step repeats on its registered entries.

============  ========================================================================
Entry         Events, first one first
============  ========================================================================
record        ABORT, input link dead, drain done (no probe waiting), release, PROBE
switch        launch
output entry  ACK, COMPLETE or NACK or KILL, output link dead, ABORT due, release
============  ========================================================================

A record whose drain is done and that holds a probe arrival takes the probe in the step that ends the drain. The discard of a draining VC ends as soon as the drain is done, without waiting for that step, because at the destination the step binds the VC at once and the allocator registers the discard. A flit that shows up in the VC before the step turns the discard on again.

Order of steps
~~~~~~~~~~~~~~

Stage 1 has two round-robin arbiters. One serves the input records of every VC that holds a probe arrival on either tag, the arrival of the current cycle included, whatever event they raise. The other serves every other request. Records with an arrival go first, but after ``ARRIVAL_RUN`` (8) of their steps in a row while other requests wait, the next step goes to the other arbiter.

With N_IN input records (48), N entries (128) and P stages (4), the waits below hold by construction. They count the cycles in which stage 3 does not wait for queue room.

===================================  ===================================================  ========
Wait                                 Bound in cycles                                      Defaults
===================================  ===================================================  ========
S_A, a record with an arrival,       (N_IN - 1) + floor((N_IN - 1) / ARRIVAL_RUN) + 1     53
from its request to its pick
S_O, any other request, from its     (N - 1) + N ARRIVAL_RUN                              1,151
request to its pick
B_ARRIVAL, a probe arrival, from     2 S_A + DRAIN_CYCLES + 2 P - 1                       116
the cycle after it to its step
===================================  ===================================================  ========

Each other record with an arrival is picked at most once before a waiting one, because the arbiter's pointer must pass the waiting record to return. The other arbiter gets at most one step at the start and one after every ``ARRIVAL_RUN`` arrival steps, which gives S_A. A request of the other arbiter sees each of the other N - 1 entries picked once at most, and each of those steps and its own follows at most ``ARRIVAL_RUN`` arrival steps, which gives S_O.

Step                                        Cycles      From and to
==========================================  ==========  ==================================================================
launch (PROBE_LAUNCH_MAX)                   11          switching head entering the switch router (on a link, or on
                                                        ``inject`` at the source) to the first probe on a link
probe forward, per hop (PROBE_FORWARD_HOP)  6           probe on one link to the same probe on the next link
ACK back, per hop (ACK_HOP)                 3           ACK or COMPLETE on one link to the one it causes on the next link
                                                        upstream
==========================================  ==========  ==================================================================

A probe takes the four pipeline stages of its arrival step, the output register and the link, so its forward step cannot be shortened further without a bypass of the pipeline. ACK(d) with d above zero and COMPLETE change nothing at a hop but its u, commit and cache fill, so they are passed upstream from the message flags without waiting for their step, and the step that updates the record follows. The capacity estimate of *Performance* chose these figures. Its launch of 6 cycles runs from the front of the VC, and the head takes 5 cycles from the link to the front.
=======
A probe arrives only after the upstream router has freed the hop's entry of its tag, so the record's previous circuit on that tag has by then passed its tail and COMPLETE, sent NACK, or been killed. The record of the other tag may still discard or drain. The arrival therefore needs the step that frees its own record (release, ABORT or input link dead), when it is still held, the step that frees the other record, when it still discards, and the probe step. The two freeing steps are requests of the arrival arbiter from the same cycle, so both are picked within S_A. Between them and the probe step lie the P - 1 cycles from pick to decision, the drain of ``DRAIN_CYCLES`` cycles and one cycle for the drain timer to show zero. The probe step then takes P - 1 cycles more, which gives B_ARRIVAL. B_ARRIVAL does not count the cycles in which a record of the VC waits for the ABORT of its killed circuit, the VC still shows flits after a drain, or the input link is dead, because none of these depends on the pipeline. The checker asserts the three bounds (``a_arrival_step``, ``a_other_step`` and ``a_probe_taken``), and the pipeline model checks them at small sizes (*Protocol models*).

Circuit timing
~~~~~~~~~~~~~~

At zero load a circuit moves at the following rates. Each figure is counted at the link ports, so it holds whatever the pipeline does inside, and ``circuit_probe_timing`` measures each one for K from 0 to 4.

==========================================  ==========  ===========================================================
Message handling
----------------

A probe that enters hop m computes u + 1. Outside hold mode, when that exceeds the K that the probe carries, the record sends ACK(K) back and keeps u = K. At the destination router the local recovery VC of the class is the only candidate and costs no TTL, and COMPLETE goes back behind that ACK. Elsewhere the record searches.

=============  ===================================================================================
Event          Action
=============  ===================================================================================
ACK(0)         commit the output hop, bind the input VC to it (switch: bind the head with hold)
ACK(d), d > 0  u falls by one, ACK(d - 1) goes back unless the input link is dead
COMPLETE       commit, fill the reroute cache, bind if not yet bound, pass COMPLETE back
NACK           free the output entry, take the TTL and busy flag of the NACK, search again
KILL           ABORT due on the output, pass KILL back and mark the record killed
ABORT          free a killed record, or pass ABORT on from a completed record and free it
=============  ===================================================================================

A search takes the first candidate with a free recovery VC. When none is left, a record with the input link dead frees itself, a record with no TTL sends KILL(TTL), a record with u of at least one (or in hold mode) sends NACK and frees itself, and any other record sends KILL(stuck).

A probe whose destination is a neighbor of the accepting router and is cut off there (see `Verdicts`_) is not searched. The record sends KILL(unreachable) back, behind the ACK of the step if there is one, and stays killed until the ABORT arrives.

The fields of ``circ_msg_t`` are used as follows.

========  =====================================  ==============================================
Message   ``info``                               ``cause`` and ``cut``
========  =====================================  ==============================================
ACK       d                                      zero
NACK      TTL left                               busy, budget and dead, with {cut, cause.ttl}
                                                 the low two bits of u - 1
KILL      kind (stuck 0, TTL 1, dead 2,          busy, budget, dead, ttl for kind TTL, and cut
          unreachable 3)
COMPLETE  zero                                   zero
ABORT     zero                                   zero
========  =====================================  ==============================================

A NACK is sent only with a TTL of at least one, so the TTL cause bit is free in it. Outside hold mode u - 1 is at most three, so the check that the u carried by a NACK equals the receiver's u is exact. In hold mode u counts modulo 8 and the check compares the low two bits.

The switch router writes its own K (``cfg.k_distance``) into every probe it launches, and every hop keeps that K in its record, so the ACKs, u and the commit distance of a circuit follow the K of its switch router whatever the K of the tiles it crosses. A write of K applies to the launches after it, and circuits already being set up keep the K of their launch. Every retry takes the K of its own launch, which matters only for a first attempt, because a probe in hold mode commits nothing before COMPLETE.

Candidates
~~~~~~~~~~

The candidates of a search are the live mesh ports that the record has not tried, without the port its probe came in on. At the switch router no port is left out, so a packet can turn back the way it came. Productive ports come first, then non-productive ports while the own detour budget is above zero. Within each group the port that the reroute cache names for the destination comes first, then ports that do not turn back against a productive direction, then X before Y, then N, E, S, W. A port is refused as dead (link or neighbor router dead), dead end (see below, counted as dead), budget, loop (an uncompleted hop of the same attempt is held there, counted as dead) or busy (no VC that the claim rules let the probe take). A free VC needs every credit back. A busy refusal marks the port tried, sets the busy flag and claims the port (see `Claims`_) unless every holder is the same packet or an older packet holds the claim.

A port is a dead end when the neighbor behind it is not the destination and the fault map shows every link of that neighbor dead except the one back to this router. The neighbor's own candidates leave out the port the probe came in on, so no path to the destination passes it, and whether its recovery VCs are free does not matter. A dead end sets no busy flag and no claim. The neighbor links that this test reads come from the neighbor's fault-state messages, which only add deaths, so a dead end is never reported for a neighbor that has a live way on. A launch that takes a VC claims no port whose recovery VCs only this router's own circuits hold, because such a claim would outrank the router's next launch, which waits for those circuits instead. A probe costs one unit of TTL and a non-productive hop one unit of the budget it carries.

Claims
~~~~~~

There is one claim per output port and class, holding the claimant's packet (class, switch router, switch context and destination) and its rank age. A claim belongs to the packet and not to one attempt, so it serves every retry of the claimant. The order of packets is strict: rank age, then switch router, then switch context, then destination. The rank age is the age the packet had when it switched plus the number of its attempts that ended with a busy refusal, saturating at 15, so a packet that keeps being refused rises above newer packets of the same age. Notice circuits take a rank age of 15. Every probe carries the rank age of its attempt in its ``age`` field.

==============================  ===============================================================
Step of a packet at the port    Effect on the claim of the port and class
==============================  ===============================================================
refused busy, no claim there    claim set with the packet and its rank age, timer loaded with C
refused busy, own claim         rank age and timer reloaded
refused busy, lower claimant    claim replaced, timer loaded
refused busy, higher claimant   no change
takes a VC there, own claim     rank age and timer reloaded, the claim stays
takes a VC there, other claim   no change
COMPLETE passes the router      every claim of the packet at this router cleared
timer reaches zero              claim cleared
==============================  ===============================================================

A claim holds back one VC for its claimant while the claimant holds none of the port's VCs of that class. A packet of lower rank than the claimant then takes a free VC only while at least two are free, so one stays free. Once the claimant holds a VC there, the others are open to every packet. The claimant and packets of higher rank take any free VC. At the destination the local recovery VCs of the class follow the same rules. A grant never clears a claim, because the attempt that took the VC can still fail and backtrack, and the claimant's next attempt must find the VC again.

The claim names the packet by its context and destination, so the next packet of the same context to the same destination takes over a claim that its predecessor left. It gains no rank by that, because its first renewal stores its own rank age, and the claim lapses after C otherwise.

Switch contexts
---------------

Every normal VC of every input port has two switch contexts (``CONTEXTS_PER_VC``), so with the defaults a port has eight (four per class) and the router 40. The switch context index of context s of the normal VC i of class c at port p is ``((p * 2 + c) * NUM_VC + i) * 2 + s``. The packets that switch at one port set up their circuits in parallel, up to two per VC, and a class 1 head never waits for a class 0 context. When a VC has ``switch_front`` set, its free context peeks that head, keeps it, and launches the probe. With both contexts of the VC busy the head waits at the front. The contexts of a port share the peek port in round-robin order, and a peek takes a few cycles, so a context waits for the peek at most that long for every other context of the port.

A switching packet does not keep its VC while the VC has room. Once its context has the head, the packet is set aside into the context's held run, provided that the queue and both runs of the VC then leave at least ``SET_ASIDE_ROOM`` (4) slots of the VC's advertised depth free, which covers the credit round trip of the packets behind. Each flit of the packet, as it reaches the front of the VC, is moved from the VC's queue into the run without a RAM read, until its tail. Its slots stay occupied and counted in the VC's occupancy, so no credit returns for them. Once the tail has been set aside, the front of the VC goes on to the packet behind, which is read to its own port or taken by the other context. Without that room the packet stays at the front and is read from there at its bind, as a packet of one context per VC was, and the packets behind it wait for its COMPLETE.

A packet behind a set-aside packet therefore waits at most for the peek and for the switching packet's flits to reach the front, one per cycle. This meets the bound of a packet behind a switching packet of at most VC_DEPTH flits, which is that packet's launch, its bind on the first hop and its length. A packet whose flits do not fit is not set aside, or, once set aside, keeps the front until its rest has been set aside, which needs its held flits to be read and freed after COMPLETE.

A held run is a read source of its own. It has its own front flit, its own active state and route in the allocator from its context's ``bind_load``, and it takes part in switch allocation beside the VCs of the port, so a bound run waits only on the credits of its own circuit's recovery VC, and never on the packet at the front of its VC. The input port still reads one slot per cycle, for whichever VC or run the switch allocator has granted. The two runs of a VC belong to two circuits and are read independently of each other.

Reads of a run in hold mode keep their flits. ``rewind`` of a context returns the read point of its own run to the run's first flit, wherever the run stands, and leaves the other run, the queue and their active states untouched. ``release_held`` of a context frees the flits of its run that have been read and drops hold, after which every later read of the run frees its flit. ``sink_packet`` of a context frees its run and drops every later flit of the packet as it reaches the front, up to the tail. The runs are kept as lists of their own with their own counts, and the VC's empty and full flags and their cross-check count the queue and both runs together. A freed run slot returns to the VC's free side and its credit is returned. Two circuits of one VC can therefore finish in either order, and one can be rewound while the other is bound.

A context stays with its packet until COMPLETE (or the end of the packet's last attempt) and a cooldown of ``COOLDOWN_CYCLES`` (4) cycles, until the packet's tail has been set aside or sunk, and until its run holds no flit. It then takes the next switching head of its VC.

===============  ================================================================================
Outcome          Action of the context
===============  ================================================================================
ACK(0)           ``bind_load`` of the head's VC to the output port and recovery VC, ``hold`` set
COMPLETE         ``release_held`` with ``hold`` dropped, or in hold mode ``bind_load`` without hold
KILL not cut     ``rewind`` if bound, backoff, retry in hold mode with the next sequence number
KILL cut         ``rewind`` if bound, ``hold`` dropped, ``sink_packet`` once the head is back
unreachable      KILL(unreachable): ``rewind`` if bound, ``hold`` dropped, then as for DECERR below
no path, DECERR  a notice toward the source for class 0 (by a circuit when its port is dead), ``sink_packet`` and a count for class 1 and notice circuits
other failure    backoff, retry in hold mode
===============  ================================================================================

``hold`` stays set through the backoff of a retry and drops with the release on COMPLETE or when the packet is dropped. A KILL(unreachable) can arrive after ACK(0) has bound the VC and flits have been read onto the first hop, because the router that sends it has acknowledged the hops behind it first. The rewind returns the VC to the head, and the notice then goes out in place of the head, built from the head the context keeps, as after any DECERR.

The notices of a port's class 0 contexts leave one at a time, the lowest context first. The notice is a single class 1 flit with ``ptype`` PKT_NOTICE, ``resp`` DECERR, ``dst`` the failed packet's source, ``src`` its destination, ``msg``, ``ret`` and ``qos`` copied, and ``la_port`` and ``fault_ahead`` set for the router after the first hop. Its port is the XY port toward the source.

When that port is dead here, the notice switches to a circuit of its own, as any class 1 packet would. The context builds the notice from the head it keeps (with the head's age, so its claims rank as the packet's), puts it in place of the head and launches a class 1 probe toward the source from its own switch record, which then counts as class 1. The context ignores the ACK that would commit the first hop, so the notice is never held, and it binds its VC onto the class 1 recovery VC when COMPLETE arrives. It then offers the notice for that VC, and the allocator sends it on the bound VC in place of the head and sinks the rest of the packet. A notice whose port dies while it waits for its grant is withdrawn and switches to a circuit in the same way, one cycle after the withdrawal, so that the allocator's late grant does not reach the load of the context's head. The withdrawal is the only case in which an offered notice goes without ``notice_sent``. A notice circuit that ends with DECERR, or whose first hop dies before the notice leaves, is dropped and counted with ``class1_dropped``, and the initiator's timeout answers. ``decerr_notice`` counts a notice when the allocator sends it, so every notice counted leaves the router.

A poisoned head is dropped with ``sink_packet`` and no notice. The input unit already counts the poisoned read.

Verdicts
~~~~~~~~

A packet ends with DECERR on one of two verdicts, and on nothing else.

* The cut-off verdict. A router knows that no path reaches the destination when the destination is outside its reach set (see `Reach set`_), or, for a neighbor, when its fault map shows that neighbor's router dead or every link of that neighbor dead, the link between the two included. Mesh edges count as dead links. At the switch router the check is made in the launch step, and the packet ends with DECERR without a probe. At any other router a probe for such a destination is answered with KILL(unreachable), and the switch router ends the packet with DECERR on it, whatever the busy flag and the mode. Busy refusals never delay this verdict.
* The search verdict. An attempt that met no busy refusal and either found no candidate left or ran out of TTL in hold mode ends with DECERR.

Every router that a KILL(unreachable) passes, the switch router included, keeps the destination as a cut-off entry of its reroute cache (see `Reroute cache`_). A later launch or probe arrival for that destination there gets the cut-off verdict at once, as if the router were next to it.

The fault map only adds deaths until the next mesh reset, so both verdicts stay true once given. A port at the low or high end of the coordinate range (x or y of 0 toward west or north, 15 toward east or south) names no neighbor, because its coordinate would wrap. An east or south port at the mesh edge names a tile outside the mesh, which is never a destination.

Reach set
~~~~~~~~~

Every fault manager keeps a record of every router of the mesh: its router-dead bit and its four link-dead bits, 5 bits for each of up to 16 x 16 routers, sized by the router's MESH_X and MESH_Y parameters. The mesh edge is part of every record from reset. The own record is the router's own state, and the others start from the fuses of the neighbors. A router floods each death it learns:

* A change of the own record (an own link, the pool, FAULT_SET, a neighbor's report, or the fuses at reset) is sent on every live link, ahead of any record passed on.
* A received ``FSTATE`` message is merged into the copy of the router it names by an OR. When the merge adds a death, the merged record is sent on every live link, except a link whose message already carried exactly the merged record.
* At reset every record that holds more than the mesh edge is sent once, so the fuses of every router reach every router.

A record only gains deaths until the mesh reset, and it changes at most five times, so a router sends each record on each link a few times at most and the flood ends. Two deaths of one record that cross on the way merge to the same record at every router, whatever their order.

From the records the router computes its reach set, the tiles that live links join to its own tile. A link is live while neither end router is dead and neither end reports it dead. ``lnc_reach`` starts from the own tile and grows the set by one hop in every direction per cycle over the live links, until a cycle adds no tile, and then publishes it. Any record change restarts the pass, and the published set stays the previous one until the new pass completes. A pass takes at most E + 2 cycles, where E is the largest number of hops from the own tile to a tile it reaches.

A tile outside a published set is cut off, exactly: the records hold only deaths that happened, so the live links of the records include every link that is still live, and a death is never undone. A set that is not yet up to date holds more tiles than are reachable, and a destination in it is searched as before. Tiles outside MESH_X by MESH_Y are outside the set. Until the first pass after reset completes, the set holds every tile.

The probe unit reads the set for the destination of each step in stage 2, beside the reroute cache, and registers the result with the cache's cut-off mark, so it costs no stage. A destination outside the set is handled as a cut-off entry: a launch ends with DECERR and a probe arrival is answered with KILL(unreachable). A probe reaches a router only over links that were live when it passed them, and KILL(unreachable) reaches the switch router only if every link back was live when the KILL crossed it. The switch router was therefore joined to the deciding router at the decision, so the destination is cut off from the switch router too.

The following cases show the rules at work.

* A group of live tiles is cut off together. Each router at the group's boundary sends its own record when its link dies, and the far end of each link sends its own once it detects the death. The records reach every router outside the group over live links, and every reach set there loses the group. The next launch for a tile of the group ends with DECERR at any switch router.
* A neighbor's own link to the destination died first. That neighbor no longer hears from the destination, but it learns the destination's later deaths from the records that the destination's other neighbors flood, so its reach set loses the destination.
* Two deaths cross in flight. Both records flood, each router merges both, and every pass that follows a merge sees both deaths.
* A message is lost on a dying link. Only that copy is lost. While the receiver is still joined to the sender by other live links, the record reaches it over them. Once it is not, every link between their two sides is dead at one end at least, the other end detects it by heartbeat and floods its own record, and the receiver's set loses the sender's side.
* A death comes during a mesh reset. The reset clears every record, so the death counts only if the link layer or the fuses show it again after reset, and it is then flooded as any other death.

Waiting for the router's own circuits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two contexts of one router can want the same recovery VCs. A launch whose search takes no VC, met a busy refusal, and finds every live mesh port of its class held only by this router's switch contexts (or freed with credits still out, and not claimed by an older foreign packet) does not count as an attempt. The step frees the context's record, keeps any claim the search set, and answers ``ACT_WAIT``. The context then waits in ``CTX_WAIT`` and launches again, with the same launch sequence number and no change to its backoff, when a recovery output VC of the router becomes free for a new circuit (see `Circuit tags`_) or after ``WAIT_CYCLES`` (64) cycles. A launch that would wait for the fifth time in a row (``WAIT_LIMIT``) counts as a failure with a busy refusal instead and backs off, so the waits stay within the interval that the claim timeout covers. The normal VC waits for recovery VCs of its own class at its switch router, which is an edge the deadlock argument allows. Without the wait, two packets of one port would refuse each other busy, and the loser's backoffs would be spent waiting for a neighbor in the same router.

Backoff and claim timeout
~~~~~~~~~~~~~~~~~~~~~~~~~

A 16-bit LFSR gives R, from 1 to BACKOFF_LIMIT (1 when BACKOFF_LIMIT is 0). Let n be the number of failures with a busy refusal so far, counted after the failure that sets the backoff.

==================================  =================================================================
Value                               Cycles
==================================  =================================================================
backoff, failure without busy       R
backoff, busy failure               R * 2^min(n - 1, 2), at most 4 BACKOFF_LIMIT
waits in a row                      at most ``WAIT_LIMIT`` (4), W = 4 (WAIT_CYCLES + 8) = 288
port interval I                     at most 10 PROBE_TTL + 4 BACKOFF_LIMIT + W
claim timeout C                     12 PROBE_TTL + 8 BACKOFF_LIMIT + 512 + S_O
hold bound H                        8 PROBE_TTL + 512
==================================  =================================================================

I is the longest time between two steps of one packet at one port: the rest of the attempt after its step there (at most 6 PROBE_TTL), one backoff, the waits in ``CTX_WAIT`` before the next launch, and the next attempt up to its step there (at most 4 PROBE_TTL of forward hops). A launch that would wait a fifth time in a row counts as a failure with a busy refusal instead, so W bounds the waits. C exceeds I by 2 PROBE_TTL + 4 BACKOFF_LIMIT + 224 + S_O cycles. S_O (see `Order of steps`_) covers the wait of the claimant's launch step in the switch router's pipeline, and the rest covers the queueing of probes and messages and the arrival steps at the hops, so a claim does not lapse between two steps of its claimant at the port (rule 14). The backoff only spreads the retries of packets that met each other. It does not have to outlast the competitor's circuits, because the order of claims keeps every packet of lower rank off the VC that a claimant of higher rank needs (rule 13). With the defaults the backoff is at most 256 cycles, I at most 1,824 and C is 3,711 (S_O of 1,151). At the largest register values and VC counts C is 6,853, which the 16-bit claim timer holds.

A claim's timer is loaded with C of the PROBE_TTL and BACKOFF_LIMIT in force in the cycle of the step that sets or renews the claim. It then counts down to its lapse whatever is written to ROUTE_CFG, so C of the current values bounds only the claims set or renewed since the last write. A write that lowers C leaves a held claim the time it was given, which also covers an attempt and a backoff that its claimant started under the old values. A write that raises C reaches a held claim at its next renewal, and until then the claim can lapse between two steps of its claimant. Such a lapse costs the claimant only its priority.

H bounds the time a hop is held by one circuit: 6 n + F cycles in hold mode for n up to PROBE_TTL and packets up to 512 flits, when the destination NI accepts what is ejected to it and every hop passes one flit of the circuit per cycle. Under switch contention a hop is held longer, in proportion to the circuit's share of each output. PROBE_TTL must be at least 8, or H is shorter than the first-attempt hold of the longest packet.

Progress of the oldest packet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let P be the packet of highest rank that is setting up a circuit. No claim of P is ever replaced, and none lapses while P's attempts keep reaching its port. Once the circuits that held the VCs of a port when P claimed it have freed them, within H, one VC of that port and class stays free for P, and packets of lower rank take only the others. An attempt of P is therefore refused busy only at a port that P had not claimed, or had claimed less than H before, and every such refusal sets a new claim. Within H + I of P's last new claim an attempt starts that finds every claimed port served. With Q the number of claims that P sets anew, P completes or gets a verdict within

  B_PROGRESS = (Q + 1) (H + I)

cycles of its first busy refusal. A claim is set anew only at a port that P has not reached for C cycles, and P's searches reach a finite set of ports, so Q is finite. B_PROGRESS is a bound on liveness and not on latency. At the defaults it is 6,720 cycles for Q = 1, above NI_TIMEOUT, so it does not keep the initiator's timeout from answering. Use case 1 relies on loads below the capacity of `Recovery VC capacity` in *Architecture*, at which few attempts are refused.

When P ends, the packet next in rank takes its place. Rank ages grow with busy failures, so a packet that keeps retrying rises above newer ones, until rank ages saturate at 15. Among packets at 15 the order falls back to switch router, context and destination, and a packet low in that order can be passed over by others for as long as they keep arriving.

Reroute cache
-------------

``lnc_route_cache`` holds 16 entries of destination and either a mesh port (a route entry) or a cut-off mark (a cut-off entry). COMPLETE fills a route entry at every router it passes, the switch router included, and KILL(unreachable) fills a cut-off entry at every router it passes. A fill for a destination already present updates that entry. Otherwise it takes the lowest free entry, and with none free it replaces entries in round-robin order, which with the free entries filled in order is the oldest fill. Every ``faults.changed`` pulse flushes the route entries. Cut-off entries stay until reset, because a destination that is cut off stays so until the next mesh reset. A route entry only moves its port to the front of its group and never makes a dead port a candidate. A cut-off entry gives the cut-off verdict (see `Verdicts`_).

Link death
----------

When an own link dies (``faults.map.own_dead``), every output entry on it raises a death event after its waiting messages. An uncommitted hop counts as NACK(dead) and its record searches on. A committed hop before COMPLETE sends KILL(dead) back, marked cut when a flit was granted onto it, also when its tail was granted already. At the switch router the same case is a retry or a cut. After COMPLETE the entry is freed and nothing is sent. The probe queue of the port is flushed.

Every record on a dead input link raises an event. A killed record is freed. A record that received a flit stays until its tail, which the datapath synthesizes unless the circuit's own tail was read already, has been read and COMPLETE has passed, and it absorbs COMPLETE. A record without a flit sends ABORT forward and frees itself if COMPLETE had passed, and otherwise waits for the last message from downstream: NACK frees it, COMPLETE and KILL send ABORT forward, and ACKs are absorbed. No message is sent toward a dead link.

Deadlock edges
--------------

The unit keeps the edges of *Architecture*, "Deadlock freedom", and its checkers assert them.

* A probe never waits. A search either takes a VC or refuses, and a waiting probe arrival is taken within B_ARRIVAL cycles (``a_probe_taken``, see `Order of steps`_).
* DECERR is given only on a verdict. A KILL(unreachable) is sent only for a destination that the fault map, the reach set or a cut-off entry shows cut off, and every DECERR outcome of a switch record comes from such a destination, from KILL(unreachable), or from a search step that met no busy refusal in its attempt (``a_verdict``).
* A claim is replaced only by a packet of higher rank, and a packet of lower rank never takes the last free VC of a claimed port and class while the claimant holds none there (``a_claim_order``, ``a_claim_hold``). The claim timeout exceeds the longest interval between two steps of one packet at one port as given in `Backoff and claim timeout`_, and no backoff exceeds 4 BACKOFF_LIMIT (``a_claim_outlasts``, ``a_backoff_cap``). The first is checked on the register values, not on the packets, because a claimant's steps happen at other routers. Every claim timer is loaded with C of the register values at its step and stays at or below that value until the next load (``a_claim_load``, ``a_claim_timeout``).
* Only normal VCs are bound to recovery VCs at a switch router, and only of their own class (``a_bind_target``). Recovery VCs are bound only to recovery VCs of their class, and hold, rewind, sink and release touch normal VCs only (``a_bind_recovery``, ``a_normal_only``).
* Every recovery output VC has at most one owner (``a_one_owner``, ``a_owner_holds``, ``a_taken_once``).
* A class 1 head never waits for a class 0 switch context, and each normal VC has two contexts of its own, so a switching head waits only for the circuits of the two switching packets ahead of it in its own VC.
* A context in ``CTX_WAIT`` holds only its normal VC and waits for recovery VCs of its own class at its own router, which is the normal-to-recovery edge of the argument.
* No arriving message is lost (``a_term_once``, ``a_ack_room``, ``a_abort_once``, ``a_probe_once``, ``a_backward_held``), and the message queues never overflow (``a_txq_room``).
* A NACK never arrives for a committed hop (``a_nack_uncommitted``), and the u it carries equals the receiver's (``a_nack_u``).

Datapath assumptions
--------------------

* ``discard`` takes precedence over an active binding of the VC and must clear it. A circuit that ends with no tail in the VC (KILL or ABORT before any flit arrived, or a cut) leaves the VC bound otherwise, and the next circuit's ``bind_load`` finds it active.
* The allocator registers ``discard``, so a ``bind_load`` takes effect only when ``discard`` was already low in the cycle before it.
* ``rewind`` of a context clears the active state of its own run only, and ``hold`` may drop in a later cycle without ``release_held``, after which reads of the rewound flits free them. A run is not read in the cycle of its own rewind.
* ``credit_full`` is low from the cycle after a switch grant of the VC until the credit returns.

Timing
------

Stage 4 is the long path: the owner compare against the recovery VCs of four ports, the candidate choice, the claim update and the table write decode. It starts from the registered view, so no choice by the event kind lies ahead of the compares. Stage 3 holds the record multiplexer, the bypass and the view, stage 2 the 16-entry cache compare, and stage 1 a 48-input and a 128-input round-robin arbiter side by side, fed by the arrival decode of the cycle. Each arbiter's one-hot grant is turned into an entry index and an event kind by an OR per bit, and only then does the arrival-first rule choose between the two arbiters.

The unit registers its coordinate (``tile``), which is fixed while the router runs, so that the port's input delay does not reach the destination compares of stage 4. The register loads during reset as well, so reset must be held for at least one cycle with ``tile`` stable.

Every table that stages 3 and 4 read by index is padded to the full range of its pointer (128 records, 64 output VC entries), and the queues read through a multiplexer of their entries, so no index can pass the end of an array.

Synthesis of the unit alone at the ASAP7 slow corner, through a flat wrapper with the default parameters, gave these results for the design with one switch context per port and class and the arrival flags registered before stage 1. The current design has not been synthesized alone.

==================================  =====================================================
Figure                              Result
==================================  =====================================================
cells                               46,487
registers                           10,525
area                                6,600 um2
worst slack, ideal clock and wires  -187 ps, stage 3 (record select to output VC write)
clock with the layout estimate      met, 59 ps to spare at 1,876 ps
==================================  =====================================================

In the router, ``make synth TOP=lnc_router_syn`` times the unit as path group 5_probe at 1,876 ps. Before placement the unit misses by 202 ps, on paths that start in the allocator and reach a switch context's state through the late ``notice_sent``. In the run with the registered view, the unit's only endpoints among the router's 200 worst, which reached down to -109 ps, were bits of a switch port's notice head, so stage 1 and the decision had more slack than that. *Synthesis* gives the runs of each change.

Verification
------------

``dv/probe`` holds a testbench of ``lnc_probe`` alone at tile (1,1) of a 4 x 4 mesh. It plays the four neighbors, the input units, the allocator and the output units from scripts and compares every message, probe, bind, hold, rewind, sink and notice with the specification. As an upstream neighbor it sends each probe on the lowest tag it does not hold, and it holds a tag until NACK, its own ABORT, or COMPLETE and the tail. It expects every message of the unit to carry the tag of the hop it names, and every probe of the unit to take a tag that it does not hold as the downstream neighbor.

Beside the bounds of `Pipeline`_, the unit checkers assert the rules of the tags. A hop VC has at most one data owner at each end (``a_one_data_owner`` for the entries, ``a_one_data_record`` for the records). A message acts only on the entry and record of its own tag (``a_own_tag_entry``, ``a_own_tag_record``, ``a_own_tag_abort``), and every message and probe that the unit sends carries the tag of its hop (``a_message_tag``, ``a_forward_tag``, ``a_probe_tag``). A record whose tail was read never raises ``discard`` (``a_no_discard_after_tail``). Run a test with ``make test T=<name> BUILD=build/<you>``.

==========================  ========================================================================
Test                        What it checks
==========================  ========================================================================
probe_k0                    K = 0: ACK(0) at once, bind on ACK(0), COMPLETE, release of both ends
probe_k2                    K = 2: no ACK below K, ACK(1) passed back as ACK(0), ACK(K) at u = K
probe_nack                  NACK to the next productive port, a detour, backtracking with NACK
probe_busy_claim            busy refusal, claim, claimant served, younger packets refused
probe_complete_cache        cache fill by COMPLETE, cached port first, flush on a fault map change
probe_kill_retry            switch router: bind with hold, KILL, rewind, ABORT, retry in hold mode
probe_switch_complete       switch router: release of held copies on COMPLETE, hop freed by the tail
probe_kill_cut              KILL marked cut: rewind, then sink, no notice
probe_busy_retry            refusals at the switch router's own ports, doubling backoff, claim
probe_ttl_hold              TTL spent in hold mode: DECERR without busy, retry with busy
probe_decerr                notice for class 0, drop for class 1, a notice circuit at a dead notice port, drop when it finds no path
probe_notice_circuit        a notice withdrawn when its port dies before its grant, then sent by a circuit
probe_turn_back             a switch router's probe leaves by the packet's input port
probe_parallel              two VCs of one port and class launch, bind and complete circuits at once
probe_handover              a context takes the next head of its VC while another VC's circuit is open
probe_wait                  a launch refused by the router's own circuits waits, then takes the freed VC
probe_destination           local recovery VCs, COMPLETE, busy at the destination, reuse
probe_dead_uncommitted      output death under an uncommitted hop searches on
probe_dead_committed        output death under a committed hop: KILL cut, discard until ABORT
probe_input_dead            input death: ABORT forward on COMPLETE, absorbed COMPLETE after a flit
probe_identity              two packets of one switch router share a port, a loop of one launch is
                            refused as dead, the next launch of the same packet is busy
probe_k_carried             hops follow the K of the probe at a tile of another K, a launch takes
                            the K of the switch router, a retry after a change of K takes the new K
probe_verdict_launch        a launch for a cut-off neighbor ends with DECERR and no probe, also with
                            its ports busy, and a neighbor with one live link is searched
probe_verdict_kill          a probe for a cut-off neighbor is answered with KILL(unreachable), the
                            switch router gives DECERR on it after a busy refusal, and the cut-off
                            entry answers the next launches at once, also after a flush
probe_verdict_bound         KILL(unreachable) after ACK(0) bound the VC: rewind, hold dropped, notice
probe_dead_end              a busy port to a dead-end neighbor is refused as dead, with no busy
                            flag and no claim, and a dead end at the destination is not one
probe_claim_kept            a claim survives the claimant's grant and NACK, holds back the last VC
                            from a younger packet only while the claimant holds none, is replaced
                            by an older one, cleared by COMPLETE
probe_claim_cfg             a claim set at PROBE_TTL and BACKOFF_LIMIT 255 keeps its timer when
                            ROUTE_CFG lowers both and lapses C of the old values after its set, the
                            next claim takes C of the new values, and a raise leaves it alone
probe_backoff_cap           busy failures in a row: backoffs within 4 BACKOFF_LIMIT, claims renewed
                            by every retry with a growing rank age, none lapses
probe_wait_limit            the fifth wait in a row for the router's own circuits backs off
model_pipe_no_bypass        two circuits race for one output VC in back-to-back steps
model_pipe_stall_only       the same behind ACK(1), as in ``dv/tests/cases``
model_pipe_arrival_first    24 circuits end within six cycles and new probes reach all 24 records
                            while their releases wait, every probe taken within B_ARRIVAL, three
                            of them bound to the local output in the step that ends the drain
probe_tag_reuse             a hop VC freed behind its tail is taken on the other tag at both ends
                            while the first circuit's COMPLETE is still coming back, and that
                            COMPLETE frees only the first circuit's record and entry
probe_tag_kill_behind_tail  KILL of a circuit whose tail has left, while the next circuit holds
                            the same VCs: no discard of the next circuit's flits, ABORT frees only
                            the killed record, which does not drain
probe_tags_full             both tags of the only VC with credits are held, a third circuit is
                            refused busy and takes the first tag freed by COMPLETE
==========================  ========================================================================

The use case 1 runs of ``dv/circuit`` (``circuit_use_case1``, ``circuit_use_case1_window`` and ``circuit_use_case1_short``) follow every switch context through the probe unit's hierarchy and split the latency of each switched packet delivered in the window into the steps below. They also print the spread of the context wait and of the total, the retries, the NACKs and KILLs per probe hop (the refusal rate), and the eight hops whose recovery VCs were held most.

==================  ==================================================================
Step                From and to
==================  ==================================================================
to switch router    head injected to its head entering the switch router
wait for context    arrival at the switch router to the context's peek
peek and launch     peek to the first probe launched
launch to data      first launch to the head leaving on a recovery VC
launch to COMPLETE  first launch to COMPLETE at the switch router
data to tail        head leaving on a recovery VC to the tail ejected
COMPLETE to free    COMPLETE to the context taking its next head
==================  ==================================================================

Limitations
-----------

* Until the reach sets are complete after a death (T_REACH in *Interface*), an unreachable destination gets DECERR only from a router whose set is already complete, from a cut-off neighbor or entry, or on the search verdict. A launch in that time can retry on busy refusals, and the next launch after T_REACH gives the verdict.
* At most two packets per normal VC are in circuit mode. A third switching head waits at the front of its VC until one of the two contexts is free, after the COMPLETE of its packet.
* A claim lapses once its claimant no longer reaches the port, for example when its later attempts take another way, and after a DECERR or a cut it holds back one VC for up to C cycles. With one recovery VC per class such a claim closes the port to packets of lower rank for that time.
