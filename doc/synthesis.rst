Synthesis
=========

The router is synthesized on its own at the slow corner of the ASAP7 PDK, so that each pipeline stage can be checked against the mesh clock of 1,876 ps. Synthesis reads ``lnc_router`` through ``lnc_router_syn`` (``syn/lnc_router_syn.sv``), a wrapper that turns the interfaces of the local port into plain ports and adds no logic. The link ports are already flat.

Running the router synthesis
----------------------------

Run this from the repository root::

   make synth TOP=lnc_router_syn

The make target takes ``syn/lnc_router_syn.f`` and ``syn/lnc_router.sdc`` for this top. The netlist and reports are written to ``build/synth/lnc_router_syn``. ``tools/README.rst`` lists the reports. The run reads the ASAP7 RVT cells with the SS NLDM libraries and the ``fakeregfile_64x64`` macro, which takes the slot pools. The router is built with its default parameters.

=========  =======
Parameter  Value
=========  =======
FLIT_W     256
NUM_VC     2
NUM_RVC    3
VC_DEPTH   8
RVC_DEPTH  4
=========  =======

Constraints
-----------

``syn/lnc_router.sdc`` reads ``syn/lnc.sdc`` and changes only the delays of the link ports. Every other port keeps the delays of ``syn/lnc.sdc`` (20% of the period on both sides), and reset and fuse inputs stay untimed as set there.

A link word leaves the sender's output register, passes the transmitter's CRC and crosses the wire into the receiver's input register within one mesh cycle. The cycle is split as follows, and both ends of one link add up to exactly one period.

===========================================  =====  =========  ==============================================
Part of the link cycle                       Share  Time (ps)  Constraint
===========================================  =====  =========  ==============================================
Sender, output register to ``link_tx``       70%    1,313      output delay of 563 ps on ``link_tx_*``
Wire between the routers                     20%    375        part of both port delays
Receiver, ``link_rx`` to the input register  10%    188        input delay of 1,688 ps on ``link_rx_*``
===========================================  =====  =========  ==============================================

Pipeline stages
---------------

``syn/lnc_router_syn.stages`` groups the paths by where they start and end, and the run writes the worst path of each group to ``stage_<name>.txt``. Stage 4 is reported at both ends of the link, because the input register of the neighbor closes it.

============  =====================================================  =========================================================
Stage         Paths start at                                         Paths end at
============  =====================================================  =========================================================
1_bw_rc       link input register, receiver sequence, local inject   slot write pins of the RAM, VC ring and front state
2_va_sa       VC front state, allocator state, output unit state     RAM read address, registered grants, credit counters,
                                                                     allocator and VC state, credit return
3_st          RAM read data, registered grants                       output register, error events
4_lt          output register, link transmitter and receiver state   ``link_tx`` ports, transmitter state
4_lt_capture  ``link_rx`` ports                                      link input register
============  =====================================================  =========================================================

Results
-------

The figures below come from ``make synth TOP=lnc_router_syn`` on the committed RTL. The slacks are those of the stage reports. They take the clock as ideal and wires by fan-out, and they leave the buffering of heavy nets to layout, so they are pessimistic on nets that fan out to many registers. The arrival counts from the clock edge and includes the clock-to-output time of the launching register or macro, or the input delay of a port. Levels are the cells between the launching element and the endpoint.

============  ======================================  ==========================================  ============  ======  ==========
Stage         Worst path start                        Worst path end                              Arrival (ps)  Levels  Slack (ps)
============  ======================================  ==========================================  ============  ======  ==========
1_bw_rc       west link input register (``word``)     west input, VC 6 route (``route_port_q``)   1,773         27      +74
2_va_sa       south output credit (``credit_ok_q``)   north input, VC 5 route (``route_port_q``)  2,021         40      -175
3_st          west input slot RAM                     local output register (``out_sb_q``)        1,413         16      +433
4_lt          north link skid count (``skid_count``)  north ``link_tx_word``                      1,306         20      +7
4_lt_capture  north ``link_rx_valid``                 north link input valid (``word_valid``)     1,713         1       +135
============  ======================================  ==========================================  ============  ======  ==========

The synthesis log also estimates the layout of the whole design (wires, clock tree and port buffers). By that estimate the clock is missed by 52 ps, on a stage 2 path from the route state of one VC to that of another.

=====================================  ========
Area                                   Value
=====================================  ========
Cells                                  123,160
Registers                              23,183
Cell area (um\ :sup:`2`)               23,399
``fakeregfile_64x64`` macros           25
Macro area (um\ :sup:`2`)              5,733
=====================================  ========

Each input port holds five macros side by side, because a slot word is 273 bits wide and a macro is 64 bits wide.

Missed stage
------------

Stage 2 misses by 175 ps. The path runs from a registered credit flag through the input and output switch arbiters and the speculation check to the read grant, which fans out to the RAM read address and to the front state of every VC. The worst endpoint is the route state of a VC (``route_port_q``), because synthesis merges the prepared front update back into enable logic behind the read grant. *Known issues* lists the miss.

Two attempts were made on stage 2, with changes that keep the cycle behavior of the router. In the first, the front state of a VC is formed for both outcomes of the read grant, and the grant only selects between them. In the second, the class arbiter (``lnc_prio_rr_arb``) searches one vector in which each class has a segment above its pointer and a segment of all its requests, highest class first, instead of finding the top class and then searching within it. The input register of the link is also captured in every cycle, so that ``rx_valid`` no longer enables all 317 bits.

.. note::

   Before these changes, the same make target gave -171 ps on stage 2 and -286 ps on the link capture, and the layout estimate missed by 122 ps on the link capture path. That run had 125,082 cells, 23,319 registers and 23,066 um\ :sup:`2` of cell area.

What was not run
----------------

* Placement, clock tree synthesis and routing, so the slacks have no real wires or clock skew.
* Hold timing, which synthesis does not time.
* The fast corner.
* Parameter sets other than the default.
* Equivalence of the netlist with the RTL.
