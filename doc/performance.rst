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

Circuit load of the redesigned circuits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On 4 x 4 a use of 0.6 to 0.8 already gives a ratio above 4. The redesigned circuits target a worst use of at most 0.7 at every switch port and link at 0.1 flits/node/cycle, and they differ from the present ones as follows:

* A hop's recovery VC is freed once the packet's tail has left it and every credit is back, as a wormhole VC is. The circuit record stays until the circuit's last message has passed, and each recovery VC has two circuit tags, so a VC can carry a second circuit while the first one's messages are on their way. A third circuit must wait until COMPLETE of the first has passed the hop.
* A switching packet does not block its normal VC, and each normal VC has two switch contexts. A packet behind a switching packet waits at most for that packet's launch, its bind on the first hop and its length.
* The probe, ACK and launch steps are shortened.

``uc1_capacity.py --design new`` (the default) models these changes. The use of a switch port is the larger of two figures. One is the context use, with a context busy for the launch, the probe's way to the destination, COMPLETE's way back and 23 cycles after it, which is the remainder of the 18 + 13 per hop measured on 4 x 4. The other is the use of the port's normal VCs by switching packets, each held for launch, bind and length. A hop commits on the ACK from K hops beyond it, or on COMPLETE near the destination. Its recovery VC is held from the probe's arrival until the tail has crossed it at 4 cycles a hop behind the commits, plus 6 cycles for the credit. The use of a link is the larger of the recovery VC use by these holds and the use of the circuit tags, which are held from the probe's arrival until COMPLETE passes the hop. ``--design old`` gives the figures of the present router.

The per-hop figures of the present router were measured at zero load with ``make test T=circuit_fused_detour`` and ``make test T=probe_k0``, and the chosen figures are those of *Circuit timing* in *Probe unit*. The forward step keeps the probe unit's pick, locate, read and decide stages, the output register and the one-cycle link, and the ACK step of 3 cycles is what the last column needs.

==============================================  ==============  ===========
Step                                            Present router  Redesign
==============================================  ==============  ===========
probe, one hop forward                          7 cycles        6 cycles
ACK or COMPLETE, one hop back                   6 cycles        3 cycles
launch, VC front to the first probe             8 cycles        6 cycles
==============================================  ==============  ===========

The estimate covers the fault sets of ``top_uc1_fuses_8x8`` at seed 1 as drawn in the Verilator build (the set quoted above), the sets that the simulator draws at seeds 1 to 3 for ``make test``, and the fixed set of ``circuit_use_case1`` (links 9-10, 13-14, 26-34, 37-45, 42-43 and 54-55, 4-flit packets, no traffic to the own tile). Both message classes give the same figures, because the responses retrace the requests' pairs in reverse and the traffic is uniform. Each entry gives the worst switch port use and then the worst link use.

======================================  ===========  ===========  ===========  ===========  ===========
Fault set                               Present      Redesign,    Redesign,    Redesign,    Redesign,
                                        router       NUM_VC 2,    NUM_VC 3,    NUM_VC 3,    NUM_VC 3,
                                                     K 2          K 2          K 1          K 1, ACK 3
======================================  ===========  ===========  ===========  ===========  ===========
seed 1, Verilator (14-15, 32-40,        1.96, 1.91   0.80, 0.96   0.54, 0.96   0.54, 0.73   0.50, 0.66
39-47, 42-43, 50-51, 52-60)
seed 1 (0-8, 8-16, 18-19, 34-35,        2.09, 1.45   0.85, 0.67   0.57, 0.67   0.57, 0.56   0.53, 0.50
54-55, 58-59)
seed 2 (1-9, 15-23, 21-29, 42-43,       1.77, 1.06   0.73, 0.59   0.49, 0.59   0.49, 0.43   0.46, 0.40
49-57, 51-59)
seed 3 (17-18, 17-25, 20-28, 36-37,     1.70, 1.21   0.73, 0.69   0.49, 0.69   0.47, 0.51   0.44, 0.47
40-41, 53-54)
``circuit_use_case1``                   0.85, 0.59   0.37, 0.37   0.25, 0.37   0.23, 0.28   0.22, 0.26
======================================  ===========  ===========  ===========  ===========  ===========

These figures are estimates from the script and were not simulated. The estimate therefore sets the defaults of the redesign at NUM_VC 3 and K 1 (``K_DISTANCE``), with the steps of the table. NUM_RVC is 3 in every column. With the chosen steps, the ports meet 0.7 on every set at NUM_VC 3. The links meet it at K 1 or 0 except on the Verilator seed-1 set, where the two circuit tags of the links from (2,5) to (2,4) are the limit at 0.73. An ACK step of 3 cycles brings that link to 0.66, and with NUM_VC 3 and K 1 every set then stays within 0.7. At K 2 data waits for ACKs from three hops ahead, which holds the detour links longer than the tail alone would. K 0 gives the same worst figures as K 1.

You reproduce a column with, for example::

    python3 dv/top/uc1_capacity.py --width 8 --height 8 --dead 14-15,32-40,39-47,42-43,50-51,52-60 --vcs 3 --k 1
    python3 dv/top/uc1_capacity.py --width 8 --height 8 --dead 14-15,32-40,39-47,42-43,50-51,52-60 --design old
    python3 dv/top/uc1_capacity.py --width 8 --height 8 --dead 9-10,26-34,13-14,42-43,37-45,54-55 --flits 8 --packet-flits 4 --no-self
