Router
======

``lnc_router`` is one five-port mesh router. Each mesh port has an ``lnc_link``, and every input port has an ``lnc_route``, an ``lnc_ibuf`` and an ``lnc_bist``. One ``lnc_alloc`` allocates VCs and the switch for all ports, and ``lnc_xbar`` holds the crossbar and the five output units. ``lnc_fmgr`` keeps the fault map, and ``lnc_probe`` sets up and tears down circuits through the controls described in `Circuits`_. The local port has no link layer, so the network interface writes straight into the local input buffer and reads the local output register.

A head flit takes three cycles in the router and one on the link, so a hop takes four cycles at zero load.

=====  =====  ==================================================================================
Cycle  Stage  Work
=====  =====  ==================================================================================
1      BW/RC  link checks the word, ``lnc_route`` rewrites the head, ``lnc_ibuf`` writes the slot
2      VA/SA  ``lnc_alloc`` allocates VCs and the switch and drives the slot read address
3      ST     slot read and correction, crossbar, output register
4      LT     link word formed from the output register and sent
=====  =====  ==================================================================================

A circuit adds no cycle to this pipeline. Its data flits take the same stages, and a probe flit is written into the output register in the cycle after its grant slot.

You find the unit files in ``rtl/router/router.f``. For simulation, add ``common_chk.f``, the macro models and the ``_chk`` and ``_bind`` files of every unit, as ``dv/router/tb_lnc_router.f`` does.

Ports
-----

============================  ===============================  ==================================================
Port                          Type                             Use
============================  ===============================  ==================================================
tile                          in, ``coord_t``                  this router's coordinates, static
cfg                           in, ``mesh_cfg_t``               link, probe and buffer test settings
fuse_tile_dead                in                               this tile is fused dead
fuse_link_dead                in, 4                            own link of mesh port N, E, S, W is fused dead
fuse_neighbor_dead            in, 4                            neighbor router is fused dead
fuse_neighbor_link_dead       in, 4 x 4                        fused dead links of each neighbor
soft_link_dead                in, 4                            link killed by software (FAULT_SET)
fault_map                     out, ``fault_map_t``             dead links here and at the four neighbors
router_dead                   out                              this router is dead
events                        out, ``router_events_t``         one-cycle pulses, registered
link_dead                     out, 4                           the link layer of mesh port N, E, S, W is dead
slot_spares_free              out, 5 x 3                       free spare slots of each input pool
slot_retired                  out, 5 x 8                       retired slots of each input pool
slot_port_failed              out, 5                           input pool has failed
vc_depths                     out, 5 x NVC x ``DEPTH_W``       advertised depth of every input VC
link_rx_valid, link_rx_word   in, 4 x (1, LINK_W)              words from the neighbors
link_tx_valid, link_tx_word   out, 4 x (1, LINK_W)             words to the neighbors
inject                        ``lnc_flit_if.rx``               flits from the NI into the local input buffer
inject_credit                 ``lnc_credit_if.tx``             credits of the local input buffer, normal VCs
eject                         ``lnc_flit_if.tx``               local output register toward the NI
eject_credit                  ``lnc_credit_if.rx``             credits from the NI for all VCs of both classes
============================  ===============================  ==================================================

The fuses are sampled during reset. A mesh edge is fused as a dead link toward a dead neighbor, and a missing neighbor shows all four of its links dead. ``events.link_died`` comes from ``lnc_fmgr``, ``events.probe`` from ``lnc_probe`` and ``events.slot_retired`` from ``lnc_bist``.

Each link's received circuit messages are split by op. CIRC_FSTATE goes to ``lnc_fmgr`` and every other op to ``lnc_probe``, and both keep their ready high. ``lnc_circ_mux`` shares each link's transmit queue, with ``lnc_fmgr`` first. Each source holds its message until its own ready, so no message is dropped.

Route computation
-----------------

``lnc_route`` is combinational. For a head it reads ``la_port`` as the output port here, computes the XY port that the next router will use from the neighbor's coordinates, writes it back into ``la_port`` and increments the age, which saturates at 15. The XY port is computed for all four neighbors in parallel and then selected, so the rewrite is only a multiplexer deep.

The head's ``fault_ahead`` bit is set when the next router's port leads into a link that the neighbor map (``fault_map.neighbor_dead``) shows as dead. ``route_switch`` is raised for a data or notice head on a normal VC when its output port is dead here (``own_dead`` or ``neighbor_router_dead``) or when the head arrives with ``fault_ahead`` set. Probes and flits on recovery VCs never switch.

