Performance
===========

The figures of use case 4 are measured on a mesh of ``lnc_router`` instances without network interfaces. The testbench (``dv/mesh``) joins the link ports of neighbors, ties the edge ports idle, leaves the fault map clear and runs ``MESH_CFG_RESET``. A synthetic source and sink sit at every local port. A source queues its packets per class and sends them on the normal VCs of the class, within the credits that come back on ``inject_credit``. A sink checks every flit against the scoreboard and returns one credit per cycle on ``eject_credit``, and it can hold credits back to stall the network.

Measured results
----------------

Times are in mesh clock cycles, and every figure is the ``FIGURE`` line of its run.

=====================  ========  ======  ================  ==================================
Figure                 Measured  Target  Unit              Make target
=====================  ========  ======  ================  ==================================
Hop at zero load       4.00      4       cycles            ``make test T=mesh_zero_load``
Accepted throughput    0.376     0.35    flits/node/cycle  ``make test T=mesh_throughput``
=====================  ========  ======  ================  ==================================

The hop latency is the slope of head latency over path length. Every path from injection to ejection took 4n + 3 cycles for n hops, so the per-hop figure does not depend on the constant at the two local ports. The test fails when the slope, or the per-hop time of any single path, differs from 4 in either direction.

Accepted throughput is counted at the sinks over a window that follows a warm-up, with sources that queue, so the offered load beyond saturation does not throttle the measurement. The runs gave the following points.

=======  ========  ================  ===============================
Offered  Accepted  Mean latency      Test
=======  ========  ================  ===============================
0.1      0.100     28.8              ``mesh_throughput_sweep``
0.2      0.193     32.2              ``mesh_throughput_sweep``
0.3      0.304     42.2              ``mesh_throughput_sweep``
0.4      0.376     83.8              ``mesh_throughput``
0.5      0.374     206.2             ``mesh_throughput``
=======  ========  ================  ===============================

Offered and accepted loads are in flits per node per cycle, and the latency runs from packet creation to the tail at the sink. Below 0.35, the sweep requires the sinks to take at least 95% of the flits that the sources generated in the window.

How the figures were measured
-----------------------------

``mesh_throughput`` runs the offered loads in rising order without a reset, each with a warm-up of 300 cycles and a window of 600 cycles, and then lets the packets already in the network arrive. ``mesh_throughput_sweep`` uses a warm-up of 200 cycles and a window of 500 cycles. Destinations are uniform over the other 63 tiles, the class is drawn per packet, and the QoS bit is 0. Both runs use FLIT_W 64, because the 8 x 8 mesh at 256 bits takes about 1.6 times as long to simulate. The throughput in flits does not depend on the payload width. A run at FLIT_W 256 with the same seed, offered 0.5 and a 700-cycle window accepted 0.394 flits/node/cycle, exactly as the same run at FLIT_W 64.

The two throughput runs leave out the bound checkers of ``lnc_ibuf`` and of the common units, which make the 8 x 8 mesh several times slower to simulate. The link, allocator and crossbar checkers stay in, as do the assertions of the testbench. Every other mesh run uses the full list in ``dv/mesh/tb_mesh.f``.

``mesh_zero_load`` sends one packet at a time and waits until the network is empty before the next. Each tile sends to itself, to the farthest tile and to five other random tiles, so all path lengths from 0 to 6 hops are covered.

What was run and what was not
-----------------------------

Every mesh test checks that each packet arrives exactly once, at its destination, on a normal VC of its own class, intact and framed, and that no sink buffer holds more flits than its depth. The network keeps no order between packets, so the testbench checks the order of flits within a packet and no order between packets. At the end of every test all credits must be back at the sources.

=========================  ======  ==================================================  =====
Test                       Mesh    Parameters                                          Seeds
=========================  ======  ==================================================  =====
``mesh_smoke``             4 x 4   defaults, 400 packets of 1 to 8 flits, sink stalls  1
``mesh_smoke_random``      4 x 4   as ``mesh_smoke``, random initial state             2
``mesh_smoke_2x2``         2 x 2   as ``mesh_smoke``, random initial state             1, 2
``mesh_zero_load``         4 x 4   defaults                                            1
``mesh_throughput``        8 x 8   FLIT_W 64                                           1
``mesh_throughput_sweep``  8 x 8   FLIT_W 64                                           1
``mesh_sizes_3x5_w64``     3 x 5   FLIT_W 64, 1 VC and 1 RVC, depths 4 and 4           1
``mesh_sizes_3x5_w512``    3 x 5   FLIT_W 512, 3 VCs and 3 RVCs, depths 16 and 16      1
``mesh_sizes_16x2_w64``    16 x 2  FLIT_W 64, 3 VCs and 2 RVCs, depths 16 and 8        1
``mesh_sizes_16x2_w512``   16 x 2  FLIT_W 512, 1 VC and 3 RVCs, depths 4 and 4         1
=========================  ======  ==================================================  =====

