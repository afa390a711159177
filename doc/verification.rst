Verification
============

The top-level testbench drives the memory build (``lnc_mesh_axi``) of a 4 x 4 mesh through its ports only. Every tile gets an AXI4 master on ``s_axi``, an AXI4 slave memory on ``m_axi`` and an APB master on ``s_apb``. A transaction-level reference model predicts every response, every read beat and every request that must reach a target, and a scoreboard keyed by source tile, destination tile and sequence number checks what the ports show against it. The expected values come from the model and the testbench memories, never from the design. The testbench is written from :doc:`interface` and :doc:`architecture`, without reference to the RTL bodies.

The mesh clock runs at 533 MHz (1,876 ps) and every tile clock at 400 MHz with its own phase and a period offset of up to 2 ps, so every crossing sees drifting edges.

Running the tests
-----------------

Every test is registered in ``dv/top/tests.mk`` and runs in the simulator with assertions on:

.. code-block:: sh

   make test T=top_random            # every seed of one test
   make test T=top_random SEED=7     # one seed
   make test-verilator T=top_smoke   # the same testbench built by Verilator

A run in the simulator takes 15 to 40 seconds on an idle machine and up to 2 GB of memory. The Verilator build of the mesh with this testbench takes about half an hour, about 5 GB while Verilator converts it and up to 4 GB per compile job, so give it ``JOBS=3`` or fewer on a 24 GB machine. In Verilator a failing check stops the run at the first ``$error`` unless you add ``+verilator+error+limit+N``.

A run prints its progress every 10,000 mesh cycles and after every phase, and ends with ``PASS top_<test>``. A check that fails calls ``$error``, and the run ends with ``$fatal``. Two plusargs change the load of the random tests: ``+transactions=N`` sets the transactions per tile and ``+window=N`` the largest number in flight per initiator.

Testbench structure
-------------------

======================  ======================================================================================
File                    Contents
======================  ======================================================================================
tb_top.sv               clocks, the design, port wiring, test selection
tb_top_tile_if.sv       one tile's ports, protocol and reset assertions
tb_top_mesh_if.sv       mesh reset and fuses
tb_top_pkg.sv           transaction, address map, reference model, scoreboard, cover group
tb_top_agent_pkg.sv     AXI4 master, AXI4 slave memory and APB master
tb_top_test_pkg.sv      environment, traffic generator, register map and every test
======================  ======================================================================================

The AXI4 master issues random IDs, lengths, sizes and bursts within the AXI4 rules (WRAP of 2 to 16 beats, FIXED of up to 16 beats, INCR of up to 256 beats that never cross 4 KB, unaligned INCR starts), partial and empty write strobes, and random gaps on AW, W and AR. W data may lead its AW. BREADY and RREADY are random. The slave memory answers with a random latency and random ready on every channel, interleaves read bursts of different IDs, and keeps the response order of one ID.

Address map of the testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Address bits 39:32 select the tile. Inside a tile, bits 31:28 select an area and bits 27:24 name the initiator that owns it, so a request seen at a target port tells its source. Memory that was never written reads as a fixed function of its address.

=====  ===========  =========================================================================================
31:28  Area         Slave behavior
=====  ===========  =========================================================================================
0      pattern      read only, returns the address pattern
1      data         read and write, one 4 KB page per request in flight
2      SLVERR       SLVERR on every beat whose address has bit 11 set, OKAY on the others
3      DECERR       DECERR on every beat whose address has bit 11 set, OKAY on the others
4      silent       the response is held until the test releases it
5      stall        AWREADY or ARREADY stays low for a set number of cycles while the request is presented
F      FIFO         every read beat returns the next value of a counter that starts at 1
=====  ===========  =========================================================================================

Reference model and checks
--------------------------

The model holds the fault map from the fuses, reachability over live links with XY routing, a shadow memory and the FIFO counters. It predicts for each transaction the response of every beat, the data of every read beat on its active byte lanes, and whether the request must reach its target. Routing around faults is not modelled yet, so the traffic generator only picks destinations whose XY path and return path are live.

The scoreboard checks the following:

