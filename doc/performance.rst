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
