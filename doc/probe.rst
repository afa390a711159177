Probe unit
==========

``lnc_probe`` sets up and tears down the circuits of one router. It launches the probe of every packet that switches to circuit mode here, keeps the circuit record of every input recovery VC, owns the recovery VCs of every output, and turns the circuit messages of rules 1 to 20 of *Protocol models* into record updates, probes, messages, binds and switch controls. It sits beside the normal-VC datapath and adds no cycle to a normal hop. Every control it drives into the datapath comes from a register (the binds of switch contexts and of records meet in one OR), and the message and probe queues present flop outputs through a small read multiplexer.

The scheme follows "Hybrid fault-tolerant routing algorithm based on pipelined circuit switching" (sections 3.1.1 and 3.1.2), with the rules that the protocol models settled.

=========================  ===================================================================
File                       Contents
=========================  ===================================================================
lnc_probe.sv               tables, event requests, event pipeline, table writes, outputs
lnc_probe_flags.sv         message flags of every record and output VC entry
lnc_probe_track.sv         datapath monitors, drain and ABORT timers
lnc_probe_read.sv          table read of stage 3
lnc_probe_decide.sv        decision of one pipeline step (combinational)
lnc_probe_search.sv        candidate order and choice of one search step (combinational)
lnc_probe_switch.sv        the switch contexts of one input port, peek and notice sharing
lnc_probe_context.sv       the switch context of one normal VC
lnc_probe_fifo.sv          flop queue with two ordered writes per cycle
lnc_probe_tx.sv            message queue and probe queue of every mesh port
lnc_probe_claim.sv         claims, claim timers and the backoff LFSR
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

All tables are flops. With the defaults there are 44 records, 30 output VC entries and 10 claims.

Circuit records
~~~~~~~~~~~~~~~

A record exists for every recovery VC of every mesh input (24) and for every switch context (20). The index of an input record is ``mesh_index * 6 + class * NUM_RVC + i``. Switch records follow at 24 onward, ``2 * NUM_VC`` per port in the order of the port's normal VCs. The record index is ``REC_W`` (6) bits wide, which holds the 54 records of the largest VC counts, and elaboration stops with an error if a build needs more.

==============  ==================================================================================
Field           Meaning
==============  ==================================================================================
valid           the record belongs to a circuit
drain           the circuit is over and its input VC is discarded until empty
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
killed          KILL has passed, and the input VC is discarded until ABORT
indead          the input link is dead
out_dead        the output link died after COMPLETE
==============  ==================================================================================

Two monitors sit beside every input record. ``got`` is set once the VC shows a front flit, and ``tail_out`` once a tail is read from it. Both are cleared when a probe creates the record.

Output VC state
~~~~~~~~~~~~~~~

An entry exists for every recovery VC of every output, the local output included.

==========  =========================================================================
Field       Meaning
==========  =========================================================================
valid       the VC belongs to a circuit
owner       packet, as in the record
launch_seq  launch sequence number
src         index of the record that holds the VC
com         the hop is committed
cpl         COMPLETE was received
abort_due   KILL was received, and ABORT follows after ``ABORT_DELAY`` cycles
==========  =========================================================================

Two monitors sit beside every entry. ``flit_sent`` is set by a switch grant of the VC and ``tail_sent`` by the grant of its tail.

A record or entry is freed as rule 9 says. An input record is freed when its tail has been read and COMPLETE has passed, when it sends NACK, or when the ABORT after its KILL arrives. Every freed input record then drains for at least ``DRAIN_CYCLES`` (3) cycles, with ``discard`` set, until its VC shows no front flit, and only then takes the next probe. An output entry is freed when its tail was granted, COMPLETE was received and ``credit_full`` shows every credit back, at once on NACK, after its ABORT is queued on KILL, or when its link dies. A record that is still open when its output entry is freed drops its pointer, so every pointer names an entry that the record owns.

Packet identity
~~~~~~~~~~~~~~~