A PROBE flit (kind SINGLE, ``ptype`` PKT_PROBE, on a recovery VC) is taken out of stage 1. It appears on ``arrive_valid``, ``arrive_vc`` and ``arrive_head`` of the port's ``lnc_probe_in_if`` with its head as received, and it is never written to the pool.

``lnc_route`` also tracks every VC whose head has been written and whose tail has not. Once its input link is dead, it writes a tail into each such VC, one per cycle, as a sender with a credit would. A tail goes in only while the pool shows a free entry on ``vc_room`` and a credit on ``vc_credit``, so it never takes the entry whose credit is still in the pool's message register. That credit leaves on the dead link, and the entry would otherwise be counted twice. The tail has kind TAIL, poison set and all data bits zero. It closes wormhole packets and circuits that had received a flit, and it uses the write port because a dead link delivers nothing. The local port's route never writes such tails.

Allocation
----------

Both allocators are separable, with input arbitration and then output arbitration, and every arbiter is an ``lnc_prio_rr_arb`` on the 2-bit ``front_prio`` class. A higher class always wins, and within a class the arbiter is round-robin, with one pointer per class.

The arbiter does not search its requests. For every pair of inputs it forms from the classes and the pointers alone whether one goes before the other, and an input wins when it requests and no request goes before it. The order is ready while the requests are still being formed, so the grant adds only one AND across the requests. The arbiter also gives the top class present among its requests (``grant_class``), which is the winner's class, and the allocator passes it on as the class of a VC request or switch request without a multiplexer behind the grant.

``lnc_alloc`` keeps the route state of every input VC: idle, or active with its output port and output VC. The state is loaded from a head at the front of the VC when that head wins a VC, or by a bind from ``lnc_probe``, and it is cleared when the tail is granted the switch. A normal head whose ``front_switch`` is set, or whose output port is dead, is not allocated and stays in its VC until ``lnc_probe`` acts on it. A head that won its VC by allocation and is still at the front when its output port dies has sent nothing, so it returns to route computation. Its VC goes idle, its output VC is given back on ``release_hot`` of ``lnc_ovc_if`` with the credit counter unchanged, and in the next cycle the head shows on ``switch_front`` like any other head toward a dead port.

The dead-port mask of the allocator is ``own_dead`` or ``neighbor_router_dead`` of each mesh port, or the dead flag of its link, which rises one cycle before the fault map shows a death that the link detects. The allocator registers the mask for the requests and the route state, which keeps it off the arbitration path. The switch grant of every output is gated by the mask before the register, applied last like ``port_ready``, so no flit is read for a port from the cycle the mask shows it dead. A head granted its VC in that cycle waits with its VC and returns to route computation one cycle later.

A flit reaches the link two cycles after its grant. The router forces a link dead one cycle after the map shows a forced death (FAULT_SET, a failed pool, a neighbor's report or the router's own death), so every flit granted before the map shows the death leaves on the link, and no later one is read. A packet is a cut worm only if one of its flits has left. A link that detects its own death (heartbeat or error threshold, or a testbench force of its dead flag) stops taking flits when its dead flag rises, so flits granted in the two cycles before that reach a link that has stopped. The input VC keeps the flits that such a death can cut, as described in `Kept reads`_, so a packet none of whose flits has left is routed again.

Recovery VCs belong to circuits. A head on a recovery input VC is never VC-allocated and waits for its bind, and an output never offers a recovery VC to VC allocation, so normal heads get normal VCs only.

VC allocation. A head competes only with heads that want a VC of the same group at the same output. The groups are class 0 normal, class 0 recovery, class 1 normal and class 1 recovery, and a head on a VC of one group is given a VC of the same group. Only the two normal groups receive VCs, so the arbiters of the recovery groups stay idle. Every input port has one arbiter per output and group among its waiting heads, every output has one arbiter per group among the input ports, and a last arbiter picks one group, because an output grants at most one VC per cycle. A head requests only while its output has a free VC of its group, and the output prefers a free VC that also has a credit. Because each group keeps its own pointers, grants in one class never pass over a head that waits for a VC of the other.

Switch allocation. Every input port picks one VC among the active VCs whose output VC has a credit (non-speculative), the waiting heads whose port has a free VC with a credit (speculative) and the VCs whose front flit is to be dropped (see `Circuits`_). A drop winner reads its flit at once and requests no output. Every output port then picks one input port. A speculative request is dropped at an output whenever any input VC has a non-speculative request for that output, and a speculative grant is kept only if the same head won its VC in the same cycle. The grant drives ``read_valid`` and ``read_vc`` of the input port and ``st_*`` of the output port. ``port_ready`` is applied after output arbitration, because it arrives late from the link. Besides the binary grant on ``lnc_ovc_if``, the allocator gives each output unit the granted VC and the switch grant as one-hot vectors (``va_vc_hot``, ``st_vc_hot``), built from one-hot fields that are ready before output arbitration, so the late grant selects the credit and ownership update of a VC without a decoder.