* Every accepted transaction gets exactly one response, in per-ID order, with the predicted response and data.
* A read burst is contiguous, has ARLEN + 1 beats and RLAST on the last one only.
* A B never precedes the last W beat of its write.
* Every request that must reach a target arrives there exactly once, with the full address, AxLEN, AxSIZE, AxBURST, AxLOCK, AxCACHE, AxPROT and AxQOS unchanged, and a write with its data and strobes unchanged.
* No request arrives at a target that it was not sent to, and none arrives after its initiator was reset with its write data incomplete.
* A write with one AWID reaches its target only after the B of the earlier write with that AWID has left its target.
* A read with one ARID reaches its target after the earlier read with that ARID to the same target.
* A write that completed with an error or was cut off by a tile reset reaches its target before any newer write from the same initiator to that target, or never.
* A timed-out transaction answers SLVERR between NI_TIMEOUT - 8 and NI_TIMEOUT + 150 mesh cycles after its request was accepted, measured at its B or first R beat.
* The target port never has two requests outstanding with one ID.
* Nothing is outstanding at the end of a test.

The port assertions check that every VALID and its payload hold until accepted, that no ready is high and no new VALID is raised while the logic behind a port is in reset, that ``irq`` is low while either domain is in reset, and that outputs are known out of reset. Four tile cycles are allowed for either reset to take effect at a port, because both pass through synchronizers.

A cycle watchdog ends a run that passes its cycle limit or goes 40,000 mesh cycles without a response while transactions are outstanding.

Tests
-----

================================  =====================================================================================================  =======
Test                              Checks                                                                                                 Seeds
================================  =====================================================================================================  =======
top_smoke                         one 4-beat write per tile and its read-back, one pattern read per tile, the ID register                1
top_random                        40 transactions per tile to every tile, errors included, random backpressure everywhere                1 2
top_random_init                   30 transactions per tile from a random initial state of the design                                     1
top_same_id_reads                 eight reads with one ARID alternating between a slow far tile and fast tiles, six rounds               1
top_fifo_order                    two to eight reads with one ARID to one FIFO register return 1, 2, 3 in issue order, eight rounds       1
top_same_awid_writes              16 writes of 16 beats on one AWID, measured, then random same-AWID writes to several tiles             1
top_decerr                        out-of-mesh reads and writes interleaved with normal reads on the same IDs                             1
top_slave_errors                  SLVERR and DECERR from the slave, per beat for reads, bursts that straddle the error boundary          1
top_timeout                       a silent slave with NI_TIMEOUT at 600, late responses released and discarded, traffic afterwards       1
top_ni_latency                    NI-to-NI latency of reads and writes between six pairs of adjacent tiles, at most 12 cycles            1
top_mesh_reset                    mesh reset under traffic, requests in the first cycle after it, register reset, a second reset         1 2
top_tile_reset                    tile reset under traffic, requests in the first cycle after it, two resets in quick succession         1 2
top_tile_reset_long_write         a tile reset after 20 beats of a 64-beat write, the other tiles keep running                           1
top_reset_order                   a timed-out write and a write cut by a tile reset land before the newer writes to their addresses      1
top_apb_mesh_reset                APB accesses during a mesh reset, in the first cycle after it and waiting when it starts get PSLVERR   1
top_regs                          reset values, unlisted and misaligned addresses, RO, RW and W1C behavior, K above 4, FAULT_SET         1
top_fused_tile                    a fused-off tile answers DECERR itself, its target stays silent, the others run                        1
top_error_counters                CNT_DECERR, CNT_SLVERR, CNT_TIMEOUT, CNT_CLEAR, COUNTER_LIMIT, the NI_TIMEOUT interrupt and ``irq``    1
================================  =====================================================================================================  =======

The timeout, reset and error-counter tests write PROBE_TTL 32 and BACKOFF_LIMIT 16 into every tile. This shortens the drain period to 1,007 mesh cycles, and with it the NI's holds after timeouts and resets, while NI_TIMEOUT (600) stays above the DECERR bound (512). In ``top_reset_order`` the target's AW channel is stalled for 600 tile cycles, which is shorter than the drain period, so a correct hold keeps the newer write back until the old one has landed.

Cover points
~~~~~~~~~~~~

The cover group of the scoreboard samples every completed transaction. Read its results from the coverage data of the Verilator build.

==============  ===============================================================
Cover point     Bins
==============  ===============================================================
direction       read, write
burst_type      FIXED, INCR, WRAP
beat_size       1, 2, 4 and 8 bytes
length          1 beat, 2 to 16, 17 to 64, 65 to 255, 256
response        OKAY, SLVERR, DECERR
reset           completed normally, completed after a reset hit it
local_target    request to the tile's own target
shape           direction x burst_type x beat_size
outcome         direction x response
==============  ===============================================================

Measured figures
----------------

All figures are taken in zero-load conditions with no backpressure, by ``top_same_awid_writes`` and ``top_ni_latency`` with seed 1.