The size runs send 300 packets each. The throughput runs take about 80 seconds of CPU time each and the others 10 to 70 seconds. The same testbench also builds and runs in Verilator (``make test-verilator T=mesh_smoke_2x2``).

The following were not run here:

* NI-to-NI latency between adjacent tiles, which needs the network interfaces.
* Throughput at FLIT_W 256 in the test suite, and throughput on meshes other than 8 x 8.
* Meshes of 16 x 16, and faults of any kind, which belong to the other use cases.

Use case 1 latency
------------------

Use case 1 is measured on the memory build by ``top_uc1_fuses``. The test offers the same paced traffic twice, to the fault-free mesh and, after a mesh reset, with dead links fused, and it compares the mean NI-to-NI latency of every packet in the two phases (measured as the NI-to-NI figure of use case 4). Each generator starts transactions of 1 to 8 beats to uniformly drawn targets, its own tile included. Every transaction is a request packet in class 0 and a response packet in class 1. At 256-bit flits a transaction takes 3.8 flits on average, so the generators start 0.1 / 3.8 transactions per tile and mesh cycle for a load of 0.1 flits/node/cycle. The mean packet is 1.9 flits long, so the memory build sends about twice as many packets per flit as the 4-flit traffic of ``circuit_use_case1``, and each class carries one packet of every transaction.

Tracing a run
~~~~~~~~~~~~~

``make test T=top_uc1_fuses_trace`` runs ``top_uc1_fuses`` with a trace module bound into every router and tile (``dv/top/tb_top_trace.f``). The trace in ``build/test/top_uc1_fuses_trace.trace`` holds every head written into or read from an input VC, every head and probe leaving an output, the switching fronts, binds, releases, rewinds and sinks of the probe unit, the circuit messages received on every link, and the address and last response handshakes at both AXI ports. You split the latency with::

    python3 dv/top/uc1_breakdown.py build/test/top_uc1_fuses_trace.trace

The script follows each packet by its head fields and each transaction by its source, address and ID. A switching packet is split at its switch router as follows.

==================  ===========================================================================
Part                From and to
==================  ===========================================================================
to switch router    head on ``inject`` to the head written into its VC at the switch router
VC queue            that write to the head at the front of its VC, with ``switch_front`` set
launch              front to the first probe of the VC's switch context
retries             first probe to the probe of the last attempt
setup               probe of the last attempt to the bind of the VC onto the first hop
bind to leave       bind to the head leaving the switch router
circuit data        head leaving the switch router to the head on ``eject``
==================  ===========================================================================

A transaction is split into the port wait (AxVALID to the address handshake), the NI queue (handshake to the request head on ``inject``), the request network time, the target time (request head on ``eject`` to the response head on ``inject`` at the target), the response network time and the NI release (response head on ``eject`` to the B or last R handshake). The network times of the transaction table are the plain cycle differences, without the 2 cycles that the NI-to-NI figure adds.

``dv/top/uc1_capacity.py`` estimates the circuit load of a fault set from XY routing and uniform traffic. It gives the switching circuits per cycle at every switch router input port and class, the time a switch context spends on each circuit (18 cycles plus 13 for every circuit hop, the hop into the NI included, as measured below), the resulting use of the port's normal VCs, and the use of each link's recovery VCs when a hop is held 13 cycles for every circuit hop from it to the NI.

Results on 4 x 4
~~~~~~~~~~~~~~~~

At seed 1 the test fuses the links 8-12 and 9-13, so tiles 12 and 13 lose their links to the north. The traced run passed with a ratio of 4.29 (15.5 cycles fault-free, 66.6 with the dead links). 163 of the 960 packets of the faulty phase switched, and they carry 55% of the summed latency. Times are in mesh cycles.

===============================  =============  =============  ============  ============
Part of the packet latency       Fault-free     Fault-free     Dead links    Dead links
                                 mean           99th pct.      mean          99th pct.
===============================  =============  =============  ============  ============
every packet                     15.5           29             66.6          558
packets that do not switch       15.5           29             35.8          467
switching packets                                              216.8         596
to switch router                                               30.9          305
VC queue                                                       73.6          425
launch                                                         16.2          79
retries                                                        14.7          255
setup                                                          48.7          164
bind to leave                                                  6.7           40
circuit data                                                   24.0          57
===============================  =============  =============  ============  ============