A pointer moves only when its winner is served, with one exception: the input switch arbiter also moves past a speculative winner that failed, so a head that keeps losing VC allocation cannot hold back body flits of other VCs.

Kept reads
~~~~~~~~~~

A head read from a normal VC toward a mesh port, on a route that it won by VC allocation, is kept in its input VC until its link has taken it. The allocator raises ``read_keep`` of the VC in the cycle of the read. The input VC then moves the head into its held part instead of freeing the slot, so no credit goes upstream. The verdict comes two cycles after the read, when the flit is at the link, from the link's dead flag in that cycle. The allocator takes these flags on ``link_dead``, which is low for the local port and defaults to low where it is left unconnected, as in the allocator's testbench.

* Flag low: the allocator pulses ``keep_settle``. The head and the flits kept behind it wait for their free in ring order, one credit per cycle, like released flits of a circuit.
* Flag high: the allocator pulses ``keep_recall``. The VC rewinds to the head as for a circuit rewind, the route state is cleared at the same edge and the output VC is given back on ``release_hot`` with the credit counter unchanged. In the next cycle the head shows on ``switch_front`` like any head toward a dead port.

The following table gives exactly which flits are kept and for how long.

===============================================  =========================  ==============================================
Flit read                                        Kept for                   Verdict
===============================================  =========================  ==============================================
head toward a mesh port on a VC-allocated route  two cycles from its read   its link's dead flag two cycles after the read
flit of the same VC read in the next cycle       until that head's verdict  that head's verdict
===============================================  =========================  ==============================================

A flit read in the next cycle that is itself a kept head (the first packet was a single flit) is kept for its own verdict as well, and a recall of the first head brings it back too. Nothing else is kept. Flits read after their head's verdict free their slots at once as before, and a refused one belongs to a worm whose head has left, so it is dropped with the rest of the worm. Flits toward the local port, flits of circuits (which ``lnc_probe`` keeps with ``hold``), drop reads, peeks and notices are never kept. A VC is never read, allocated or bound in the cycle of its recall, and ``switch_front`` stays low while the VC has a kept head, so the probe unit cannot act on a head that is about to come back.

A kept single-flit packet needs one exception to one flit per cycle per VC. The head of the next packet of the same VC waits one cycle when it goes to another port, because a recall would bring it back after it had left there. Body flits, and heads toward the same port, are read in back-to-back cycles. The hop stays at four cycles. A kept head and the flit behind it return their credits two cycles later than flits freed at once, and while the port is read in every cycle the rest of the packet's credits come with the same delay, because the pool frees one slot per cycle. A stream on one VC whose credit loop already needs the VC's whole depth is slowed for the rest of the packet (``circuit_reroute`` shows it as a gap in its blocker).

Output units and credits
------------------------

Each output unit registers the switch grant at the end of cycle 2 (the input port and VC load in every cycle and are read only with the valid bit), selects the granted input in cycle 3, replaces ``sb.vc`` by the output VC and registers the flit. It keeps a credit counter and an advertised depth per output VC, both reset to ``VC_DEPTH`` for normal VCs and ``RVC_DEPTH`` for recovery VCs.

==============  ==================  ===================
Event           Credit counter      Advertised depth
==============  ==================  ===================
switch grant    minus one           unchanged
CREDIT_RETURN   plus one            unchanged
CREDIT_SHRINK   unchanged           minus one
CREDIT_GROW     plus one            plus one
CREDIT_RECALL   held, see below     held, see below
YIELD sent      minus one           minus one
release_hot     unchanged           unchanged
==============  ==================  ===================

A RECALL from the downstream pool is held per VC until the counter holds a credit. In that cycle the output unit takes the credit, lowers the advertised depth and sends a YIELD for the VC on ``answer``, which the link carries back to the pool (one YIELD per cycle, lowest VC first). While a RECALL is held, ``credit_ok`` asks for two credits, so the grant and the YIELD never spend the same one.

``credit_ok``, ``vc_free`` and ``credit_full`` are registered and updated at the grant edge, so back-to-back grants of one VC never exceed its credits. A normal VC is free again once its tail is granted, or once the head that won it gives it back on ``release_hot``, while the downstream buffer may still hold the end of an earlier packet. ``credit_full`` of a VC is set while its counter equals its advertised depth, and ``lnc_probe`` reads it on ``lnc_probe_out_if`` to release a circuit's output VC. The local output unit serves all VCs of both classes, and its ``port_ready`` is always high. A mesh output unit passes the link's ``tx_ready`` as ``port_ready``.