==============================================================  ==============================  ===================================
Figure                                                          Measured                        Conditions
==============================================================  ==============================  ===================================
writes on one AWID to an adjacent tile                          0.231 beats per tile cycle      16 bursts of 16 beats
writes on one AWID to the far corner                            0.161 beats per tile cycle      16 bursts of 16 beats
writes on 16 AWIDs to an adjacent tile                          0.749 beats per tile cycle      16 bursts of 16 beats
NI to NI between adjacent tiles                                 9 mesh cycles (target 12)       single-beat reads and writes, both
                                                                                                directions of six tile pairs
AR accepted at ``s_axi`` to AR accepted at the adjacent target  22 mesh cycles                  single-beat read
AR accepted at the target to R accepted at ``s_axi``            30 mesh cycles                  single-beat read
==============================================================  ==============================  ===================================

The NI-to-NI figure is taken where :doc:`architecture` places it, on the ``inject`` and ``eject`` flit interfaces of every tile. The testbench records the head of every packet there at mid-cycle and checks, for the request and the response of each transaction, that the cycle on the destination's ``eject`` minus the cycle on the source's ``inject``, plus 2, is at most 12.

Results
-------

The table gives the outcome of every registered run in the simulator, with the design's bound checkers included, as ``make test`` reports it.

================================  ====  ======  ==============================================================================================
Run                               Seed  Result  Cause
================================  ====  ======  ==============================================================================================
top_smoke                         1     pass
top_random                        1     pass
top_random                        2     pass
top_random_init                   1     fail    the traffic passes, but bound CDC FIFO checkers (``a_rd_up_empty``, ``a_wr_up_empty``) and the
                                                register checker (``a_pready_in_access``) fire in the first two clock edges, with both
                                                resets asserted
top_same_id_reads                 1     pass    32 reads reached their target while an earlier read with the same ARID was open
top_fifo_order                    1     pass
top_same_awid_writes              1     pass
top_decerr                        1     pass
top_slave_errors                  1     pass
top_timeout                       1     pass
top_ni_latency                    1     pass
top_mesh_reset                    1     pass
top_mesh_reset                    2     pass
top_tile_reset                    1     pass
top_tile_reset                    2     pass
top_tile_reset_long_write         1     pass
top_reset_order                   1     pass
top_apb_mesh_reset                1     pass
top_regs                          1     pass
top_fused_tile                    1     pass
top_error_counters                1     pass
================================  ====  ======  ==============================================================================================

The 21 runs take four and a half minutes with four jobs on eight cores. The same testbench, with the design and its checkers, was also built in Verilator 5.052, where ``top_smoke``, ``top_random``, ``top_ni_latency``, ``top_mesh_reset``, ``top_tile_reset``, ``top_reset_order`` and ``top_apb_mesh_reset`` pass with seed 1.

Assumptions
-----------

Where :doc:`interface` leaves a point open, the testbench assumes the following.

* A synchronous reset is held for at least 16 cycles of its own clock, and a port may still show its old state for up to four tile cycles after the reset is asserted.
* The NI timer of a tag starts within 8 mesh cycles of the request handshake, and the B or the first R beat of the SLVERR  reaches ``s_axi`` within 150 mesh cycles of the timeout, which leaves 86 cycles beyond the tag scan for the crossing and the release.
* An APB access that is in its setup phase when the mesh reset is asserted is waiting and completes with PSLVERR.
* A write to the FIFO register and any read data on inactive byte lanes are not checked.

Planned tests for units not built yet
-------------------------------------

The rules below are in the specification, and their tests will be written with the units that carry them.

=============================================  ==========================================================================  ================================================
Case                                           Test to write                                                               Unit
=============================================  ==========================================================================  ================================================
A hop is released by the tail before COMPLETE  K = 0, an eight-hop detour and a one-flit request; another circuit asks     ``lnc_probe`` (``model_tail_release_complete``)
passes it                                      for hop 1's recovery VC before COMPLETE returns; one completion each
Busy refusals near a dead region               A fused-off corner tile under background load completes with DECERR         ``lnc_probe`` (``model_busy_ttl_unreachable``,
                                               within the DECERR bound; a connected tile behind busy links is reached      ``model_busy_ttl_reachable``)
Lost credit returns or a lost last segment     A link dies with four one-flit credit returns in its replay buffer, and     ``lnc_axis_ni``
on a stream channel                            separately with the last one-segment message; the sync packet restores
                                               the credits and the message arrives with its error mark
Other model counterexamples                    One directed test for each ``dv/tests/cases/model_*.txt``                   ``lnc_probe``, ``lnc_link``
=============================================  ==========================================================================  ================================================