Every probe carries the launch tag of its attempt: the coordinates of the switch router, the index of the switch context that launched it, and the launch sequence number of that context. The switch context index of the normal VC i of class c at port p is ``p * 2 * NUM_VC + c * NUM_VC + i``, in the order of the switch records. A context advances its sequence number at every launch of a new attempt, both for a new packet and for every retry, and keeps it through a wait (see *Waiting for the router's own circuits*). The sequence number is never reset for a new packet.

Two probes belong to one packet when class, switch router, switch context and destination agree, and to one attempt when the sequence number agrees as well. A context holds one packet at a time, so no two packets in flight share a launch tag, whatever their msg, source and return handle. Two segments of one stream channel on separate VCs are two packets, for example.

A hop held by the same attempt is a loop while it is not completed. A hop of another attempt of the same packet, or of any other packet, is busy. A completed hop is busy as well, because a probe never meets a completed hop of its own attempt.

The sequence number is 12 bits wide and wraps after 4,096 launches of one context. A fragment of an earlier attempt would be taken for a loop only if it still held an uncompleted hop when the sequence number came round again, and no fragment lives that long:

* A context advances its sequence number only after its previous attempt has ended and a backoff or cooldown of at least one cycle has passed, and its entry is masked for four cycles while its step is in the pipeline. A wrap therefore takes more than 16,000 cycles.
* A fragment of a killed attempt is freed hop by hop by the ABORT that every hop sends ``ABORT_DELAY`` cycles after the KILL passed it, so it is gone a few cycles after the KILL reaches the switch router.
* A fragment cut off from its switch router by a dead link lasts until its front completes or fails, which takes at most the attempt time of 6 PROBE_TTL cycles (1,530 cycles at the largest TTL), and is then freed by ABORT.

Probe head
~~~~~~~~~~

A probe is a single flit, and its bits 63:0 are ``lnc_pkg::probe_head_t``. The fields that the route unit reads from every head (``ptype``, ``la_port``, ``age``, ``mclass`` and ``dst``) sit where ``head_t`` has them. A probe carries no msg, return handle, source or QoS bit, and its launch tag and K take their bits.

=====  ==============  =========================================================
Bits   Field           Meaning
=====  ==============  =========================================================
63:56  ttl             remaining TTL of the attempt
55:52  detour          remaining detour budget
51:49  uncommitted     u, uncommitted hops behind the front
48     hold            hold mode
47:45  k               K applied by the switch router
44     busy            the attempt met a busy refusal
43:39  switch_context  switch context index at the switch router
38:27  launch_seq      launch sequence number of that context
26:25  ptype           ``PKT_PROBE``
24:22  la_port         ``PORT_LOCAL``
21:18  age             age of the packet when it switched
17     reserved        zero
16     mclass          message class
15:8   switch_tile     switch router, y in 15:12 and x in 11:8
7:0    dst             destination tile, y in 7:4 and x in 3:0
=====  ==============  =========================================================

Pipeline
--------

Messages do not enter a queue in front of the pipeline. Each arrival sets a flag of the entry it names, in the cycle it arrives, and raises the entry's request in that same cycle, so stage 1 can pick it before the flag is set:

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

Every record, switch context and output entry then raises at most one event request, chosen by a fixed order within the entry, and one event per cycle runs through three stages.

=====  ======  =================================================================================
Stage  Name    Work
=====  ======  =================================================================================
1      pick    round-robin choice among the requests of all 74 entries, registered
2      locate  record of the event, destination, reroute cache lookup, registered
3      decide  read the record and the output tables, decide, write at the end of the cycle
=====  ======  =================================================================================

Stage 3 reads the flops directly, so every step sees the writes of every earlier step, which is what the bypass of rule 20 gives. The entry of each step is masked from stage 1 while the step is in stages 2 and 3 and for one cycle after it, until a switch context has seen its outcome. Stage 3 waits while any message queue has room for fewer than two messages, and its step then repeats with the tables as they are.

============  ========================================================================
Entry         Events, first one first
============  ========================================================================
record        ABORT, input link dead, drain done, release, PROBE
switch        launch
output entry  ACK, COMPLETE or NACK or KILL, output link dead, ABORT due, release
============  ========================================================================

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

The fields of ``circ_msg_t`` are used as follows.

========  =====================================  ==============================================
Message   ``info``                               ``cause`` and ``cut``
========  =====================================  ==============================================
ACK       d                                      zero
NACK      TTL left                               busy, budget and dead, with {cut, cause.ttl}
                                                 the low two bits of u - 1
KILL      kind (stuck 0, TTL 1, dead 2)          busy, budget, dead, ttl for kind TTL, and cut
COMPLETE  zero                                   zero
ABORT     zero                                   zero
========  =====================================  ==============================================

A NACK is sent only with a TTL of at least one, so the TTL cause bit is free in it. Outside hold mode u - 1 is at most three, so the check that the u carried by a NACK equals the receiver's u is exact. In hold mode u counts modulo 8 and the check compares the low two bits.

The switch router writes its own K (``cfg.k_distance``) into every probe it launches, and every hop keeps that K in its record, so the ACKs, u and the commit distance of a circuit follow the K of its switch router whatever the K of the tiles it crosses. A write of K applies to the launches after it, and circuits already being set up keep the K of their launch. Every retry takes the K of its own launch, which matters only for a first attempt, because a probe in hold mode commits nothing before COMPLETE.

Candidates
~~~~~~~~~~

The candidates of a search are the live mesh ports that the record has not tried, without the port its probe came in on. At the switch router no port is left out, so a packet can turn back the way it came. Productive ports come first, then non-productive ports while the own detour budget is above zero. Within each group the port that the reroute cache names for the destination comes first, then ports that do not turn back against a productive direction, then X before Y, then N, E, S, W. A port is refused as dead (link or neighbor router dead), budget, loop (an uncompleted hop of the same attempt is held there, counted as dead) or busy (no free VC, or a claim by an older packet). A free VC needs every credit back. A busy refusal marks the port tried, sets the busy flag and claims the port unless every holder is the same packet or an older packet holds the claim. A launch that takes a VC claims no port whose recovery VCs only this router's own circuits hold, because such a claim would outrank the router's next launch, which waits for those circuits instead. A probe costs one unit of TTL and a non-productive hop one unit of the budget it carries.

Claims
~~~~~~

There is one claim per output port and class, holding the claimant's packet (class, switch router, switch context and destination) and age. A claim belongs to the packet and not to one attempt, so the claimant's retry is served. A free VC of a claimed port and class is granted only to the claimant or to an older packet, and the grant clears the claim. The age order is strict: age, then switch router, then switch context, then destination. A claim times out ``CLAIM_TIMEOUT`` cycles after it was set or renewed.

Switch contexts
---------------

Every normal VC of every input port has a switch context of its own, so with the defaults a port has four (two per class). The packets that switch at one port set up their circuits in parallel, one per VC, and a class 1 head never waits for a class 0 context. A context whose VC has ``switch_front`` set peeks that head, keeps it, and launches the probe. The contexts of a port share the peek port in round-robin order, and a peek takes a few cycles, so a context waits for the peek at most that long for every other context of the port.

A context stays with its packet until COMPLETE (or the end of the packet's last attempt) and a cooldown of ``COOLDOWN_CYCLES`` (4) cycles, and until the VC has no held copies. It then takes the next switching head of its VC. Only one packet per VC is held at a time, because ``rewind`` returns the VC to its oldest held flit.

===============  ================================================================================
Outcome          Action of the context
===============  ================================================================================
ACK(0)           ``bind_load`` of the head's VC to the output port and recovery VC, ``hold`` set
COMPLETE         ``release_held`` with ``hold`` dropped, or in hold mode ``bind_load`` without hold
KILL not cut     ``rewind`` if bound, backoff, retry in hold mode with the next sequence number
KILL cut         ``rewind`` if bound, ``hold`` dropped, ``sink_packet`` once the head is back
no path, DECERR  a notice toward the source for class 0 (by a circuit when its port is dead), ``sink_packet`` and a count for class 1 and notice circuits
other failure    backoff, retry in hold mode
===============  ================================================================================

``hold`` stays set through the backoff of a retry and drops with the release on COMPLETE or when the packet is dropped.

DECERR comes only from an attempt that met no busy refusal and either found no candidate left or ran out of TTL in hold mode. The notices of a port's class 0 contexts leave one at a time, the lowest context first. The notice is a single class 1 flit with ``ptype`` PKT_NOTICE, ``resp`` DECERR, ``dst`` the failed packet's source, ``src`` its destination, ``msg``, ``ret`` and ``qos`` copied, and ``la_port`` and ``fault_ahead`` set for the router after the first hop. Its port is the XY port toward the source.

When that port is dead here, the notice switches to a circuit of its own, as any class 1 packet would. The context builds the notice from the head it keeps (with the head's age, so its claims rank as the packet's), puts it in place of the head and launches a class 1 probe toward the source from its own switch record, which then counts as class 1. The context ignores the ACK that would commit the first hop, so the notice is never held, and it binds its VC onto the class 1 recovery VC when COMPLETE arrives. It then offers the notice for that VC, and the allocator sends it on the bound VC in place of the head and sinks the rest of the packet. A notice whose port dies while it waits for its grant is withdrawn and switches to a circuit in the same way. The withdrawal is the only case in which an offered notice goes without ``notice_sent``. A notice circuit that ends with DECERR, or whose first hop dies before the notice leaves, is dropped and counted with ``class1_dropped``, and the initiator's timeout answers. ``decerr_notice`` counts a notice when the allocator sends it, so every notice counted leaves the router.

A poisoned head is dropped with ``sink_packet`` and no notice. The input unit already counts the poisoned read.

Waiting for the router's own circuits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two contexts of one router can want the same recovery VCs. A launch whose search takes no VC, met a busy refusal, and finds every live mesh port of its class held only by this router's switch contexts (or freed with credits still out, and not claimed by an older foreign packet) does not count as an attempt. The step frees the context's record, keeps any claim the search set, and answers ``ACT_WAIT``. The context then waits in ``CTX_WAIT`` and launches again, with the same launch sequence number and no change to its backoff, when an output VC of the router is freed or after ``WAIT_CYCLES`` (64) cycles. The normal VC waits for recovery VCs of its own class at its switch router, which is an edge the deadlock argument allows. Without the wait, two packets of one port would refuse each other busy, and the loser's second backoff (over 2,800 cycles with the defaults) would be spent waiting for a neighbor in the same router.

Backoff and claim timeout
~~~~~~~~~~~~~~~~~~~~~~~~~

A 16-bit LFSR gives R, from 1 to BACKOFF_LIMIT. Let n be the number of failures with a busy refusal so far.

=============================  =================================================================
Value                          Cycles
=============================  =================================================================
hold bound H                   8 PROBE_TTL + 512
claim timeout C                8 PROBE_TTL + 4 BACKOFF_LIMIT
backoff, n of 0 or 1           R
backoff, n of 2 or more        H + C + R * 2^min(n - 1, 4)
=============================  =================================================================

From the second busy retry on the backoff exceeds H + C (rule 13). H covers the hold time of a hop in hold mode, 6 n + F cycles, for n up to PROBE_TTL and packets up to 512 flits. C exceeds the attempt time of 6 PROBE_TTL plus a backoff of R, so a claim outlasts the interval between its claimant's first two attempts and every interval after a failure without a busy refusal (rule 14). With the defaults H is 1,536 cycles, C is 1,280 cycles, the first backoff is at most 64 cycles and every backoff from the second busy failure on is at least 2,818 cycles.

Reroute cache
-------------

``lnc_route_cache`` holds 16 entries of destination and mesh port. COMPLETE fills it at every router it passes, the switch router included. A fill for a destination already present updates that entry. Otherwise it takes the lowest free entry, and with none free it replaces entries in round-robin order, which with the free entries filled in order is the oldest fill. Every ``faults.changed`` pulse flushes it. An entry only moves its port to the front of its group and never makes a dead port a candidate.

Link death
----------

When an own link dies (``faults.map.own_dead``), every output entry on it raises a death event after its waiting messages. An uncommitted hop counts as NACK(dead) and its record searches on. A committed hop before COMPLETE sends KILL(dead) back, marked cut when a flit was granted onto it. At the switch router the same case is a retry or a cut. After COMPLETE the entry is freed and nothing is sent. The probe queue of the port is flushed.

Every record on a dead input link raises an event. A killed record is freed. A record that received a flit stays until its tail, which the datapath synthesizes, has been read and COMPLETE has passed, and it absorbs COMPLETE. A record without a flit sends ABORT forward and frees itself if COMPLETE had passed, and otherwise waits for the last message from downstream: NACK frees it, COMPLETE and KILL send ABORT forward, and ACKs are absorbed. No message is sent toward a dead link.

Deadlock edges
--------------

The unit keeps the edges of *Architecture*, "Deadlock freedom", and its checkers assert them.

* A probe never waits. A search either takes a VC or refuses, and a waiting probe arrival is taken within 64 cycles (``a_probe_taken``).
* Only normal VCs are bound to recovery VCs at a switch router, and only of their own class (``a_bind_target``). Recovery VCs are bound only to recovery VCs of their class, and hold, rewind, sink and release touch normal VCs only (``a_bind_recovery``, ``a_normal_only``).
* Every recovery output VC has at most one owner (``a_one_owner``, ``a_owner_holds``, ``a_taken_once``).
* A class 1 head never waits for a class 0 switch context, and each normal VC has its own context, so a head waits only for the circuit of the packet ahead of it in its own VC.
* A context in ``CTX_WAIT`` holds only its normal VC and waits for recovery VCs of its own class at its own router, which is the normal-to-recovery edge of the argument.
* No arriving message is lost (``a_term_once``, ``a_ack_room``, ``a_abort_once``, ``a_probe_once``, ``a_backward_held``), and the message queues never overflow (``a_txq_room``).
* A NACK never arrives for a committed hop (``a_nack_uncommitted``), and the u it carries equals the receiver's (``a_nack_u``).

Datapath assumptions
--------------------

* ``discard`` takes precedence over an active binding of the VC and must clear it. A circuit that ends with no tail in the VC (KILL or ABORT before any flit arrived, or a cut) leaves the VC bound otherwise, and the next circuit's ``bind_load`` finds it active.
* ``rewind`` clears the VC's active state, and ``hold`` may drop in a later cycle without ``release_held``, after which reads of the rewound flits free them.
* ``credit_full`` is low from the cycle after a switch grant of the VC until the credit returns.

Timing
------

Stage 3 is the long path: the record multiplexer, the owner compare against the recovery VCs of four ports, the candidate choice and the table write decode. Stage 1 is a 74-input round-robin arbiter fed by the arrival decode of the cycle, and stage 2 holds the 16-entry cache compare.

Every table that stage 3 reads is padded to the full range of its pointer (64 records, 32 output VC entries), and the queues read through a multiplexer of their entries, so no index can pass the end of an array.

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

The margin is thin. If layout misses the clock, register the record read in stage 2 with a bypass of the stage 3 write, as rule 20 describes.

Verification
------------

``dv/probe`` holds a testbench of ``lnc_probe`` alone at tile (1,1) of a 4 x 4 mesh. It plays the four neighbors, the input units, the allocator and the output units from scripts and compares every message, probe, bind, hold, rewind, sink and notice with the specification. Run a test with ``make test T=<name> BUILD=build/<you>``.

=======================  ========================================================================
Test                     What it checks
=======================  ========================================================================
probe_k0                 K = 0: ACK(0) at once, bind on ACK(0), COMPLETE, release of both ends
probe_k2                 K = 2: no ACK below K, ACK(1) passed back as ACK(0), ACK(K) at u = K
probe_nack               NACK to the next productive port, a detour, backtracking with NACK
probe_busy_claim         busy refusal, claim, claimant served, younger packets refused
probe_complete_cache     cache fill by COMPLETE, cached port first, flush on a fault map change
probe_kill_retry         switch router: bind with hold, KILL, rewind, ABORT, retry in hold mode
probe_switch_complete    switch router: release of held copies on COMPLETE, hop freed by the tail
probe_kill_cut           KILL marked cut: rewind, then sink, no notice
probe_busy_retry         refusals at the switch router's own ports, doubling backoff, claim
probe_ttl_hold           TTL spent in hold mode: DECERR without busy, retry with busy
probe_decerr             notice for class 0, drop for class 1, a notice circuit at a dead notice port, drop when it finds no path
probe_notice_circuit     a notice withdrawn when its port dies before its grant, then sent by a circuit
probe_turn_back          a switch router's probe leaves by the packet's input port
probe_parallel           two VCs of one port and class launch, bind and complete circuits at once
probe_handover           a context takes the next head of its VC while another VC's circuit is open
probe_wait               a launch refused by the router's own circuits waits, then takes the freed VC
probe_destination        local recovery VCs, COMPLETE, busy at the destination, reuse
probe_dead_uncommitted   output death under an uncommitted hop searches on
probe_dead_committed     output death under a committed hop: KILL cut, discard until ABORT
probe_input_dead         input death: ABORT forward on COMPLETE, absorbed COMPLETE after a flit
probe_identity           two packets of one switch router share a port, a loop of one launch is
                         refused as dead, the next launch of the same packet is busy
probe_k_carried          hops follow the K of the probe at a tile of another K, a launch takes
                         the K of the switch router, a retry after a change of K takes the new K
model_pipe_no_bypass     two circuits race for one output VC in back-to-back steps
model_pipe_stall_only    the same behind ACK(1), as in ``dv/tests/cases``
=======================  ========================================================================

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

* From its second busy failure on, a claimant's retries come more than C cycles apart, so its claims can lapse between them. Rules 13 and 14 cannot both hold for one packet at that point, because the backoff must exceed C and C must exceed the backoff. The packet still retries with a growing backoff.
* Only one packet per normal VC can be in circuit mode, because ``rewind`` returns the VC to its oldest held flit. The next switching head of a VC waits for the COMPLETE of the packet ahead of it, which returns after the round trip of that packet's probe and COMPLETE.
* A waiting context gets a freed recovery VC ahead of a younger packet only through the claim its refused launch set, which lapses after C cycles.