A probe flit takes no credit. While ``send_valid`` is high at an output, the allocator grants nothing there, and in the first cycle in which the link is ready the output unit raises ``send_ready`` and registers the probe. The probe goes into the output register in the next cycle, which the missing grant has left free, with kind SINGLE, poison clear, ``send_head`` in bits 63:0 and zeros above. A waiting probe therefore waits only for the link, whatever the load.

Circuits
--------

``lnc_probe`` drives the controls of each input port on ``lnc_probe_in_if``, and ``lnc_alloc`` and ``lnc_ibuf`` carry them out. A peek, a sink, a notice and the bind of a normal VC are given only for a VC whose front is a switching head, which ``lnc_alloc`` shows on ``switch_front``. A recovery VC can be bound while it is still empty.

==============  ============================================================================================
Control         Effect
==============  ============================================================================================
switch_front    registered, set while a normal VC's front head must switch and the VC is not active, sinking or discarding
peek            the front slot is read without popping it, ahead of the port's switch requests, and ``peek_head`` and ``peek_poison`` follow one cycle after ``peek_grant``
bind_load       the VC becomes active toward ``bind_port`` on ``bind_vc`` without VC allocation, and its flits then use ``bind_vc``'s credits
hold            reads free no slot and return no credit, and the VC shows no front once the held tail is read
release_held    every held slot is freed and its credit returned
rewind          the read position returns to the held head, and the VC's route state is cleared at the same edge
sink_packet     the VC's flits are read and dropped through the tail
discard         every flit at the VC's front is read and dropped while the level is high
notice          the head requests a class 1 normal VC at ``notice_port`` and is replaced in stage 3 by ``notice_head`` as a SINGLE flit that keeps the head's stamp, the output VC is freed as after a tail, and the rest of a multi-flit packet is sunk. A bound head is replaced in the same way and leaves on its bound recovery VC. No VC is requested at a dead ``notice_port``
==============  ============================================================================================

``lnc_alloc`` registers the peek, notice and discard requests of the probe unit before they reach arbitration, so a request is served at the earliest in the cycle after it is raised. A waiting peek masks the port's switch requests for one cycle, so it cannot starve. The peek and notice substitution sit in the router's read tap between ``lnc_ibuf`` and ``lnc_xbar``. The tap registers ``notice_head`` in every cycle and uses it in the cycle after ``notice_sent``, so it holds the head of the grant cycle even when the probe unit changes it in the next cycle.

Waiting age
-----------

A head gains one age step per hop, which ``lnc_route`` adds in stage 1, and one per 16 cycles that it waits at the front of its VC. The allocator counts the waiting time of every front head, and the count restarts when the VC is read or rewound. When a head leaves by a switch read, its step count goes to stage 3 with the read, and the read tap adds it to the head's ``age`` field, saturating at 15. The input unit counts the same steps for its own ``front_prio``, so the class that a head had here is the class it starts with downstream, and a packet that waited long keeps its priority at the next router. A peek shows the head as it was written.

When an output port dies, every active input VC routed to it has the rest of its packet read and dropped through its tail, unless the VC is held or its head is still at the front after a VC grant. A held VC waits for ``lnc_probe`` to rewind it, or to release it and let it drop. A head still at the front switches to a circuit as described in `Allocation`_.

Stamp check
-----------

The router counts mesh cycles from the release of its reset in slices of 2^SLICE_W cycles, as every NI does, and keeps the numbers of the current slice and of the three before it. The read tap compares the stamp of every head of a memory build message (``msg`` below ``MSG_STREAM_DATA``) with these four numbers as it leaves an input VC, and sets the poison bit of a head that matches none. The same check applies to a notice, which carries the stamp of the request it replaces, and to ``peek_poison``, so the probe unit sinks a switching head that has expired by its first peek. The check is four 16-bit equality compares in stage 3, after the slot read and correction, and adds no cycle. Stream packets are never checked. The bound that the check enforces is given in *Architecture*, "Packet lifetime".

Verification
------------

