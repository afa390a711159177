Synthesis
=========

The router, the NI and the memory build tile are each synthesized at the slow corner of the ASAP7 PDK, so that each pipeline stage can be checked against the mesh clock of 1,876 ps or the tile clock of 2,500 ps. Synthesis reads ``lnc_router`` through ``lnc_router_syn`` (``syn/lnc_router_syn.sv``), a wrapper that turns the interfaces of the local port into plain ports and adds no logic. The link ports are already flat.

Running the router synthesis
----------------------------

Run this from the repository root::

   make synth TOP=lnc_router_syn

The make target takes ``syn/lnc_router_syn.f`` and ``syn/lnc_router.sdc`` for this top. The netlist and reports are written to ``build/synth/lnc_router_syn``. ``tools/README.rst`` lists the reports. The run reads the ASAP7 RVT cells with the SS NLDM libraries and the ``fakeregfile_64x64`` macro, which takes the slot pools. The router is built with its default parameters.

Every top is built flat, and modules that are placed several times are no exception. In a design as large as a tile, synthesis would otherwise build each repeated module (the input buffers, the links, the NI's crossing FIFOs) once, against time budgets at its ports, and optimize nothing across those borders. ``tools/README.rst`` gives the setting and the check that goes with it.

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

``syn/lnc_router_syn.stages`` groups the paths by where they start and end, and the run writes the worst path of each group to ``stage_<name>.txt``. A line without ``->`` takes every path into its ends. Stage 4 is reported at both ends of the link, because the input register of the neighbor closes it. The groups that begin with 5 hold the paths of the link layer, the slot pool, the probe unit, the buffer test and the fault manager that no pipeline stage holds.

============  ========================================================  ========================================================
Stage         Paths start at                                            Paths end at
============  ========================================================  ========================================================
1_bw_rc       link input register, receiver sequence, link dead flag,   slot write pins of the RAM, slot sideband, route state,
              route state, local inject                                 pool, VC ring and front state
2_va_sa       VC front state, allocator state, probe unit, output unit  RAM read address, registered grants and read, notice and
              state                                                     peek taps, probe flit register, credit counters,
                                                                        allocator, VC and pool state
3_st          RAM read data, registered grants and read, notice tap,    output register, error events
              probe flit register
4_lt          output register, link transmitter and receiver state      ``link_tx`` ports, transmitter state
4_lt_capture  ``link_rx`` ports                                         link input register
5_link        link layer state                                          credit return, error and silence monitors
5_pool        pool state                                                pool state, VC ring and front state
5_probe       any register or port                                      probe unit
5_bist        any register or port                                      buffer test, raw slot read, port failure
5_fmgr        fault manager, fault map among it                         any register or RAM
============  ========================================================  ========================================================

Results
-------

The figures below come from ``make synth TOP=lnc_router_syn`` on the router with the probe unit, the buffer test and the fault manager. The slacks are those of the stage reports. They take the clock as ideal and wires by fan-out, and they leave the buffering of heavy nets to layout, so they are pessimistic on nets that fan out to many registers. The arrival counts from the clock edge and includes the clock-to-output time of the launching register or macro, or the input delay of a port. Levels are the cells between the launching element and the endpoint.

============  ======================================  ===========================================  ============  ======  ==========
Stage         Worst path start                        Worst path end                               Arrival (ps)  Levels  Slack (ps)
============  ======================================  ===========================================  ============  ======  ==========
1_bw_rc       link input register (``word``)          input VC read pointer (``read_q``)           2,107         32      -261
2_va_sa       input VC age (``age_q``)                input VC release state (``releasing_q``)     2,135         47      -289
3_st          slot RAM                                output register (``out_data_q``)             1,623         22      +223
4_lt          link dead flag (``dead``)               ``link_tx_word``                             1,142         19      +171
4_lt_capture  ``link_rx_valid``                       link input valid (``word_valid``)            1,713         1       +135
5_link        credit queue (``pending``)              credit queue (``pending``)                   1,835         31      +11
5_pool        pool lending VC (``target_vc_q``)       pool lending slot (``target_slot_q``)        1,931         29      -65
5_probe       probe record stage (``s2_rec``)         probe claim timer (``claim_timer``)          2,370         41      -523
5_bist        input VC age (``age_q``)                raw access (``access_read_q``)               1,889         40      -43
5_fmgr        fault map (``map_q``)                   probe stage 1 (``s1_id``)                    1,570         36      +295
============  ======================================  ===========================================  ============  ======  ==========

By the layout estimate in the synthesis log the clock is missed by 63 ps, on a path from the link's input register to the probe unit's stage 1 (``s1_id``). The router has 339,892 cells, 54,497 registers and 52,308 um\ :sup:`2` of area with its 25 ``fakeregfile_64x64`` macros. Each input port holds five macros side by side, because a slot word is 273 bits wide and a macro is 64 bits wide. Most of the registers are the circuit records and the slot sideband, which is stored three times in flops.

A later run of ``make synth TOP=lnc_router_syn``, with the reroute of heads at a dying port, the launch tag and K carried by the probe, and the credit check of cut worms in the router, gave these worst slacks before placement: stage 1 +36, stage 2 -212 (the slot RAM read address), stage 3 +187, stage 4 +165, link +5, slot pool -66, probe unit -421 (the claim timers), buffer test +46 and fault manager +72 ps. The router then has 347,175 cells, 55,744 registers and 53,347 um\ :sup:`2`, and the layout estimate misses the clock by 112 ps on a path from the link's input register to the probe unit's stage 1. The figures vary by some tens of picoseconds from run to run, and the table above keeps the earlier run's paths.

The latest run of ``make synth TOP=lnc_router_syn``, the first with every repeated module built flat, gives stage 1 -237, stage 2 -165 (the allocator's notice flag to an input buffer's room flag), stage 3 +137, stage 4 +178, link -43, slot pool +26, probe unit -557, buffer test +63 and fault manager +154 ps before placement. The router has 343,523 cells, 55,766 registers and 52,996 um\ :sup:`2`, and the layout estimate misses the clock by 66 ps on the path from the link's input register to the probe unit's stage 1. Against a run of the same RTL without the flat build of repeated modules (-72 ps by the estimate), the groups moved by up to 175 ps in either direction and the estimate by 6 ps.

The run of ``make synth TOP=lnc_router_syn`` on the tree with the registered limit crossing, the read release and ring insert changes, the probe unit's arrival-first stage 1 and read stage, and the packet lifetime check gives stage 1 -249 (at an input VC's priority register, ``prio_q``), stage 2 -287 (an input VC's room flag), stage 3 +138, stage 4 +174, link +23, slot pool -211, probe unit -289 (a link's input register to the probe unit's stage 1, ``s1_id``), buffer test -14 and fault manager +131 ps. The layout estimate misses by 204 ps on the probe unit's path. The router has 345,275 cells and 55,717 registers. The same run gives the memory build tile (``make synth TOP=lnc_tile_axi_syn``) a layout estimate of -408 ps with ideal clocks and -278 ps with clock trees, with the probe unit at -459, stage 2 at -336, the buffer test at -118, the tag table at -80 and the NI's delivery at -172 ps, and the register block's ``irq`` at +291. The stream build tile (``make synth TOP=lnc_tile_axis_syn``) misses its layout estimate by 231 ps, with the probe unit at -373, stage 2 at -280, the register block's counters at -199 and the sender's channel state at -186 ps. The NI alone (``make synth TOP=lnc_axi_ni_syn``) meets the layout estimate with 24 ps to spare, and its worst stage is the target at -1 ps. The figures of the runs of each change alone, in the next sections, differ by up to about 350 ps from these, as earlier runs did after small changes.

Missed stages
-------------

Stage 2 misses by 289 ps. It was redesigned after two attempts that kept its structure (-175 ps before the probe unit was added). The class arbiter (``lnc_prio_rr_arb``) no longer searches its requests: it works out from the classes and pointers which input goes before which, so a grant is one AND across the requests, and it gives the grant's class. The output units take the VC and switch grants as one-hot vectors, the grant registers and the notice head load every cycle instead of on the late grant, and an idle VC loads its offered route in advance, so that the grant only sets its active bit. These changes took the stage from -254 to -187 ps with the other units unchanged, and the allocator's own endpoints are now at -170 to -226 ps. The worst endpoints are in the input buffer's VC state, which the late switch grant still drives. A trial in which the slot RAM read address is taken from the input arbiter's winner, so that the output grant only validates the read in stage 3, brought the RAM address to +143 ps. It needs a read-request signal in ``lnc_ivc_if`` and the input buffer's VC advance applied from a registered grant, which were not made.

Stage 1 missed by 261 ps, where the late flit valid reached the VC ring pointers through an insert's link choice. It met the clock in the run of that change alone (`Register block, read release and stage 1`_), and missed by 249 ps at an input VC's priority register in the run of the whole tree above. The sideband write, which missed by 538 ps before, is now made one cycle after its flit from a register. The probe unit misses by 202 ps on paths that the allocator's late notice grant starts (`Probe unit stages and slot pool credit`_), and its own pipeline no longer holds the worst path. The slot pool's worst path runs from its credit register through the input buffer and the route unit, and the buffer test misses into its raw access, where the allocator's read grant arrives late. The fault map reaches the allocator through a registered dead-port mask, and the link monitor counts registered error pulses, which closes both of their earlier misses. The fault manager's later miss at its reset values is closed as given in `Fault manager and buffer test`_. *Known issues* lists the misses.

Network interface
-----------------

The NI is synthesized on its own through ``lnc_axi_ni_syn`` (``syn/lnc_axi_ni_syn.sv``) with ``make synth TOP=lnc_axi_ni_syn``, which takes ``syn/lnc_axi_ni_syn.f`` and ``syn/lnc_ni.sdc``. ``lnc_axi_ni`` takes its AXI ports as ``lnc_axi_if`` interfaces, so the wrapper binds its flat ports to two interface instances through ``lnc_axi_flat_to_if`` and ``lnc_axi_if_to_flat``, the adapters the tile uses, and adds no logic. The mesh clock is 1,876 ps and the tile clock 2,500 ps, asynchronous. ``syn/lnc_ni.sdc`` does not cut the two clocks as asynchronous groups. Every path between the domains, in both directions, gets the shorter period (1,876 ps) as a maximum delay instead, so the Gray pointers and the FIFO entries are timed. A Gray pointer is read one bit change at a time only while the skew between its bits stays below a period of the clock that launches it, and the mesh clock launches pointers toward the tile side too. The same bound is in every SDC of the project, the default ``syn/lnc.sdc`` included.

==============  ==========================================================  ============  ======  ==========
Stage           Worst path                                                  Arrival (ps)  Levels  Slack (ps)
==============  ==========================================================  ============  ======  ==========
mesh_inject     read request stage to ``inject.data``                       1,560         22      +306
mesh_eject      ejection count to the RAM read address                      1,467         22      +359
mesh_deliver    slot walk (``walk_pending``) to the refusal FIFO            1,879         25      -14
tile_tags       AR stage to the pending flags of the tag table              2,287         27      +184
tile_initiator  release state (``active``) to the burst in progress         2,337         32      +152
tile_target     command FIFO through the read buffer check to its count     2,476         37      -7
cross_gray      read Gray pointer to the first flop                         101           2       +1,745
cross_data      crossing FIFO entry to the request state                    1,539         24      +931
==============  ==========================================================  ============  ======  ==========

The layout estimate of the whole NI meets 1,876 ps with 7 ps to spare. The two small misses are within the run-to-run spread of a few tens of picoseconds, and synthesis trades the spare time of such paths for area because the estimate meets. The NI has 106,734 cells, 27,072 registers and 27,944 um\ :sup:`2`, of which 12,154 um\ :sup:`2` are 53 ``fakeregfile_64x64`` macros.

Every RAM address on the tile side now leaves a register. Before, the initiator's reorder buffer and the target's read buffer added a base and a beat count in front of the macros, and the adder drove 16 macro pins without buffers (-545 ps in the initiator, -1,707 ps in the target). The changes are listed below. Each keeps the cycle behavior at the ports, and ``top_ni_latency`` prints the same figures as before.

* The write address of the reorder buffer (``lnc_axi_ni_resp_unpack``) and the read addresses of the reorder buffer (``lnc_axi_ni_release``) and the read buffer (``lnc_axi_ni_resp_pack``) are loaded with the base and then stepped by one in a register of their own.
* The target registers each R beat and its write address for one cycle before the read buffer, because the address depends on the beat's ID. The completion is still queued when the last beat arrives. The packer reads a burst no earlier than two cycles later, so it never reads a beat before it is written, and ``lnc_axi_ni_rob_chk`` checks that no buffer word is read in the cycle it is written.
* The release unit holds the tag in progress one-hot, so the arbiter's request mask needs no decoder.

The injection unit selects the granted source with an OR over the one-hot grant and finds a VC by comparing indices, so every array index is in range for any VC count, and synthesis gives no warning of a read past an array's end in the NI.

Memory build tile
-----------------

The tile (router, NI, registers and reset synchronizers) is synthesized through ``lnc_tile_axi_syn`` (``syn/lnc_tile_axi_syn.sv``) with this command::

   make synth TOP=lnc_tile_axi_syn

It takes ``syn/lnc_tile_axi_syn.f`` and ``syn/lnc_tile_axi.sdc``. The tile has flat AXI ports, so the wrapper only places it as ``u_tile``, where the stage file expects it, and adds no logic. The coordinate is a port, so one netlist serves every position in the mesh. The tile is built with the router's default parameters.

``syn/lnc_tile_axi.sdc`` stands alone and does not read ``syn/lnc.sdc``, because that file cuts the two clocks as asynchronous groups. The crossings are bounded as in the NI, and this bound also covers the register block's crossings.

========================================  ========  ==========================================================
Ports or paths                            Clock     Constraint
========================================  ========  ==========================================================
``s_axi_*``, ``m_axi_*``, ``s_apb_*``     tile      20% of 2,500 ps as input and output delay
and ``irq``
``link_rx_*``                             mesh      input delay of 1,688 ps, as for the router
``link_tx_*``                             mesh      output delay of 563 ps, as for the router
``tile`` and ``fuse_*``                   none      untimed, because they are fixed while the tile runs
``rst_mesh_n`` and ``rst_tile_n``         none      untimed before placement
tile to mesh                              mesh      maximum delay of 1,876 ps
mesh to tile                              tile      maximum delay of 2,500 ps
========================================  ========  ==========================================================

``syn/lnc_tile_axi_syn.stages`` holds the router's stages, the NI's stages and one stage for the register block (``regs``, every path into it). The router's stages end where they end in the router's own run. Stage 1 also starts at the NI's injection register, ``mesh_eject`` starts at any router register, and ``5_fmgr`` ends at any register of the tile.

The figures below come from ``make synth TOP=lnc_tile_axi_syn`` on the tile with ``lnc_tile_core`` (router, registers and reset synchronizers) and the NI, built flat. They are taken and counted as for the router.

============== ====== ========================================================== ============ ====== ==========
Stage          Clock  Worst path                                                 Arrival (ps) Levels Slack (ps)
============== ====== ========================================================== ============ ====== ==========
1_bw_rc        mesh   link input register to a VC ring (``read_q``)              1,821        30     +44
2_va_sa        mesh   output credit (``credit_ok_q``) to a VC ring (``count_q``) 2,041        47     -195
3_st           mesh   slot RAM to the output register                            1,668        25     +178
4_lt           mesh   transmitter skid pointer (``skid_read``) to                1,158        18     +155
                      ``link_tx_word``
4_lt_capture   mesh   ``link_rx_valid`` to the link input register               1,713        1      +134
5_link         mesh   error bucket timer to the error count                      1,737        28     +109
5_pool         mesh   pool sequence (``seq_q``) to the slot state                1,857        14     -10
5_probe        mesh   probe record stage (``s2_rec``) to the probe output        2,266        37     -420
5_bist         mesh   output credit to the raw read request                      1,843        43     +3
5_fmgr         mesh   fault map (``map_q``) to a notice head of the probe switch 1,736        31     +111
regs           mesh   event count (``count_q``) to the interrupt flop            1,956        36     -110
mesh_inject    mesh   write request stage to an injection credit count           1,904        32     -57
mesh_eject     mesh   ejection queue read index to its count                     1,473        22     +373
mesh_deliver   mesh   slot walk (``walk_pending``) to the refusal FIFO           1,839        23     +26
tile_tags      tile   AR stage to a response entry of the tag table              2,510        26     -40
tile_initiator tile   release state (``active``) to the read arbiter's pointer   2,547        26     -58
tile_target    tile   command FIFO read index to its count                       2,332        22     +138
cross_gray     both   write Gray pointer to the first flop                       110          1      +1,736
cross_data     both   crossing FIFO entry to the request state                   1,584        24     +886
============== ====== ========================================================== ============ ====== ==========

=====================================  ========
Area                                   Value
=====================================  ========
Cells                                  460,188
Registers                              83,640
Cell area (um\ :sup:`2`)               82,164
``fakeregfile_64x64`` macros           78
Macro area (um\ :sup:`2`)              17,887
=====================================  ========

By the layout estimate in the synthesis log the mesh clock is missed by 75 ps, on the path from a link's input register to the probe unit's stage 1 that is also the worst path of the router's own run. Timed with ideal clocks, the same netlist misses by 202 ps. Before placement the probe unit misses inside its own pipeline as in the router's run, and the register block misses by 110 ps from an event count through the limit compare to the interrupt flop. The run took 336 s of processor time and 1.8 GB.

Router paths in the tile
------------------------

Earlier tile runs missed the mesh clock by 896 ps (memory build) and 957 ps (stream build) by the layout estimate, on paths from the allocator's notice flag or dead-port mask to an input buffer's room flag, while the router alone missed by 112 ps. Runs of both tops on one tree, before the change described below, repeated this (-896 ps against -72 ps), with stage 2 at -1,201 ps in the tile against -285 ps in the router. The tile's stage 2 path had 76 levels and ended in a ripple compare of the VC count, where the router's had 45.

The inputs of the two runs are the same apart from the design around the router. Both read the same libraries and macros, with the same cell restrictions and effort, and neither constraint file sets a transition or fan-out limit. The path starts and ends in the router and crosses no port of the router's run. The NI's side of the local port is registered in both directions (the injection register and the registered ejection credit), and the configuration comes from a register of the register block, so no path leaves the router and comes back through the NI or the register block. The port delays of the router's run, the tile clock and the bounds on the crossings therefore do not reach it. In the tile the router's reset comes from the reset synchronizer and is timed, but no path from the synchronizer is among the 200 worst endpoints.

The build differed. The tile is large enough that synthesis built the five input buffers, the four links and the NI's crossing FIFOs and reorder buffer each once, apart from the rest, against time budgets at their ports. The allocator reaches an input buffer's room flag across such a border, and nothing was optimized across it. The whole then missed the mesh clock by more than 15%, after which synthesis aims at the period it can reach and gives up spare time for area on every mesh path, so every router group came out several hundred picoseconds worse. The register block's event counter to ``irq`` did not cause this. In that run it was at -377 ps against -1,201 ps on the room flag, and with the flat build alone, the register block unchanged, the tile's estimate comes to -75 ps. Every top is now built flat (see the start of this page).

The table gives the worst slack of each router group in each run, before placement, in picoseconds, with the groups of the stage files described above. The last row is the layout estimate of the whole run. The stream build tile still misses the mesh clock by just over 15% (see below), so its groups are still traded for area.

=============== ===================================== ===================================== ======================================
Stage           ``make synth TOP=lnc_router_syn``     ``make synth TOP=lnc_tile_axi_syn``   ``make synth TOP=lnc_tile_axis_syn``
=============== ===================================== ===================================== ======================================
1_bw_rc         -237                                  +44                                   -271
2_va_sa         -165                                  -195                                  -373
3_st            +137                                  +178                                  +171
4_lt            +178                                  +155                                  +79
4_lt_capture    +135                                  +134                                  +135
5_link          -43                                   +109                                  -1
5_pool          +26                                   -10                                   -66
5_probe         -557                                  -420                                  -558
5_bist          +63                                   +3                                    -159
5_fmgr          +154                                  +111                                  +64
Layout estimate -66                                   -75                                   -292
=============== ===================================== ===================================== ======================================

Inside the memory build tile no router group is worse than in the router's own run by more than 60 ps (the buffer test), several come out better, and the estimates differ by 9 ps. Between two builds of the same RTL the router's own groups moved by up to 175 ps, so differences of that size carry no meaning. The NI's stages also come closer to the NI's own run (``tile_initiator`` -58 ps against +152 ps, ``mesh_deliver`` +26 ps against -14 ps). The worst tile-domain path of that run was the release of a completed read, a round-robin choice among 64 tags and the read of the chosen tag's entry within one tile cycle. The choice is now made a cycle ahead (`Register block, read release and stage 1`_).

Stream build tile
-----------------

The stream tile is synthesized through ``lnc_tile_axis_syn`` (``syn/lnc_tile_axis_syn.sv``) with ``make synth TOP=lnc_tile_axis_syn``, which takes ``syn/lnc_tile_axis_syn.f`` and ``syn/lnc_tile_axis.sdc``. The wrapper places ``lnc_tile_axis`` as ``u_tile`` and adds no logic. The constraints are those of the memory build tile, with the ``s_axis_*`` and ``m_axis_*`` ports in the tile clock's place of the AXI ports. ``syn/lnc_tile_axis_syn.stages`` holds the router's stages of the memory build tile, the stream NI's stages and ``regs``.

The figures below come from ``make synth TOP=lnc_tile_axis_syn`` with the default parameters (four channels), built flat. The run took 277 s of processor time and 1.6 GB.

============== ====== ============================================================ ============ ====== ==========
Stage          Clock  Worst path                                                   Arrival (ps) Levels Slack (ps)
============== ====== ============================================================ ============ ====== ==========
1_bw_rc        mesh   link input register to a VC ring (``read_q``)                2,136        37     -271
2_va_sa        mesh   VC priority (``prio_q``) to a VC ring (``room_q``)           2,219        58     -373
3_st           mesh   slot RAM to the output register                              1,675        22     +171
4_lt           mesh   transmitter skid count to ``link_tx_word``                   1,234        20     +79
4_lt_capture   mesh   ``link_rx_valid`` to the link input register                 1,713        1      +135
5_link         mesh   error bucket timer to the error count                        1,847        29     -1
5_pool         mesh   pool credit (``credit_q``) to a VC ring (``read_q``)         1,931        30     -66
5_probe        mesh   probe record stage (``s2_rec``) to a probe record            2,404        44     -558
5_bist         mesh   VC priority to the raw read request                          2,005        51     -159
5_fmgr         mesh   fault map (``map_q``) to a notice head of the probe switch   1,782        27     +64
regs           both   APB address (``xfer_addr``) through a channel counter clear  2,210        41     -364
                      and its limit compare to the interrupt flop
mesh_inject    mesh   injection credit to ``inject.data``                          1,441        18     +425
mesh_eject     mesh   ejection arbitration (``active``) to a queue count           1,354        18     +493
mesh_deliver   mesh   ejection queue read index to the receiver's drop backlog     2,015        29     -169
mesh_channels  mesh   the same path as ``mesh_deliver``                            2,015        29     -169
tile_stream    tile   ``s_axis_tid`` to the send crossing's write pointer          1,942        13     +528
cross_gray     both   read Gray pointer to the first flop                          109          1      +1,737
cross_data     both   send crossing entry to the sender's descriptor index         1,635        22     +230
============== ====== ============================================================ ============ ====== ==========

=====================================  ========
Area                                   Value
=====================================  ========
Cells                                  383,150
Registers                              64,581
Cell area (um\ :sup:`2`)               60,724
``fakeregfile_64x64`` macros           34
Macro area (um\ :sup:`2`)              7,797
=====================================  ========

By the layout estimate in the synthesis log the mesh clock is missed by 292 ps, on the path from a link's input register to the probe unit's stage 1 that the router's own run misses by 66 ps. A run on the same tree before the flat build missed by 786 ps. The miss is just over 15% of the period, so synthesis still trades spare time for area on the mesh paths of this tile, and its router groups are up to 222 ps worse than in the router's own run (the buffer test). The register block misses by 364 ps on a path from the APB address of the crossing through the clear of a channel counter and its limit compare to the interrupt flop, and the stream NI's receiver by 169 ps. The limit compare no longer lies on that path (`Register block, read release and stage 1`_). Every tile-clock path meets 2,500 ps.

Register block, read release and stage 1
----------------------------------------

Three paths were redesigned against the clock, and each top was synthesized on one tree before the changes and again after them. The tables give every group's worst slack before placement from those runs, in picoseconds. The "after" runs hold all three changes together, so a top's groups outside the changed units show only the run-to-run spread (up to about 350 ps, as ``tools/README.rst`` notes).

The register block found a counter's limit crossing from the counter's next value, so the path to the interrupt flop ran from the event inputs through a 32-bit adder and two 32-bit compares, and in the stream build from the APB address through a channel counter's clear. Each counter now keeps a flag that it was below CNT_THRESHOLD, and the block keeps the threshold of the cycle before. A crossing is the flag together with a compare of the count against that copy, so both compares start at registers and COUNTER_LIMIT, and with it ``irq``, follows the crossing one mesh cycle later (*Interface*, CNT_THRESHOLD). The read multiplexer, which synthesis had built as one select after another from the APB address, is now an OR of the matched words. The counter step adds the carry of its three low bits to the upper bits through a prefix AND, because synthesis built the plain sum as a ripple once the limit compare was off the path.

The read release chose among the 64 tags and read the chosen tag's entry in one tile cycle, and the grant's OR then enabled every register of the burst in progress. The arbiter now loads a next-tag register while the burst before it is sent, and the tag table is read from that register. The burst in progress loads from the table in the cycle its predecessor's last beat issues, and the arbiter chooses again in that cycle, so bursts of different IDs follow each other without an idle cycle. Two cycle counts change at ``s_axi``. A read that finds the release idle gives its first R beat one tile cycle later, and a read that follows one of the same ARID waits two tile cycles after its predecessor's last beat instead of one, because the tag table makes it ready only once that beat is released. The NI-to-NI latency of ``top_ni_latency`` is measured inside the mesh and does not change. The write response release tests its requests instead of its arbiter's grant, which gives the same result one OR earlier.

In stage 1 an insert of a slot into a VC ring linked the new entry after the write entry when a flit was written in the same cycle and before it otherwise, so the late flit valid chose the ring links and the read and free pointers that follow them. The new entry is now always linked just before the write entry (*Input slot pool*, Return). A flit written in the same cycle goes to the new entry's slot, and only the write pointer and the entry's occupancy wait for the valid. The hop stays at four cycles.

The ``regs`` group shows only its worst path, so the tile stage files now also hold ``regs_irq`` (paths into the interrupt flop and INT_STATUS) and ``regs_read`` (the APB read data into the crossing), and the stage files of the NI and the memory build tile hold ``tile_release`` (every path into the release). They were added after the runs below, which report none of them.

The router was run with ``make synth TOP=lnc_router_syn``. Stage 1 now meets the clock, and its worst path runs from the link's input register to a VC's priority (``prio_q``) through the front state. Before, it ended in a VC's read pointer (``read_q``).

===============  =======  =======
Group            Before   After
===============  =======  =======
1_bw_rc          -57      +107
2_va_sa          -273     -183
3_st             +143     +168
4_lt             +111     +204
4_lt_capture     +135     +134
5_bist           -38      +41
5_fmgr           +80      +28
5_link           +183     +200
5_pool           -37      +77
5_probe          -453     -371
Layout estimate  -108     -109
Cells            348,040  346,813
===============  =======  =======

The memory build tile was run with ``make synth TOP=lnc_tile_axi_syn``. Before, the ``regs`` group's worst path ran from an event count through the limit compare to INT_STATUS, and after it is a counter's own step. The ``tile_initiator`` group ends in the read release's arbiter after the change, on the arbiter's own path from the tag table's ready flags through the grant to its pointer.

===============  ============================  =========================
Group            Before                        After
===============  ============================  =========================
1_bw_rc          -23                           +36
2_va_sa          -378                          -281
3_st             +206                          +236
4_lt             +96                           +184
4_lt_capture     +133                          +134
5_bist           -183                          -89
5_fmgr           -30                           +67
5_link           +14                           +150
5_pool           -213                          +17
5_probe          -518                          -294
cross_data       +861                          +888
cross_gray       +1,736                        +1,736
mesh_deliver     -36                           +7
mesh_eject       +295                          +334
mesh_inject      +144                          +131
regs             -179                          +56
tile_initiator   +12                           -26
tile_tags        +60                           +60
tile_target      +125                          +151
Layout estimate  -446 (-187 with clock trees)  -172 (0 with clock trees)
Cells            465,126                       461,155
===============  ============================  =========================

The stream build tile was run with ``make synth TOP=lnc_tile_axis_syn``. Before, the ``regs`` group's worst path was the read multiplexer from the APB address into the crossing's read data. After, it is a counter's own step.

===============  =======  =======
Group            Before   After
===============  =======  =======
1_bw_rc          +3       +97
2_va_sa          -410     -257
3_st             +150     +208
4_lt             +175     +187
4_lt_capture     +135     +135
5_bist           -180     -90
5_fmgr           +2       +95
5_link           +10      +28
5_pool           +41      +99
5_probe          -453     -452
cross_data       +0.7     -61
cross_gray       +1,737   +1,737
mesh_channels    -154     -229
mesh_deliver     -154     -122
mesh_eject       +351     +387
mesh_inject      +582     +437
regs             -230     -0.5
tile_stream      +1,079   +742
Layout estimate  -122     -128
Cells            388,322  384,842
===============  =======  =======

The NI was run with ``make synth TOP=lnc_axi_ni_syn``. Before, the read release reached -88 ps into the registers of the burst in progress. After, the worst release path is the write response arbiter's own (-65 ps), from the tag table's ready flags through the grant to its pointer, which the change did not touch. The ``tile_initiator`` group's worst path before was the reorder buffer's used count (-96 ps).

===============  =======  =======
Group            Before   After
===============  =======  =======
cross_data       +874     +926
cross_gray       +1,745   +1,745
mesh_deliver     +113     +15
mesh_eject       +334     +281
mesh_inject      +75      +82
tile_initiator   -96      -65
tile_tags        +39      +108
tile_target      +24      +44
Layout estimate  +17      +6
Cells            109,444  108,605
===============  =======  =======

Probe unit stages and slot pool credit
--------------------------------------

Six changes were made against the misses of the probe unit and the slot pool. The router was synthesized with ``make synth TOP=lnc_router_syn`` after each step, on one tree that gained them in turn, and the table gives every group's worst slack before placement and the layout estimate, in picoseconds.

#. Stage 1 encoded the picked entry with a loop that kept the last match, and synthesis built it as a chain through all 74 entries, behind the link's CRC check and the arrival decode. Each arbiter's one-hot grant is now turned into the entry index and the event kind by an OR per bit, and the arrival-first rule chooses between the two results at the end.
#. The probe unit registers its coordinate. Before, the input delay of the ``tile`` port (20% of the period) reached the destination compares of stage 4.
#. The slot pool encoded its granted free with a loop over the VCs, behind the allocator's late read grant. The waiting free and the read's free are now encoded apart, each by an OR per bit, and the credit register chooses between them at the end.
#. Stage 3 registers the view, the record as the event sees it (*Probe unit*, Pipeline). Stage 4 no longer starts with a choice by the event kind among the probe head, the context head and the record, ahead of the owner compares and the search.
#. A switch port loads its offered notice whenever none is offered, so the allocator's late send reaches the offer's valid flag and no longer the load enable of the whole notice head.
#. A context whose offered notice loses its port now moves to ``CTX_DECERR`` and starts the notice circuit from there a cycle later, so the late send reaches the context's state and no longer the load enable of its head.

Steps 2 and 3 were run together, and so were step 5 and the split of ``lnc_probe`` into its stage modules (``lnc_probe_pick``, ``lnc_probe_locate`` and ``lnc_probe_read``), which changes no logic. The run of step 4 also holds the shared packet start of the switch context, which changes no logic either.

===============  =======  =======  ==========  =======  =======  ==========
Group            Before   Step 1   Steps 2     Step 4   Step 5   Step 6
                                   and 3
===============  =======  =======  ==========  =======  =======  ==========
1_bw_rc          -249     +61      -189        +128     +71      -118
2_va_sa          -287     -242     -279        -212     -273     -356
3_st             +138     +132     +159        +170     +230     +93
4_lt             +174     +235     +206        +241     +190     +210
4_lt_capture     +134     +135     +135        +135     +135     +135
5_bist           -14      -29      +30         +49      -33      -108
5_fmgr           +131     +107     +111        +109     +76      +132
5_link           +23      +62      +70         +28      +44      +70
5_pool           -211     +57      -60         +77      +72      -15
5_probe          -289     -181     -251        -175     -202     -202
Layout estimate  -204     +24      +16         +27      +3       +2
Cells            345,275  343,348  348,772     345,055  344,593  349,234
===============  =======  =======  ==========  =======  =======  ==========

The probe unit's worst path moved with each step. Before, it ran from a link's input register through stage 1 into ``s1_id``. After step 1 it ran from the ``tile`` port into the message queues, after steps 2 and 3 from the registered event kind of stage 4 through the choice of the view into a claim timer, and after step 4 from an output unit's credit flag through the allocator's notice grant into a switch port's notice head. After steps 5 and 6 it still starts in the allocator and arrives through the same grant, now at a context's head and then at a context's state. These last paths are the allocator's stage 2 paths extended by one or two gates, so they move with stage 2.

The layout estimate meets the clock from step 1 on, and its worst path is then the link transmitter's own, from its state to ``link_tx_word``. The slot pool's worst path starts at its credit register and runs through the input buffer's credit check and the route unit's choice of a VC for a synthesized tail into a VC's ring state, so only the register lies inside the pool. Its slack moved from -211 to +57 ps between the first two runs, which did not change it.

Fault manager and buffer test
-----------------------------

Three changes were made against the fault manager's miss of 533 ps. The router was synthesized with ``make synth TOP=lnc_router_syn`` before them and after each, on one tree that gained them in turn, and the table gives every group's worst slack before placement, the layout estimate and the cell count.

#. The reset values of ``pending_q``, ``own_state_q``, the dirty bits and the records chose the router's own record and its neighbors' among the 256 records by the registered coordinate, through multiplexers built from the index. The coordinate is now decoded into a one-hot vector of the own router, and each neighbor's vector is that vector shifted by a row or a column, so a record's reset value is an AND-OR of these bits and the fuses. The own record at reset is built from the edge ports and the fuses alone. Each neighbor's record is also kept in a register of its own beside ``records_q``, so a received message reaches the link kill and the own state without a choice by the coordinate. The restart flag of the reach set is formed from the changed records and a compare of the own state.
#. The forward register of each link loads whenever it is free, and only its valid flag takes the test for a pending record, an OR over 256 dirty bits. Before, that OR drove the load enables of the register and of the dirty bits.
#. The own record is read from the state last sent (``own_state_q``) where the records leave the fault manager, and it is no longer written into ``records_q`` by the late own state. The dirty bits of a dead link are cleared one cycle after its death, while the forward register's valid flag still drops at once.

No change alters a message, the fault map or the reach set in any cycle. The reset values still come from the registered coordinate, as before, so the reset length that the router needs is unchanged.

The row "link to fault manager" holds the paths from a link's receiver into the fault manager's registers, which no group holds because ``5_fmgr`` starts at the fault manager. They were timed on the same netlists.

======================  =======  =======  =======  =======
Group                   Before   Step 1   Step 2   Step 3
======================  =======  =======  =======  =======
1_bw_rc                 -267     -141     -147     -252
2_va_sa                 -404     -293     -271     -296
3_st                    +194     +172     +169     +153
4_lt                    +232     +162     +196     +237
4_lt_capture            +134     +134     +135     +135
5_bist                  -127     -113     -22      -99
5_fmgr                  -533     -47      +166     +208
5_link                  +116     +177     +24      +65
5_pool                  +109     -30      +64      -190
5_probe                 -278     -189     -195     -192
Link to fault manager   -304     -170     -114     -101
Layout estimate         -7       0        -24      +15
Cells                   405,047  393,476  391,978  392,296
======================  =======  =======  =======  =======

Before the changes the fault manager's worst path ran from the registered coordinate through the choice of the own record into ``pending_q``, and after step 1 from the dirty bits through the forward pick into the forward register. After step 3 it runs from the fault map (``map_q``) into a notice head of the probe switch, as in the earlier runs. The worst path from a link now runs through the receiver's CRC check to the valid flag of the received message and ends in the restart flag of the reach set. The valid flag drives a merge into every one of the 256 records, about 240 loads, a net of the kind that the figures before placement treat pessimistically (`Results`_). The other groups moved only by the spread between runs, since none of their logic changed.

The buffer test misses in every run at the input buffer's raw read flag (``access_read_q`` in ``lnc_ibuf``), which is set when the engine requests a read and the allocator grants no read of the port (``!ivc.read_valid``). The path starts in an output unit, the allocator or an input VC's front state and reaches the flag through the allocator's read grant, so all of its gates lie in the allocator and the input buffer. The engine's request comes from its own registers, and the engine's registers met the clock with 244 ps to spare before the changes. ``lnc_bist`` therefore cannot mend this path. An engine register that took the acceptance from ``access_ready`` would end the same path one gate later. The raw read must instead be decided from registered state in the input buffer, for example in a cycle reserved for it in which the input buffer offers the allocator no read of that port.

NI and register block paths in the tiles
----------------------------------------

The NIs and the register block missed the clocks in both tiles on paths of their own. Four changes were made, both tiles were synthesized on one tree before and after them, and the stream build tile again after a fifth change. The tables give every group's worst slack before placement in picoseconds. The router groups are those of the same runs, which changed no router logic, so they show only the spread between runs.

#. A register block counter saturated through an all-ones test of its upper 29 bits. Synthesis built that test as a ripple behind the carry of the low three bits, and the test then chose all 32 bits of the count. Each counter now keeps a flag that its upper bits are all ones, which decides saturation, and the upper bits take the carry as a choice between their value and their increment. The counts and COUNTER_LIMIT do not change in any cycle.
#. The reorder buffer and the target's read buffer (``lnc_axi_ni_rob``) checked for space by adding a burst's beats to the used count and comparing the sum with the depth. They now keep the free count instead, and the initiator registers the beat count of the AR stage, so the check is one compare of two registers. The read issue, and with it the loads of the tag table, no longer waits for an adder.
#. The stream sender added the messages counted for DECERR to its backlog in the cycle of the beat decision, through the marks, a count of ones and the backlog's adder. The drop, the counted notice and the marks are now registered first, so CNT_DECERR counts one mesh cycle later than before.
#. The stream receiver added the drops of a channel to its backlog in the cycle of the arrival's header checks. The drops are now registered first, so STREAM_DROPPED counts one mesh cycle later than before.
#. After the first four changes the sender's worst path ran from the send crossing's read pointer through the front beat's channel and its credit subtraction to the message slots' counted flags (``slot_counted``). The receiver's ran from an ejection queue through the key compare and a sync's place to the known count (``known``). The sender now judges the credit of every channel from registers and lets the beat's channel pick the result. The receiver places a sync against the channel's head, since a sync moves the window only under a matching key, whose base is the head.

Every change keeps the behavior at ``s_axi``, ``m_axi``, ``s_axis``, ``m_axis`` and the APB port. Only the two counter updates above come a mesh cycle later, as *Stream network interface* gives for STREAM_DROPPED. ``top_ni_latency`` still gives 9 mesh cycles NI to NI, and ``top_axis_perf`` 25 mesh cycles from ``s_axis`` to ``m_axis`` between neighbors and 0.999 beats per tile cycle.

The memory build tile was run with ``make synth TOP=lnc_tile_axi_syn``. Before, ``tile_tags`` and ``tile_initiator`` ended on one path, from the AR stage's burst length through the space check and the read issue into the tag table's response entries and the buffer's used count. After, the worst tag path starts at the registered beat count and the initiator's runs inside the buffer's own count. The ``regs`` group's worst path is then the interrupt flop's (``regs_irq``).

===============  =====================  =====================
Group            Before                 After
===============  =====================  =====================
1_bw_rc          -129                   -142
2_va_sa          -201                   -227
3_st             +97                    +161
4_lt             +219                   +234
4_lt_capture     +134                   +133
5_bist           +56                    -61
5_fmgr           +152                   +121
5_link           +97                    +81
5_pool           -199                   -42
5_probe          -92                    -160
cross_data       +811                   +821
cross_gray       +1,748                 +1,749
mesh_deliver     +20                    -11
mesh_eject       +198                   +209
mesh_inject      +142                   -147
regs             -53                    +375
regs_irq         +315                   +375
regs_read        +505                   +482
tile_initiator   -147                   +221
tile_release     +393                   +346
tile_tags        -146                   +400
tile_target      +60                    +252
Layout estimate  -197 (+5 with clock    -217 (+4 with clock
                 trees)                 trees)
Cells            477,500                473,749
===============  =====================  =====================

``mesh_deliver`` and ``mesh_inject`` moved without a change to their logic. ``mesh_deliver`` now ends in the notice FIFO of the tracker, from its scan index. ``mesh_inject`` runs from the read request stage through the stamp unit's checks, the injection arbiter's grant and the choice of the 256-bit flit into the injection register, where the grant drives 165 loads. It met the clock with 142 ps to spare in the run before.

The stream build tile was run with ``make synth TOP=lnc_tile_axis_syn``, after change 4 and again after change 5.

===============  =======  ==============  ==============
Group            Before   Changes 1 to 4  Change 5
===============  =======  ==============  ==============
1_bw_rc          -246     -212            -208
2_va_sa          -329     -270            -218
3_st             +129     +173            +108
4_lt             +186     +157            +189
4_lt_capture     +135     +135            +134
5_bist           -86      -71             +8
5_fmgr           +7       +78             +75
5_link           +17      +25             +86
5_pool           +62      -219            -299
5_probe          -286     -211            -141
cross_data       -9       -43             +221
cross_gray       +1,737   +1,749          +1,749
mesh_channels    -172     -169            -172
mesh_deliver     -172     -41             -172
mesh_eject       +443     +368            +363
mesh_inject      +482     +574            +310
regs             -201     +340            +245
regs_irq         +122     +340            +350
regs_read        +602     +734            +629
tile_stream      +653     +683            +609
Layout estimate  -133     -74             -140
Cells            394,299  400,053         400,679
===============  =======  ==============  ==============

Before, ``mesh_channels`` and ``mesh_deliver`` ended at the receiver's drop backlog, and ``cross_data`` at the sender's DECERR backlog (``decerr_backlog``), from the send crossing's entries. After the first four changes both backlogs were off the worst paths, and ``cross_data`` and ``mesh_channels`` ended at ``slot_counted``. After change 5 ``cross_data`` meets the clock with 221 ps to spare, and the sender's own paths no longer lead ``mesh_channels``. Both receiver groups then end at the count of units read for delivery (``d_issued`` in ``lnc_axis_ni_deliver``), on a path from a channel's head sequence through the test for a ready segment, the delivery arbiter and the start of the picked segment, which neither change touched. The receiver's worst path has thus moved twice, from the drop backlog to the known count and then to the delivery start, and the group is at -172 ps again. The register block's worst path now starts at the mesh reset synchronizer, and every tile-clock path meets 2,500 ps. The layout estimate's worst path lies in the router in all three runs, from a link's or the allocator's dead flag to an input VC's room flag.

Layout
------

The memory build tile is placed and routed on ASAP7 by the OpenROAD flow. Run this from the repository root::

   make pnr

The target synthesizes ``lnc_tile_axi_syn`` into ``build/pnr/tile/synth``, runs the flow from the floorplan to the GDS in ``build/pnr/tile`` on four cores (``PNR_CORES``), and checks the reports with ``pnr/check_reports.py``. The flow's settings are in ``pnr/config.mk`` and its constraints in ``pnr/lnc_tile_axi.sdc``. ``tools/README.rst`` names the tool of each step. The slot RAMs are ``fakeregfile_64x64`` macros with a halo of 2 um.

The tile is laid out with 64-bit flits (``pnr_tile_PARAMS`` in the Makefile) and the other parameters at their defaults, to keep a run within about a quarter of an hour on four cores. The netlist of the run below has 451,987 cells.

Setup and hold are both checked at the WC corner (SS libraries) and at the BC corner (FF libraries). The constraints are those of synthesis with three changes. Every port has a minimum and a maximum delay, the resets included, because the flow buffers the reset nets. The coordinate and fuse ports keep their delays but stay false paths, because they are fixed while the tile runs. The delays of each link port count from the clock's arrival at that port's input register (``-reference_pin``), because the neighbor tile's clock tree is built alike and launches and takes its link words at the same insertion delay. Counted from the ideal clock edge instead, the tree's insertion delay (about 340 ps at WC and 230 ps at BC) became skew on every link input, and hold repair at BC filled the receiver's 10% of the period with delay buffers.

The link input register's budget is 10% of the mesh period (188 ps) for the input buffer, the wire to the register and its setup. Timing is therefore repaired once more on the parasitics of the global route, with a setup margin of 10 ps for the routed wires (``SKIP_INCREMENTAL_REPAIR`` and ``SETUP_SLACK_MARGIN`` in ``pnr/config.mk``). Without the margin an earlier netlist of this tile missed setup at WC by 1.5 ps on one link input register, and without the pass another missed by 3.3 ps (total -24.1 ps) on 22 of them. Hold was met at both corners in both runs.

The check fails when a report, a section of the final report or a corner is missing, when a line of the corner summary (``6_corners.rpt``) is not understood, when a net is left unrouted, when the router reports a violation, or when setup or hold slack is negative at either corner. The figures below are those of ``make pnr``. Slacks are in picoseconds.

=================================  ==========================
Result                             ``make pnr``
=================================  ==========================
Cell area (um\ :sup:`2`)           66,781
``fakeregfile_64x64`` macros       56, 13,108 um\ :sup:`2`
Die                                410 x 410 um
Setup slack at WC, worst / total   +6.8 / 0
Hold slack at WC, worst / total    +48.1 / 0
Setup slack at BC, worst / total   +90.0 / 0
Hold slack at BC, worst / total    +24.4 / 0
Nets routed                        518,381 of 518,381
Router violations                  0
Flow run time, peak memory         8 minutes, 6.9 GB
Check                              passes
=================================  ==========================

The run took four cores. Every path meets the mesh and tile clocks at both corners, the crossings included, which are bounded by the mesh period in both directions.

What was not run in the layout:

* The 2 x 2 mesh with 64-bit flits, which holds four tiles of this size.
* The tile at 256-bit flits.
* Equivalence of the routed netlist with the RTL, and simulation of the routed netlist. Synthesis writes no stage or register hints for an equivalence check, and it removes constant register bits, so registers cannot be paired one to one. Checks of an earlier netlist of this tile against the RTL found no answer within 20 and 25 minutes.
* DRC and LVS in KLayout. The platform has no DRC deck beyond the router's own checks.

What was not run
----------------

* Placement, clock tree synthesis and routing, so the slacks have no real wires or clock skew.
* Hold timing, which synthesis does not time.
* The fast corner.
* Parameter sets other than the default.
* Equivalence of the netlist with the RTL.
* The mesh top (``lnc_mesh_axi``), which holds one tile per position and adds only wires.
* The NI's table under *Network interface* on the flat build. It comes from the earlier build, and the NI's run on the flat build is in `Register block, read release and stage 1`_.
* The NI alone (``make synth TOP=lnc_axi_ni_syn``) since its buffers keep a free count (`NI and register block paths in the tiles`_).