===============================  =============  =============  ============  ============
Part of the transaction latency  Fault-free     Fault-free     Dead links    Dead links
                                 mean           99th pct.      mean          99th pct.
===============================  =============  =============  ============  ============
port wait                        0.2            0              4.5           96
NI queue                         12.3           88             39.3          527
request network                  13.5           27             55.5          483
target                           30.1           49             29.9          51
response network                 13.5           27             73.6          581
NI release                       18.9           39             23.1          257
total                            88.4           172            221.4         912
===============================  =============  =============  ============  ============

The faulty phase is dominated by waiting for circuits. A normal VC carries one circuit at a time, and its switch context is busy from the head's launch until COMPLETE returns, its held copies are freed and the cooldown has passed. For a single attempt this took about 18 cycles plus 13 for every hop of the circuit, the hop into the destination NI included, which is the round trip of the probe and COMPLETE. The next switching head of the VC waits for all of it (74 of the 163 switching heads found one or more unfinished circuits ahead of them), and so does every packet queued behind it. The 92 packets that do not switch but were written behind an unfinished switching packet at some router averaged 173 cycles, while the other 705 averaged 18.0. Retries, after 59 busy NACKs and 61 KILLs, add less. The target time does not change, and the NI queue and release grow only because requests wait behind the longer round trips of earlier ones (a write is held while an earlier write with the same AWID is outstanding). These two parts are outside the packet latency that the target applies to.

At half the load (``+load_percent=5 +transactions=15``, same seed and fuses) the ratio is 2.01 (14.7 and 29.6 cycles). 72 of 480 packets switched, none was retried, and the VC queue fell to 14.4 cycles on average. The setup (40.2), launch (10.9) and circuit data (21.2) of every switching packet then make most of the difference, so on this fault set the circuits alone double the mean before any queueing.

The hot switch routers are next to the fused links: tile 12 for the packets from tiles 13 to 15 to column 0, tile 8 for everything from above to tile 12, and tile 9 for everything from above to tile 13. Each detour is 3 to 5 hops long. ``uc1_capacity.py`` gives the use of the switch contexts there as 0.81 at tile 12's east port and 0.63 at tile 8's north port, in each class, and 0.77 for the recovery VCs from tile 13 to tile 14.

Circuit load on 8 x 8
~~~~~~~~~~~~~~~~~~~~~

For the fault set of ``top_uc1_fuses_8x8`` at seed 1 (links 14-15, 32-40, 39-47, 42-43, 50-51 and 52-60), ``uc1_capacity.py`` at 0.1 flits/node/cycle gives 26% switching packets and the loads below, in each class. A use above 1 means that the circuits are offered faster than the port or link can set them up and hold them.

==============================================  ==================  ============  ======
Switch router input port or link                Circuits per cycle  Context time  Use
==============================================  ==================  ============  ======
tile (3,6), east input                          0.040               99            1.96
tile (2,6), west input                          0.033               112           1.85
tile (3,5), east input                          0.040               93            1.83
recovery VCs from (2,5) to (2,4)                                                  1.91
recovery VCs from (3,5) to (3,4)                                                  1.65
==============================================  ==================  ============  ======

The two fused links between columns 2 and 3 in rows 5 and 6 are crossed by all XY traffic of those rows from the west part to columns 3 to 7, and their detours share the links of rows 4 and 7. Because the per-circuit costs are fixed and do not shrink with the packet, the memory build's short packets make the load per class about twice that of 4-flit traffic. With the testbench's earlier load accounting of 3.2 flits per transaction, the 8 x 8 run offered about 0.119 flits/node/cycle, and it measured 6.91 (*Known issues*). The ratio at 0.1 has not been measured on 8 x 8.

What the estimate needs from the router
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Neither the NI nor the testbench holds the cause. On 4 x 4 a use of 0.6 to 0.8 already gives a ratio above 4, so the circuit throughput at the worst 8 x 8 ports and links must rise about fourfold. The estimates for the router changes below were made with ``uc1_capacity.py`` and were not simulated.

=====================================================================  ==================  ===============
Change in the router                                                   Worst context use   Worst link use
=====================================================================  ==================  ===============
none                                                                   1.96                1.91
a third normal VC per class (NUM_VC 3)                                 1.31                1.91
probe and message round trip halved (context 12 + 6.5 a hop)           1.04                0.95
the same and two circuits in flight per normal VC                      0.52                0.95
=====================================================================  ==================  ===============

Even the last row leaves the recovery VCs of the detour links near saturation, because a hop stays held until COMPLETE has passed it. Use case 1 on the memory build therefore needs circuits that carry more than one packet or are held for less than a round trip, and each of these touches the probe protocol and its models.