The allocator has its own testbench (``dv/alloc``), in which a model of the input fronts and of the output units drives ``lnc_alloc`` and checks every grant. The router testbench (``dv/router``) places one router at tile (1, 1) of a 4 x 4 mesh. Real ``lnc_link`` instances play the four neighbors, and the testbench acts as the neighbors' output units and input buffers and as the NI. Each source keeps one lane of packets per VC and sends them back to back, single-flit packets included. The scoreboard checks that every packet arrives once, intact, with its head rewritten as specified (an age between the hop's and that plus one step per 16 cycles since the head was sent), in order per input VC and output port, and that no downstream VC overflows.

=======================  ===================================================================================
Test                     What it checks
=======================  ===================================================================================
alloc_random             random fronts, prios, credit delays, port readiness, switching heads and recovery binds
alloc_saturate           the same at full input load with slow credit returns
alloc_fair               equal classes at full load with prompt credits
alloc_priority           four inputs of classes 0 to 3 on one output finish in class order
alloc_group_priority     normal groups of distinct classes ask for one output in the same cycle
router_latency           zero-load head latency of every kind of hop
router_age               a head that waited 200 cycles leaves with its gained age and then overtakes a fresh head at the next router
router_random            random traffic on the normal VCs of all five ports
router_back_to_back      every packet of a port on one VC, half of them single-flit
router_saturate          full input load with slow downstream buffers
router_fault             ``fault_ahead`` marks, and heads held with ``switch_front`` at a port killed in operation
router_circuit_bind      a peek of a switching head, then a normal VC and two recovery VCs bound, one before its flits arrive
router_circuit_hold      a held packet returns no credit until ``release_held``
router_circuit_rewind    a rewound packet shows its head again and leaves whole on a second bind
router_circuit_sink      a sunk packet and a discarded recovery VC leave nothing and return every credit
router_circuit_notice    a three-flit class 0 packet replaced by one notice flit on a class 1 VC
router_circuit_probe     a probe flit sent through a fully loaded output without a credit, and one taken out of stage 1
router_circuit_cut       the rest of a worm dropped when its output link dies
router_circuit_reroute   a head that won a VC without a credit switches when its output link dies, and its VC comes back free
router_circuit_close     an open packet closed by a poisoned tail when its input link dies
router_circuit_late      heads whose link dead flag rises one and two cycles after their switch grant come back, switch and leave whole on a circuit, and a single-flit packet recalled in the same way with a packet to the NI behind it, which leaves exactly once
=======================  ===================================================================================

The router_fault and router_circuit tests replace ``lnc_probe`` by a testbench model (``dv/router/tb_probe_model.sv``), whose controls the test scripts set through ``tb_circuit_pkg``. They capture the output flits instead of scoring them and check the credits that the router returns upstream.

The allocator tests check one-hot grants, grants only to valid and eligible fronts, no grant without credit or readiness, a VC handed out only while free and to a head of its group, speculative grants only beside no non-speculative request, route state that stays fixed inside a packet, class priority, and that every credit and VC comes back after the drain. The testbench binds recovery heads in place of the probe unit, oldest first, to a free recovery VC of their class. Early reuse of normal VCs, recovery binds and speculative grants must each occur. A front flit whose class is below the top ages to the top class after 48 cycles in the testbench, as ``lnc_ibuf`` ages waiting heads, and a test fails when any front flit waits 400 cycles. In alloc_saturate, six of ten VCs are recovery VCs with 4 to 20 cycle credit returns, so heads queue for them, and the bound there is 800 cycles.

The checker modules hold the same rules as concurrent assertions (``lnc_alloc_chk``, ``lnc_alloc_in_chk``, ``lnc_alloc_out_chk``), together with the credit counter range, credit messages for a full VC and the flit presence in cycle 3 (``lnc_xbar_out_chk``), and the head rewrite (``lnc_route_chk``). The circuit rules they check are listed below.

* A switching head is read only by a peek, a drop, a notice or once it is bound.
* No recovery VC is VC-allocated, at an input or at an output.
* A bind comes only for a VC with ``switch_front`` or an idle recovery VC, and it names a recovery VC.
* A switch read of a recovery VC goes to exactly the port and VC of its bind.
* A probe flit is taken only in a cycle without a switch grant at its output, on a recovery VC, and never passes through the switch.
* A probe is never written to the pool, and a flit is written without an input flit only as a poisoned tail after the link died.
* A read is kept only outside a circuit hold and on a normal VC, a recall follows a kept head read two cycles before, and no read, VC grant or bind of the VC comes in the cycle of its recall.

Measured results
----------------

======================================================  =========  ========
Figure                                                  Target     Measured
======================================================  =========  ========
head from a mesh input register to the neighbor's       4 cycles   4 cycles
head from the NI to the link word                       3 cycles   3 cycles
head from a mesh input register to the NI               4 cycles   4 cycles
======================================================  =========  ========
