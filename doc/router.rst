Router
======

``lnc_router`` is one five-port mesh router. Each mesh port has an ``lnc_link``, and every input port has an ``lnc_route`` and an ``lnc_ibuf``. One ``lnc_alloc`` allocates VCs and the switch for all ports, and ``lnc_xbar`` holds the crossbar and the five output units. The local port has no link layer, so the network interface writes straight into the local input buffer and reads the local output register.

A head flit takes three cycles in the router and one on the link, so a hop takes four cycles at zero load.

=====  =====  ==================================================================================
Cycle  Stage  Work
=====  =====  ==================================================================================
1      BW/RC  link checks the word, ``lnc_route`` rewrites the head, ``lnc_ibuf`` writes the slot
2      VA/SA  ``lnc_alloc`` allocates VCs and the switch and drives the slot read address
3      ST     slot read and correction, crossbar, output register
4      LT     link word formed from the output register and sent
=====  =====  ==================================================================================

You find the unit files in ``rtl/router/router.f``. For simulation, add ``common_chk.f``, the macro models and the ``_chk`` and ``_bind`` files of every unit, as ``dv/router/tb_lnc_router.f`` does.

Ports
-----

==============================  ============================  =============================================
Port                            Type                          Use
==============================  ============================  =============================================
tile                            in, ``coord_t``               this router's coordinates, static
cfg                             in, ``mesh_cfg_t``            link timeouts and thresholds
fault_map                       in, ``fault_map_t``           dead links here and at the four neighbors
events                          out, ``router_events_t``      one-cycle pulses, registered
link_dead                       out, 4                        link of mesh port N, E, S, W is dead
link_rx_valid, link_rx_word     in, 4 x (1, LINK_W)           words from the neighbors
link_tx_valid, link_tx_word     out, 4 x (1, LINK_W)          words to the neighbors
inject                          ``lnc_flit_if.rx``            flits from the NI into the local input buffer
inject_credit                   ``lnc_credit_if.tx``          credits of the local input buffer, normal VCs
eject                           ``lnc_flit_if.tx``            local output register toward the NI
eject_credit                    ``lnc_credit_if.rx``          credits from the NI for all VCs of both classes
==============================  ============================  =============================================

Route computation
-----------------

``lnc_route`` is combinational. For a head it reads ``la_port`` as the output port here, computes the XY port that the next router will use from the neighbor's coordinates, writes it back into ``la_port`` and increments the age, which saturates at 15. The XY port is computed for all four neighbors in parallel and then selected, so the rewrite is only a multiplexer deep.

The head's ``fault_ahead`` bit is set when the next router's port leads into a link that the neighbor map (``fault_map.neighbor_dead``) shows as dead. ``route_switch`` is raised for a data or notice head on a normal VC when its output port is dead here (``own_dead`` or ``neighbor_router_dead``) or when the head arrives with ``fault_ahead`` set. Probes and flits on recovery VCs never switch. The fault map's ``changed`` flag is kept for the reroute cache.

Allocation
----------

Both allocators are separable, with input arbitration and then output arbitration, and every arbiter is an ``lnc_prio_rr_arb`` on the 2-bit ``front_prio`` class. A higher class always wins, and within a class the arbiter is round-robin.

``lnc_alloc`` keeps the route state of every input VC: idle, or active with its output port and output VC. The state is loaded only from a head at the front of the VC, when that head wins a VC, and is cleared when the tail is granted the switch. A head whose ``front_switch`` is set is not allocated and stays in its VC.

VC allocation. A head competes only with heads that want a VC of the same group at the same output. The groups are class 0 normal, class 0 recovery, class 1 normal and class 1 recovery, and a head on a VC of one group is given a VC of the same group. Every input port has one arbiter per output and group among its waiting heads, every output has one arbiter per group among the input ports, and a last arbiter picks one group, because an output grants at most one VC per cycle. A head requests only while its output has a free VC of its group, and the output prefers a free VC that also has a credit. Because each group keeps its own pointers, grants in a group whose VCs free up often never pass over a head that waits for a scarce recovery VC.

Switch allocation. Every input port picks one VC among the active VCs whose output VC has a credit (non-speculative) and the waiting heads whose port has a free VC with a credit (speculative). Every output port then picks one input port. A speculative request is dropped at an output whenever any input VC has a non-speculative request for that output, and a speculative grant is kept only if the same head won its VC in the same cycle. The grant drives ``read_valid`` and ``read_vc`` of the input port and ``st_*`` of the output port. ``port_ready`` is applied after output arbitration, because it arrives late from the link.

A pointer moves only when its winner is served, with one exception: the input switch arbiter also moves past a speculative winner that failed, so a head that keeps losing VC allocation cannot hold back body flits of other VCs.

Output units and credits
------------------------

Each output unit registers the switch grant at the end of cycle 2, selects the granted input in cycle 3, replaces ``sb.vc`` by the output VC and registers the flit. It keeps a credit counter and an advertised depth per output VC, both reset to ``VC_DEPTH`` for normal VCs and ``RVC_DEPTH`` for recovery VCs.

==============  ==================  ===================
Event           Credit counter      Advertised depth
==============  ==================  ===================
switch grant    minus one           unchanged
CREDIT_RETURN   plus one            unchanged
CREDIT_SHRINK   unchanged           minus one
CREDIT_GROW     plus one            plus one
==============  ==================  ===================

``credit_ok`` and ``vc_free`` are registered and updated at the grant edge, so back-to-back grants of one VC never exceed its credits. A normal VC is free again once its tail is granted, while the downstream buffer may still hold the end of that packet. A recovery VC is free only after its tail is granted and its counter is back at the depth. The local output unit serves all VCs of both classes, and its ``port_ready`` is always high. A mesh output unit passes the link's ``tx_ready`` as ``port_ready``.

Verification
------------

The allocator has its own testbench (``dv/alloc``), in which a model of the input fronts and of the output units drives ``lnc_alloc`` and checks every grant. The router testbench (``dv/router``) places one router at tile (1, 1) of a 4 x 4 mesh. Real ``lnc_link`` instances play the four neighbors, and the testbench acts as the neighbors' output units and input buffers and as the NI. Each source keeps one lane of packets per VC and sends them back to back, single-flit packets included. The scoreboard checks that every packet arrives once, intact, with its head rewritten as specified, in order per input VC and output port, and that no downstream VC overflows.

=====================  ===================================================================================
Test                   What it checks
=====================  ===================================================================================
alloc_random           random fronts, prios, credit delays, port readiness and switching heads
alloc_saturate         the same at full input load with slow credit returns
alloc_fair             equal classes at full load with prompt credits
alloc_priority         four inputs of classes 0 to 3 on one output finish in class order
router_latency         zero-load head latency of every kind of hop
router_random          random traffic on all five ports, including recovery VCs
router_back_to_back    every packet of a port on one VC, half of them single-flit
router_saturate        full input load with slow downstream buffers
router_fault           ``fault_ahead`` marks, and heads held at a dead port while other traffic flows
=====================  ===================================================================================

The allocator tests check one-hot grants, grants only to valid and eligible fronts, no grant without credit or readiness, a VC handed out only while free and to a head of its group, speculative grants only beside no non-speculative request, route state that stays fixed inside a packet, class priority, and that every credit and VC comes back after the drain. Early reuse of normal VCs, recovery grants and speculative grants must each occur. A front flit whose class is below the top ages to the top class after 48 cycles in the testbench, as ``lnc_ibuf`` ages waiting heads, and a test fails when any front flit waits 400 cycles. In alloc_saturate, six of ten VCs are recovery VCs with 4 to 20 cycle credit returns, so heads queue for them, and the bound there is 800 cycles.

The checker modules hold the same rules as concurrent assertions (``lnc_alloc_chk``, ``lnc_alloc_in_chk``, ``lnc_alloc_out_chk``), together with the credit counter range, credit messages for a full VC and the flit presence in cycle 3 (``lnc_xbar_out_chk``), and the head rewrite (``lnc_route_chk``).

Measured results
----------------

======================================================  =========  ========
Figure                                                  Target     Measured
======================================================  =========  ========
head from a mesh input register to the neighbor's       4 cycles   4 cycles
head from the NI to the link word                       3 cycles   3 cycles
head from a mesh input register to the NI               4 cycles   4 cycles
======================================================  =========  ========
