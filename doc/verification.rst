Verification
============

The top-level testbench drives the memory build (``lnc_mesh_axi``) of a 4 x 4 mesh through its ports only. Every tile gets an AXI4 master on ``s_axi``, an AXI4 slave memory on ``m_axi`` and an APB master on ``s_apb``. A transaction-level reference model predicts every response, every read beat and every request that must reach a target, and a scoreboard keyed by source tile, destination tile and sequence number checks what the ports show against it. The expected values come from the model and the testbench memories, never from the design. The testbench is written from :doc:`interface` and :doc:`architecture`, without reference to the RTL bodies.

The mesh clock runs at 533 MHz (1,876 ps) and every tile clock at 400 MHz with its own phase and a period offset of up to 2 ps, so every crossing sees drifting edges. The plusarg ``+tile_half_period=N`` sets the half period of the tile clocks to N ps instead (938 for the mesh period).

Running the tests
-----------------

The top-level tests are registered in ``dv/top/tests.mk``, one line each, and run in the simulator with assertions on:

.. code-block:: sh

   make test T=top_random            # every seed of one test
   make test T=top_random SEED=7     # one seed
   make test-verilator T=top_smoke   # the same testbench built by Verilator

A run in the simulator takes 15 to 40 seconds on an idle machine and up to 2 GB of memory. ``make test-verilator`` builds each file list once into ``build/verilator/model/<list>`` and runs every seed of the named tests. The tile has plain ports, so the memory-build testbench builds ``lnc_tile_axi`` once as a hierarchical block (``VERILATOR_HIER_tb_top``) and every tile instance shares its model. The block hides its inside, so the testbench's reads of the tile's local ports, of the router's VC grants, fault map and link state, and its forced link deaths go through a tap bound into the router (``scripts/verilator_tap.sv``). The credit checker of the links (``dv/checkers/lnc_credit_links.svh``) compares two routers, so the hierarchical build leaves it out and says so in its log. To keep it, build flat with ``VERILATOR_HIER_tb_top=``, which takes about half an hour and up to 17 GB for the 4 x 4 mesh, so give it ``JOBS=3`` or fewer. The testbench decides each forced link death at the falling edge one cycle ahead. The decision is latched at the rising edge between, by the testbench in the simulator and by the tap in this build, and forced at the next falling edge, so the link takes it at the rising edge after that in both. A decision is written only at falling edges and read only at rising edges, so the timing does not depend on the order in which Verilator runs the processes, and a death forced in another cycle than planned fails the run. On the shared eight-core machine at a load of 40 to 50, the 4 x 4 testbench built with two compile jobs in 959 s (901 s of processor time, largest process 1.5 GB) from 79.7 MB of C++ for the tile and 9.7 MB for the rest, and ``top_random``, ``top_smoke`` and ``top_ni_latency`` passed with seed 1. A later build by ``make test-verilator T=top_reroute_after`` took 2,409 s with three compile jobs at a load of 25 to 40 (1,619 s of processor time, largest process 1.5 GB), which misses the target of 10 minutes. ``top_reroute_at``, ``top_reroute_after`` and ``top_reroute_before`` passed there with seeds 1 to 12 (``top_reroute_after`` with seeds 1 to 18). At seed 1 every round of the three tests showed the same force-to-map latency (2 cycles), grant offset and completion time as in the simulator. With the deaths decided a cycle ahead, ``make test-verilator T="top_reroute_at top_reroute_after top_reroute_before"`` built the testbench with one compile job in 3,698 s at a load of 20 to 30 (1,092 s of processor time, largest process 1.5 GB), and the three tests passed with seeds 1 to 5 in 59 to 105 s each. Every round at every seed showed a force-to-map latency of 2 cycles, the planned death and the same case as in the simulator, and at seed 1 the completion times of the simulator's runs. ``make regression`` runs these three tests in this build after the simulator runs and adds their results to its summary, and a build that fails counts their runs as failed. The 2 x 2 list built in 832 s with a largest process of 0.6 GB. The stream testbench builds ``lnc_tile_axis`` as a block in the same way (``VERILATOR_HIER_tb_top_axis``), with its reads and forces of the tile's link ports taken from the mesh's nets. It built in 383 s at a load near 20 (609 s of processor time, largest process 1.4 GB), and ``top_axis_smoke`` and ``top_axis_dest_cut`` passed with seed 1. The 8 x 8 list built in 528 s at a load near 25 (854 s of processor time, largest process 5.5 GB), and with one compile job at a load of 20 to 30 in 1,851 s (1,348 s of processor time, largest process 5.6 GB). The largest process was the verilation that plans the blocks, because Verilator links the inside of every tile instance before it cuts the blocks out, which takes about 85 MB per tile. ``scripts/verilator_build.py`` therefore gives that verilation a copy of each block with its header alone, and the block's own verilation gets the real file. The plan of the 4 x 4 list then takes 81 MB instead of 1.5 GB, and that of the 16 x 16 list stays below 0.3 GB. A 2 x 2 build with the header-only plan and the tap of that day passed ``top_smoke_2x2``. The model writes its output through a buffer, so ``make test-verilator`` runs it line-buffered (``stdbuf -oL``), and a run stopped at its time-out keeps its progress lines. ``top_uc1_fuses_8x8`` with ``+transactions=5`` completed all 640 transactions of both phases in the 8 x 8 build and failed only its latency check (3.47 times the fault-free mean against at most 2). In Verilator a failing check stops the run at the first ``$error`` unless you add ``+verilator+error+limit+N``. ``make coverage COVERAGE_FULL=1`` builds the 2 x 2 list with line, branch and cover-point coverage (*Coverage*).

``make test`` and CI run the tests registered with ``ci_test`` on their CI seeds. ``make regression`` adds the tests registered with ``regression_test`` and the regression seeds of every test, so the seeds in the tables below are those of the full regression. A run prints its progress every 10,000 mesh cycles and after every phase, and ends with ``PASS top_<test>``. A check that fails calls ``$error``, and the run ends with ``$fatal``. Two plusargs change the load of the random tests: ``+transactions=N`` sets the transactions per tile and ``+window=N`` the largest number in flight per initiator.

Testbench structure
-------------------

======================  ======================================================================================
File                    Contents
======================  ======================================================================================
tb_top.sv               measurement points, link-wire forces, test selection
tb_top_harness.svh      clocks, the design and its port wiring, shared with ``dv/top_bist``
tb_top_tile_if.sv       one tile's ports, protocol and reset assertions
tb_top_mesh_if.sv       mesh reset and fuses
tb_top_pkg.sv           transaction, address map, reference model, scoreboard, cover group
tb_top_agent_pkg.sv     AXI4 master, AXI4 slave memory, and the APB master of ``dv/common/tb_apb_master.svh``
tb_top_test_pkg.sv      environment, traffic generator, register map and every test
tb_top_cut_tests.svh    tests of tiles and groups cut off under load
tb_top_trace_pkg.sv     trace of heads, probe controls, circuit messages and AXI handshakes (``tb_top_trace.f``)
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
* At most 64 transactions are open at one ``s_axi`` port. A transaction is open from its AW or AR handshake to its B or last R handshake, and the count is taken after every handshake of a tile clock edge.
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
top_fifo_order                    two to eight reads with one ARID to one FIFO register return 1, 2, 3 in issue order, eight rounds      1
top_same_awid_writes              16 writes of 16 beats on one AWID, measured, then random same-AWID writes to several tiles             1
top_channel_rates_2x2             a 256-beat write, its read-back and 32 single-beat reads between neighbors at 64 bits, rates measured  1
top_channel_rates_depth8_2x2      top_channel_rates_2x2 with VC_DEPTH 8                                                                  1
top_channel_rates_depth16_2x2     top_channel_rates_2x2 with VC_DEPTH 16                                                                 1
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
top_error_count_burst_2x2         one tile keeps two single-beat reads and two single-beat writes waiting at ``s_axi``, IDs in turn,     1 2 3
                                  BREADY and RREADY high: 8,000 of each outside the mesh, then 1,000 of each to a neighbor's SLVERR
                                  area. CNT_DECERR and CNT_SLVERR, read 200 mesh cycles after the last completion, equal the DECERR and
                                  SLVERR completions, and every response is the expected one. The SLVERR answers cross the network,
                                  which carries about one completion per 8 mesh cycles here, so only the DECERR phase loads the counter
top_error_count_burst             The same at 4 x 4 with 1,500 of each in both phases and the tile clocks at the mesh period,            1 2
                                  regression
top_uc1_fuses                     two dead links by the fuses, 30 transactions per tile at 0.1 flits per tile and cycle, fault-free and  1
                                  with the links dead, both latency means, their ratio and the packets that switched printed; DECERR
                                  from a fused-off and a cut-off tile within the DECERR bound, the worst printed
top_uc1_kill                      the same traffic on the fault-free mesh, then again with two links and a router's four links cut       1
                                  under it: both latency means, their ratio and the packets that switched printed, cut transactions
                                  end with SLVERR, DECERR to and from the cut-off tile within the DECERR bound, the drain bound,
                                  traffic around the dead links, CNT_LINK_DEATH, LINK_DIED and FAULT_MAP.OWN_DEAD in every tile
top_uc3_crc                       40 transactions per tile with a corrupted link word every 50 mesh cycles: no loss, CNT_CRC_ERROR       1
                                  equals the corrupted words, CNT_REPLAY counts the replays, no link dies
top_uc3_cut                       a 256-beat write whose XY link dies under its body, then one whose detour hop dies under it: both end  1
                                  with SLVERR and never reach the target, later traffic routes around both, the drain bound
top_reroute_at, _after, _before   a link forced dead in the cycle a head wins its VC toward it, one cycle later and one cycle before,    1
                                  each counted from the first cycle the fault map shows the death: every transaction OKAY with its
                                  data, performed once. The link shows a forced death a cycle before the map, so the head of _at and
                                  _before is refused before its grant and that of _after wins its VC and gives it back. Every round
                                  prints the case its head reached, and _before and _after fail on any other
top_reroute_won, _won_late        the same with the death counted from the first cycle the router's link shows it, in the cycle of the   1
                                  VC grant and one cycle later: in every round the head wins its VC and gives it back
top_notice_dead_port              an unreachable tile whose notice port at the switch router is dead: DECERR within the DECERR bound     1
top_k_change, top_k_change_one    K written in every tile, or in one, in mid-traffic under use case 1 load: no loss, no duplicate, per-  1
                                  ID order, no stall
top_stale_response                a response held past NI_TIMEOUT while its tag is reused: the new use gets its own data, CNT_LATE       1
                                  counts the late one
top_timeout_write_order           a slave holding a timed-out write, then a newer write to the same address: the order rule after a      1
                                  timeout, checked in the memory
top_k_change_detours_short        the faults, load and K changes of ``top_k_change_detours`` (links 0-4, 3-7, 4-5 and 13-14, tile 4      1
                                  with one live link) with 36 transactions per tile, for CI
top_uc1_unreachable               an inner tile cut off by its four fused links under use case 1 load among the others, reads and        1
                                  writes to it from four tiles: each ends with DECERR and never SLVERR, its notice within the DECERR
                                  bound (printed with the worst time), CNT_DECERR per source, no timeout; ``_8x8`` from six tiles in
                                  the regression
top_uc1_group_cut                 tiles 2, 3, 6 and 7 cut off by the four links around them, cut on their wires before use case 1 load   1
                                  from every tile: every transaction between connected tiles OKAY with its data and in per-ID order, 16
                                  requests into the group and 8 out of it each DECERR with its notice within the DECERR bound (worst
                                  time printed), CNT_DECERR per source, no SLVERR or timeout; ``_8x8`` (regression) cuts off a block of
                                  six tiles and six more links elsewhere
top_stale_neighbor                tile 9 loses its links one by one under use case 1 load, first the one from tile 5 at tile 5's side,   1
                                  so that tile 5 never learns of the later deaths: reads and writes to tile 9, the first through switch
                                  router 5, and from it, each DECERR within the DECERR bound (992 cycles at PROBE_TTL 32 and
                                  BACKOFF_LIMIT 16, with NI_TIMEOUT 2000)
top_decerr_afar                   two rounds from a mesh reset, each with a tile cut off and a dead link that makes a router three hops  1
                                  away the switch router of the first request to it, under use case 1 load: that request and five more
                                  DECERR within the DECERR bound, with no cut-off entry cached beforehand (regression)
top_tag_losses                    reads one at a time from tile 5 toward links cut on their wires: 8 answers lost on tag 0 fill its      1
                                  window in the first slice, then one more after each slice boundary up to 17; a lone read takes
                                  another tag while the window is full and tag 0 after the next boundary, the epoch of every use of tag
                                  0, CNT_TIMEOUT, CNT_SLVERR, CNT_LATE and 64 reads open at once (about 720,000 mesh cycles,
                                  regression); ``top_tag_losses_short`` runs it with 4,096-cycle slices (regression)
top_lifetime                      2 x 2 with 4,096-cycle slices: an answer held in router (1,0) for 16 slices by a stalled output is     1
                                  poisoned and sunk, the new read on its tag and epoch is OKAY with its own data, CNT_LATE 1
top_link_cfg_lower_2x2            LINK_CFG 0x0010_0F40 then 0x0010_0F0F, and 0x0010_0840 then 0x0010_0809, on every tile together on an  1
                                  idle mesh, each pair four times from a fresh mesh at other points of the heartbeat period: no link
                                  dies, CNT_LINK_DEATH 0, requests afterwards end OKAY; ``top_link_cfg_lower`` runs it on 4 x 4 in the
                                  regression
top_link_cfg_random_2x2           legal LINK_CFG values in random order on every tile together, each held 50 to 1,500 mesh cycles, with  1 2 3 4
                                  traffic between the writes: no link dies and every transaction ends OKAY; ``top_link_cfg_random`` on
                                  4 x 4 in the regression
top_route_cfg_churn_2x2           one fused link and a hot tile behind it, the same random ROUTE_CFG (K, DETOUR_LIMIT, PROBE_TTL,        1 2 3 4
                                  BACKOFF_LIMIT) written to every tile every 20 to 400 mesh cycles under traffic: every checker holds
                                  and every transaction ends once with its expected response; ``top_route_cfg_churn`` on 4 x 4 in the
                                  regression
top_tile_reset_inject_2x2         2 x 2 at ROUTE_CFG 0x0000_2608 with slaves answering after 100 to 200 tile cycles and the other tiles  1 2 3 4
                                  loading one target at 0.2 requests per tile cycle: ten times a tile (the target half of the time) is
                                  reset for 1 to 60 tile cycles once 3 beats of a slow 16-beat write are in, and 15 requests follow at
                                  once. Every transaction not to or from the reset tile ends with its slave's answer, none stays open
                                  past NI_TIMEOUT and three drain bounds
top_tile_reset_idle_2x2           2 x 2 with reads and writes among all tiles at 0.4 per tile cycle: forty resets of 1 to 12 tile        1 2 3 5
                                  cycles, 30 to 300 mesh cycles apart, of a tile whose initiator has nothing open, if possible while
                                  its slave is partway through a read burst, the others sending to it. The same expectations
top_mesh_reset_w_pending_2x2      2 x 2, forty rounds from tile 3 of 1 to 3 writes and one more with WVALID one cycle in three: a mesh   1 2 3 4
                                  reset of 3 to 12 cycles 0 to 6 tile cycles after the last AW, or in every third round once no W beat
                                  is left at the port. Every W beat is taken, each write open at the reset ends with SLVERR, and the
                                  writes after it run
top_mesh_reset_held_2x2           2 x 2, four rounds: a write with AWID 5 from tile 0 held by tile 1's slave for 750 tile cycles, a      1 2 3 4
                                  mesh reset of 2 to 10 cycles, then a write with AWID 5 to the same address. The first ends with
                                  SLVERR, the second is not raised on ``m_axi`` while the first is open there, and a read returns the
                                  second's data from a slave that writes its memory at the B
top_mesh_reset_queued_2x2         2 x 2, eight rounds: a mesh reset of 1 to 10 cycles partway through a write with WVALID one cycle in   1 2 3 4
                                  ten, with writes and reads queued behind it. Each request taken at ``s_axi`` before the reset ended
                                  ends with SLVERR and is never issued at its target after it, and later requests run
top_mesh_resets_before_w_2x2      2 x 2, six rounds: 2 or 3 writes from one tile with distinct AWIDs, taken at ``s_axi`` without their   1 2 3 4
                                  W beats, then 4, 8 or 1 to 9 mesh resets of 2 to 10 cycles, 400 cycles apart, then the W beats with
                                  WVALID high. Every write ends with SLVERR and none is raised on any ``m_axi`` after the first reset,
                                  and a later write and read run
top_mesh_resets_before_w          The same at 4 x 4, regression                                                                          1 2 3
================================  =====================================================================================================  =======

The timeout, reset and error-counter tests write PROBE_TTL 32 and BACKOFF_LIMIT 16 into every tile. This shortens the drain period to 1,007 mesh cycles, and with it the NI's holds after timeouts and resets, while NI_TIMEOUT (600) stays above the DECERR bound (512). In ``top_reset_order`` the target's AW channel is stalled for 600 tile cycles, which is shorter than the drain period, so a correct hold keeps the newer write back until the old one has landed.

Cover points
~~~~~~~~~~~~

The cover group of the scoreboard samples every completed transaction. ``make coverage COVERAGE_FULL=1`` reports its bins from the 2 x 2 runs in Verilator (*Coverage*).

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
top_random_init                   1     pass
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

These results are from the runs before the fault-tolerance units were placed. With the probe unit, the fault manager and the buffer test in the routers, ``top_smoke``, ``top_random``, ``top_decerr``, ``top_mesh_reset``, ``top_tile_reset``, ``top_timeout``, ``top_error_counters``, ``top_reset_order``, ``top_regs``, ``top_fused_tile``, ``top_ni_latency``, ``top_fifo_order``, ``top_same_id_reads``, ``top_random_init``, ``top_uc1_fuses``, ``top_uc1_kill``, ``top_uc3_crc`` and ``top_uc3_cut`` passed with seed 1, and ``make ci`` runs every CI test. The 8 x 8 runs ``top_uc1_fuses_8x8``, ``top_uc1_fuses_hotspot_8x8`` and ``top_uc1_kill_8x8`` and the long ``top_uc3_crc_long`` belong to ``make regression`` and did not complete. Before the fault-tolerance units, the 21 runs took four and a half minutes with four jobs on eight cores. The same testbench, with the design and its checkers, was also built in Verilator 5.052, where ``top_smoke``, ``top_random``, ``top_ni_latency``, ``top_mesh_reset``, ``top_tile_reset``, ``top_reset_order`` and ``top_apb_mesh_reset`` pass with seed 1.

Assumptions
-----------

Where :doc:`interface` leaves a point open, the testbench assumes the following.

* A synchronous reset is held for at least 16 cycles of its own clock, and a port may still show its old state for up to four tile cycles after the reset is asserted.
* The NI timer of a tag starts within 8 mesh cycles of the request handshake, and the B or the first R beat of the SLVERR  reaches ``s_axi`` within 150 mesh cycles of the timeout, which leaves 86 cycles beyond the tag scan for the crossing and the release.
* An APB access that is in its setup phase when the mesh reset is asserted is waiting and completes with PSLVERR.
* A write to the FIFO register and any read data on inactive byte lanes are not checked.

Unit tests of the fault-tolerance units
---------------------------------------

The hardest units have testbenches of their own, registered beside the other unit tests.

============================  ==============================================================================================================
Tests                         What they check
============================  ==============================================================================================================
``probe_*``                   ``lnc_probe`` alone in a scripted router (``dv/probe``): commitment at K = 0 and 2, NACK and backtracking, busy refusal with a claim, COMPLETE with release and cache fill, KILL with rewind and retry in hold mode, DECERR notice for class 0 and drop for class 1, dead outputs under uncommitted and committed hops, the destination's local recovery VC, a dead input link, TTL in hold mode, turning back at the switch router. ``model_pipe_no_bypass`` and ``model_pipe_stall_only`` run the two pipeline counterexamples of *Protocol models*
``router_circuit_*``          the circuit datapath of ``lnc_router`` with a scripted probe model (``dv/router/tb_lnc_router_circuit.f``): binds of a normal and a recovery VC with a peek, hold and release with credits returned, rewind, sink and discard, a notice replacing a three-flit class 0 packet, a probe flit sent under full load without a credit, an upstream worm cut by a dead port, and a poisoned tail synthesized downstream
``bist_*``                    ``lnc_bist`` with ``lnc_ibuf`` under traffic (``dv/bist``): stuck-at-0, stuck-at-1 and transition faults in random RAM and sideband bits, each found within one sweep and retired with no flit lost or changed; spares exhausted, then VC depth shrinking, then port failure; a coupling fault that only the descending pass finds; a slot failing while it holds the only flit of a tail; held copies under test; a 2 x 2 mesh with the credit-invariant checker of ``dv/checkers`` across every link
``ibuf_circuit``              held reads, release and rewind under traffic, in every pool configuration
``ibuf_cancel``               a take cancelled after 1,023 cycles with no spare, its SHRINK given back with a GROW, and a RECALL that the sender answers only after the cancel given back with a GROW
``ibuf_recall``               takes on a port without traffic lent by recall within 16 cycles (14 at most at seed 1), a recall that meets a sender with every credit of its VC in use and completes once reads resume, and takes, returns and cancels under traffic with answers delayed by up to 12 cycles, so recalls race returns, SHRINKs and GROWs; the reference model checks the credit invariant, with YIELDs in flight, every cycle (``ibuf_min_recall``, ``ibuf_max_recall`` at the other sizes)
``fmgr_*``                    ``lnc_fmgr`` (``dv/fmgr``): fuses at boot, every in-field cause, fault-state messages between two routers over real links, router death seen by the neighbors, the propagation bounds of *Interface*, and the flood of fault records (``fmgr_flood``)
``reach_*``                   ``lnc_reach`` with modelled links on 4 x 4 and 5 x 3 (``dv/fmgr/tb_lnc_reach.f``): fuses, a group of live tiles cut off together, a neighbor whose own link died first, deaths that cross in flight, a reset, random deaths with lost messages; every cycle the published set holds every reachable tile, and it is exact within the stated time
``link_error_window``         exactly ERROR_THRESHOLD errors keep a link alive, and a burst split across a window edge kills it
``link_credit_changes``       runs of three and more SHRINK and GROW messages of one VC at one message per cycle, on a clean and a faulty line; a reference model checks every delivery, keeps the sender's counter within its depth after every message and checks the final depth and counter
``link_credit_recall``        RECALLs between SHRINK, GROW and RETURN of their own VC on a clean and a faulty line, then random recalls and changes on every VC; the far side answers with a YIELD from its counter, every RECALL finds the depth that the pool advertised when it sent it, and some RECALLs queue behind a pending depth change
``regs_fault``                FAULT_STATUS, FAULT_ENABLE, ``irq`` and FAULT_MAP through a mesh reset
``ni_recovery_eject``         packets ejected on recovery VCs of both classes while the normal VCs are full, with every credit back at the end
``ni_exclusive``              an exclusive read and write paired on one ID at the target, a pair failed by another master's write, and an exclusive write with no read
``probe_parallel``            two VCs of one port and class launch, bind and complete at once
``probe_handover``            a switch context takes its VC's next head while another VC's circuit is open
``probe_wait``                a launch refused only by the router's own circuits waits, then takes the freed recovery VC
``bist_idle``                 with a spare retired, a full sweep with traffic on one VC only and a full sweep without traffic complete without a cancel, every take within 20 cycles at a mesh port (15 and 14 cycles at seed 1), and a take whose RECALL the sender does not answer is given back within 20 cycles of clearing BIST_ENABLE (``bist_local_idle`` at the local port, which does not recall)
``router_bist_sweep``         one router at BIST_PERIOD 1,024 and BIST_RETENTION 16 with the four other inputs loaded and no traffic into the east input: a sideband bit stuck at 1 in slot 10 and a slow-to-rise word bit in slot 33, both in VCs without traffic, are retired within one sweep plus one period (117,760 cycles), with no take cancelled and every packet delivered (regression)
``circuit_fused_detour``      2 x 2 with router (1,1) fused off: packets from (0,1) to (1,0) detour through (0,0) one at a time, with one identity repeated after the previous packet arrived, beside DECERR traffic to the dead tile and under load, every one delivered with no DECERR, and the mesh drains. ``circuit_fused_detour_parallel`` (regression) adds packets of equal identity on separate VCs at once
``router_age``                a head that waited 200 cycles behind an output without credits leaves with its age raised, and overtakes a fresh head of equal hop age downstream
``ni_write_tag_reuse``        128 OKAY writes with up to 32 outstanding finish within 2,000 cycles at a drain bound of 1,311, which fails if tags are held after a good response
``ni_read_beat_resp``         SLVERR on a middle beat of a read burst reaches the initiator on that beat alone, and 128 EXOKAY exclusive bursts finish within 2,000 cycles
``ni_reset_read``             mesh resets at shifting times around the return of the first read after a tile reset; no RVALID while the NI's mesh side is down, except to continue a held beat or a burst in progress
``probe_identity``            two packets of equal class, msg, source, destination and return handle detour through one router at once, and a hop of the same launch is still refused as a loop
``probe_k_carried``           a hop uses the K that the probe carries, not its own tile's
``probe_notice_circuit``      a notice whose port dies before its grant is withdrawn and sent by a circuit
``router_circuit_reroute``    a head that won a VC toward a link that dies switches to a circuit, its VC comes back free with its credits unchanged
``router_circuit_late``       a head read toward a link whose dead flag rises two cycles later, and a single-flit packet with the head behind it: both come back to their VC, switch to a circuit and leave once
``ni_stale_response``         a read and a write held at the slave past NI_TIMEOUT, the tag reused with a new generation, the late answers discarded and counted in CNT_LATE
``ni_stale_tile_resets``      32 tile resets while a held response is out, then the tag reused with a new generation
``ni_timeout_write_order``    a slave holding a timed-out write, an old write and an old read overtaken in the network: the order rule after a timeout
``ni_cut_write``              a write request cut by a tile reset while its VC has no credit, with the next packet of the source queued: the
                              cut packet ends with a poisoned tail before the next head; ``ni_cut_response`` (and ``_w64``) the same for a
                              read response
``ni_stale_write_flit``       a mesh reset while a write's tail waits in the write packetizer, then writes and reads again: the stale flit
                              is dropped and the later requests complete; ``ni_stale_write_discard`` (and ``ni_stale_write_flit_w64``) the
                              same with the packetizer discarding
``ni_mesh_reset_order``       a write held at the slave over a mesh reset and the line written again on the same AWID: nothing is raised on
                              ``m_axi`` while a request from before the reset is open, and the read-back returns the later data
``ni_mesh_reset_queue``       same-ID reads and writes queued at the initiator when a mesh reset comes: none reaches a slave after the
                              reset, and each ends with SLVERR
``ni_mesh_resets_before_w``   2 or 3 writes taken without their W beats, then 1 to 9 mesh resets (4 and 8 in every run) before the W
                              beats: each write ends with SLVERR and none reaches a slave, and a later write and read run;
                              ``ni_mesh_resets_before_w_w64`` the same at 64-bit flits
``ni_exclusive_busy``         an exclusive read then write on one thread, with ``a_sync_in_registered`` checking that the busy and unusable
                              vectors reach their synchronizers from a register
``link_heartbeat_lower``      HEARTBEAT_TIMEOUT lowered on both ends of an idle link in one cycle, at every point of the heartbeat spacing
                              and for random pairs: the link stays alive, and a cut direction dies 14 to 20 cycles after a write of 16
``probe_claim_cfg``           a claim set at PROBE_TTL and BACKOFF_LIMIT 255 keeps its timer when the budgets are lowered, and the next
                              claim loads the timeout of the new budgets
============================  ==============================================================================================================

The ``fmgr_*`` and ``reach_*`` tests also pass when built by Verilator (for example ``make test-verilator T="fmgr_causes fmgr_flood"``). The 4 x 4 list of ``reach_*`` took 1,227 s to build on the loaded machine, with a largest process of 1.7 GB. Verilator 5.052 keeps one copy of a ``$past`` or ``|=>`` operand for all generate blocks of a module when the operand names only signals declared in the block, so every block checks with the values of the first. A checker in a generate block must therefore register such a value itself, as ``a_received`` of ``lnc_fmgr_chk`` does for each link.

Every NI unit test fails if RVALID is raised while the NI's mesh side is down. ``lnc_axi_ni_rob_chk`` checks that no reorder-buffer word is read in the cycle it is written. The router scoreboard accepts a head age between the hop's value and that plus one step per 16 cycles since the head was sent, and ``lnc_alloc_out_chk`` checks that the one-hot VC and switch grants match the binary ones.

Circuit tests
-------------

The circuit testbench (``dv/circuit``) checks probes, circuits and link death on a grid of ``lnc_router`` instances without network interfaces. Every tile has one router, and the testbench joins ``link_tx_*`` of each router to ``link_rx_*`` of its neighbor at the opposite mesh index. A synthetic source drives the local ``inject`` port on the normal VCs with the credits that ``inject_credit`` returns, and a synthetic sink takes ``eject`` and returns a credit on ``eject_credit`` for every VC of both classes, because circuits end on a local recovery VC. The testbench is written from *Architecture*, *Protocol models*, *Interface* and the router's ports, and the expected values come from its own model.

You run the tests like any other registered test:

.. code-block:: sh

   make test T=circuit_boot_link_k2 BUILD=build/circuit
   make test T=circuit_drain SEED=2 BUILD=build/circuit

Every run prints its progress and the counts of each phase, and ends with ``PASS circuit_<test>`` or ``FAIL circuit_<test>``. Each failed check prints one line that starts with ``CASE`` and gives the test, the seed, the cycle, what the model expected and what the ports showed. A run stops after 30 cases, and a cycle watchdog per test ends a hung run with a case and ``FAIL``. The file lists bind every unit's checker, and a failed assertion fails the run even when the testbench prints ``PASS``.

Harness
~~~~~~~

The mesh size, flit width and VC counts are set by defines (``TB_CIRCUIT_X``, ``TB_CIRCUIT_Y``, ``TB_CIRCUIT_FLIT_W``, ``TB_CIRCUIT_NUM_VC``, ``TB_CIRCUIT_NUM_RVC``, ``TB_CIRCUIT_VC_DEPTH``, ``TB_CIRCUIT_RVC_DEPTH``) in the file lists. K, PROBE_TTL, DETOUR_LIMIT and BACKOFF_LIMIT reach every router through ``cfg`` and can be overridden by the plusargs ``+k``, ``+ttl``, ``+detour`` and ``+backoff``.

=============================  ======================================================================
File                           Contents
=============================  ======================================================================
tb_circuit.sv                  routers, link wiring with the fault controls, test selection
tb_circuit_if.sv               local ports, fuses, configuration, fault controls and router status
tb_circuit_pkg.sv              fault model, packet, scoreboard, source, sink and link monitor
tb_circuit_test_pkg.sv         environment, link-death triggers and every test
tb_circuit.f                   4 x 4, FLIT_W 256, three recovery VCs per class
tb_circuit_3x3_rvc1.f          3 x 3 with one recovery VC per class, as in the probe model
tb_circuit_4x4_rvc1.f          4 x 4 with one recovery VC per class
tb_circuit_8x8_w128.f          8 x 8, FLIT_W 128
=============================  ======================================================================

Faults at boot are set by the fuses. A dead link sets ``fuse_link_dead`` at both ends and the neighbors' ``fuse_neighbor_link_dead``. A fused-off router gets ``fuse_tile_dead``, and its neighbors get ``fuse_neighbor_dead`` and four dead links for it. A mesh-edge port is a fused dead link with ``link_rx_valid`` low, and its missing neighbor reads as dead. After every reset the testbench checks ``fault_map`` and ``router_dead`` of every router against the fuses.

Faults in operation are made on the testbench's own link wires. A cut holds ``link_rx_valid`` low in one or both directions, and a corruption flips the lowest CRC bit of every word, so the link dies by its heartbeat timeout or its error threshold. ``soft_link_dead`` stays low.

Reference model
~~~~~~~~~~~~~~~

The model holds the fault map in force. For each packet it walks the XY path from the source and finds the switch router, the first router whose XY port is dead. From there it decides whether the destination is reachable under the DECERR rule of *Architecture*. It takes the fewest non-productive hops over live links and routers, compares them with DETOUR_LIMIT, and then walks the probe search depth first in all 24 orders of the mesh ports, productive ports first, counting a TTL unit per forward hop and per backtrack. If every order finds the destination within PROBE_TTL less 2, the packet must be delivered. If no path within the detour limit exists, a class 0 packet must get a notice (when the notice's own path reaches the source) and a class 1 packet must be dropped. Any other packet may be delivered or answered, and the run prints how many there were.

Each packet carries its source, destination and sequence number in the head's return handle and in bits 95:64 of the head, and in bits 63:24 of every body flit, with hashed check words above them. The scoreboard keys packets by source and return handle. The sink checks the following.

* A packet is delivered exactly once, at its destination, intact and in order, on a VC of its class. A packet with a switch router arrives on a local recovery VC, and a packet on a live XY path on a normal VC.
* A notice is a single class 1 flit (``PKT_NOTICE``, resp DECERR) at the packet's source, with the packet's return handle and msg. Its latency, from the head on the source's ``inject`` to the notice on its ``eject`` plus 2, is printed and checked against B_DECERR where the test says so.
* Every class 1 drop shows as ``events.probe.class1_dropped``, and every notice as ``events.probe.decerr_notice``.
* No ejection buffer holds more flits than its depth.
* A packet cut by a link death is delivered poisoned, intact or not at all, never twice, never with a corrupted unpoisoned flit and never with a notice.

A packet counts as cut when any of its flits, or a probe of its circuit, was seen on a link that is being killed and it was not finished when either end reported the link dead.

The link monitor reads every word that a router sends, keeps the words whose sequence number is the next one (so replays are not counted twice), and checks the circuit rules that show on the wire for every hop and VC:

* a probe only on a recovery VC that is free (no probe, packet or KILL since it was last freed by NACK, ABORT, or the tail and COMPLETE)
* a data head on a recovery VC only after a probe reserved the hop and ACK(0), COMPLETE, or K = 0 outside hold mode committed it
* no NACK on a committed hop, and no ACK, NACK, KILL or second COMPLETE after COMPLETE
* flits of one packet only between its head and tail on every VC, normal VCs included

It also counts probes, NACK, KILL, COMPLETE and ABORT messages and records the hops of each packet's probes and data for the directed tests.

Tests
~~~~~

The tests registered with ``regression_test`` in ``dv/circuit/tests.mk`` run in the regression only. Among them ``circuit_smoke``, ``circuit_boot_link_k2``, ``circuit_use_case1_short`` and ``circuit_death_router`` left CI with twins that stay there (*Continuous integration*). All use seed 1 unless the table says otherwise.

==================================  ===============  ===================================================================================================
Test                                Mesh             What it checks
==================================  ===============  ===================================================================================================
circuit_smoke                       4 x 4            400 random packets of 1 to 12 flits, both classes, sinks holding credits now and then; no probe and no recovery VC flit
circuit_boot_link_k0 to _k4         4 x 4            link (1,1)-(2,1) dead at boot; packets of 1, 2, 12 and 24 flits of both classes both ways through the circuit one at a time, then together with 80 random packets, at K = 0 to 4
circuit_case_<name>                 3 x 3, 1 RVC     the nine counterexamples of ``dv/tests/cases`` (see below), TTL 12, detour limit 2
circuit_cache_fault                 4 x 4            a hop of a finished circuit two hops past the switch router dies, the same route is followed again, then a hop dies while the next probe follows the cache
circuit_last_rvc                    4 x 4, 1 RVC     circuits from (0,0) and (0,3) both need (1,1)>(2,1), at 16 offsets and lengths
circuit_budget_backtrack            4 x 4            detour limit 1, links (1,0)-(2,0), (1,1)-(2,1), (1,2)-(2,2) dead; the probe from (1,2) must go north first and come back to (1,2) before it goes south
circuit_review_row7                 8 x 8            design review row 7 at K = 1 and detour limit 1, probe from (3,3) (see below)
circuit_unreachable                 4 x 4            router (2,2) fused off and tile (0,3) cut off; class 0 requests from three sources, one at a time, answered by a notice within B_DECERR, class 1 packets dropped, then five more under 0.005 packets/node/cycle of background load
circuit_drain                       4 x 4            seeds 1 and 2; three random dead links that leave every pair reachable, random traffic for 2,000 cycles, then every packet answered within B_DRAIN
circuit_death_worm                  4 x 4            a 32-flit worm over (1,1)-(2,1) with that link killed before it arrives, after flit 5 has crossed (one direction cut) and after its tail has crossed
circuit_death_circuit               4 x 4            design review row 6: a link past the switch router dies under a committed 32-flit circuit (cut at K = 2, CRC errors at K = 0); no notice, at most one delivery
circuit_use_case1_short             4 x 4            the use case 1 measurement on 4 x 4 with two dead links, 1,000-cycle window
circuit_reroute                     4 x 4            a link killed with FAULT_SET one cycle before, in and after a head wins its VC toward it, at zero load and behind a blocker; the packet arrives once and intact, by a circuit where no flit had left
circuit_notice_dead_port            4 x 4            tile (2,3) fused off and the west link of (2,2) dead, fused and killed in operation; the DECERR notice leaves by a circuit within B_DECERR, and a response to the tile is dropped
circuit_death_router                4 x 4            router (1,1) cut on the wire under eight 32-flit worms of both classes in X and Y; every worm arrives once, poisoned, with the link credit checker and the buffer credit assertions on, then traffic goes around
circuit_mixed_k                     4 x 4            K = (x + 2y) mod 5 per tile; every probe carries its switch router's K and every ACK matches it (``circuit_mixed_k_full`` in the regression)
circuit_drain_8x8 (regression)      8 x 8            seeds 1 to 3; six random dead links and one fused-off router, random traffic for 4,000 cycles, B_DRAIN
circuit_use_case1 (regression)      8 x 8            seeds 1 to 3; uniform random 4-flit packets at 0.1 flits/node/cycle, fault-free and with six dead links drawn from the seed on the same traffic; mean latency from head injected to tail ejected, their ratio (target at most 2), the packets that arrived on a local recovery VC, probe launches and NACKs; then one router fused off as well, and class 0 requests to it under the same load each answered within B_DECERR
circuit_probe_timing                4 x 4            one dead link, (1,1)-(2,1) with packets from (0,1) on circuits of 3 and 4 hops, then (1,0)-(2,0) with packets from (0,0) on circuits of 4 and 5 hops, one packet at a time, both classes, K = 0 to 4; the launch, every forward step of the probe and every ACK step, checked against PROBE_LAUNCH_MAX, PROBE_FORWARD_HOP_MAX and ACK_HOP_MAX
circuit_read_on                     4 x 4            link (1,1)-(2,1) dead; from the local port of (1,1) on one class 0 VC, a switching packet, two packets that leave by live ports, a second switching packet and one more, at zero load and at 0.05 flits/node/cycle elsewhere; the wait of each behind the switching packets, checked against ``read_on_bound``
==================================  ===============  ===================================================================================================

``circuit_probe_timing`` and ``circuit_read_on`` take every time from the link words and the local ports. The launch runs from the switching head on the link into the switch router (on ``inject`` when the switch router is the source) to the first probe of the packet on a link. A forward step runs from a probe on one hop to the same probe, by its launch tag, on the next hop, and an ACK step from ACK(d) on one hop to the ACK(d - 1) that the upstream router passes on. No ACK is passed on at K = 0, nor on a circuit of no more hops than K, so those circuits give only the launch and the forward steps. The limits are the constants ``PROBE_LAUNCH_MAX``, ``PROBE_FORWARD_HOP_MAX`` and ``ACK_HOP_MAX`` of ``tb_circuit_pkg``, the figures of *Probe unit*, "Circuit timing". A packet's wait in ``circuit_read_on`` is the cycle its head leaves the router (its first probe for a switching packet), less the cycle it would leave if every packet ahead of it moved at one flit per cycle, less its own time alone. It must stay within the sum of ``read_on_bound(K, F)`` over the switching packets ahead of it, the launch, K forward and K ACK steps and their F flits.

The model counterexamples run on 3 x 3 with one recovery VC per class, because the testbench cannot stop a router at a given step. Each test repeats the case's packets at a range of offsets, or cuts a link when the monitor sees the case's packet cross a given hop, and then sends four more packets over the same switch router so that a recovery VC or claim left behind shows as a packet that never arrives.

==========================  ===========================================================================================
Case                        How the test makes it
==========================  ===========================================================================================
busy_ttl_reachable          younger 1-flit and older 2-flit packet from (0,0) to (2,0) at ten offsets, the destination holding credits; both delivered
busy_ttl_unreachable        (2,1) and (1,2) to the cut-off (2,2) at eight offsets; one notice each within B_DECERR, then a circuit from (1,2) to (2,1)
cut_fragment_complete       link out of (1,1) cut as the head crosses it; one poisoned delivery
pipe_no_bypass              circuits into (1,1) from the west and the south at 24 offsets, north of (1,1) a dead end, K = 1
pipe_stall_only             the same with (2,1) a dead end east of (1,1), so the west circuit gets ACK(1) and NACK
stale_claim                 (1,1)-(2,1) cut as the older packet's probe crosses it, the younger packet 30 cycles later
stale_fragment_refusal      (0,1)-(1,1) cut as the probe crosses it, at K = 4 so that no data reaches the cut hop before the heartbeat timeout; the packet must arrive intact
switch_port_retry           older and younger packet at (0,0) two cycles apart; at most four launches at (0,0) while the older circuit holds the port
tail_release_complete       one 2-flit packet at K = 0 and four more on the same route
==========================  ===========================================================================================

The five dead links of design review row 7 are not given with the case, so the test uses (3,3)-(4,3), (4,4)-(5,4), (4,4)-(4,5), (4,3)-(5,3) and (4,3)-(4,2), with packets from (0,3) to (5,6). The switch router is (3,3). East of (4,4) and north through (4,3) the probe is stuck with its one detour spent, and the only path runs south from (3,4) through (3,5). The test requires every packet to arrive and prints how often a probe entered (4,4).

What the circuit tests leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Network interfaces. Notices and poisoned packets are checked at the router's local port, not as AXI responses.
* The exact step order of the model cases, which the testbench reaches only by timing.
* Credit counts on the links. A recovery VC counts as free on the wire once its tail and COMPLETE have passed, not when its last credit is back.
* Buffer faults and ``soft_link_dead``.


Top-level fault injection
-------------------------

Faults reach the memory build through the fuses at a mesh reset and through forces on the link wires between tiles (``link_rx_valid`` and ``link_rx_word`` of ``lnc_mesh_axi``). A force is placed at the falling edge of the mesh clock, and the receiver captures the word at the next rising edge.

============  ================================================================================================
Fault         Force
============  ================================================================================================
CRC error     1 to 3 random bits of the next valid word in one direction are inverted for one cycle
Link death    both directions of a link deliver nothing from then on, so each end declares it dead by its
              heartbeat timeout
Router death  the four links of one tile die together, so the tile is cut off
============  ================================================================================================

The reference model labels the connected parts of the mesh over live links and live routers. A transaction between two tiles of one part must complete exactly once with the slave's response and data, whatever path it takes. A transaction to a fused-off tile or to a tile in another part must complete with DECERR without reaching its target, or, under load, with SLVERR no earlier than NI_TIMEOUT - 8 mesh cycles after the request was accepted. When a test kills a link, a transaction that is outstanding, queued, or accepted within 1,000 mesh cycles after the cut, and whose XY path meets a fault, may complete as predicted, with SLVERR, or with DECERR once its target is cut off. It must still complete exactly once and in per-ID order, and an OKAY read must return the predicted data.

``top_uc1_fuses`` offers the same traffic twice, to the fault-free mesh and, after a mesh reset, with the dead links fused. The latency of every packet is taken as for the NI-to-NI figure. The run prints the offered load, both means, their ratio and the busy NACKs per probe hop seen on the links. The ratio is held to its target of 2 on 8 x 8 only, where the requirement sets it. Its ``FIGURE`` line gives the ratio, both means and the packets that switched to a circuit, counted on the link wires as the first attempts: probes out of hold mode, each launch tag once. ``top_uc1_kill`` prints the same line, with the deaths in operation in place of the fuses.

``top_uc1_group_cut_8x8`` computes, from its fault set, the use of the recovery VCs of every link direction and class by the circuits of its load, with the hold estimates and C_LINK of *Architecture*, and prints the largest. Above 1, a transaction between connected tiles whose path meets a fault may end with SLVERR, and only by the NI timeout. ``top_uc1_group_cut_8x8_inside`` offers half the load and fails if its use is above 1.

Buffer test acceptance
----------------------

The in-field buffer test (use case 2) is accepted in two testbenches in ``dv/top_bist``. ``tb_top_bist`` drives the 4 x 4 memory build through its ports with the agents, reference model and scoreboard of the top-level testbench. It adds fault injection into the slot pools, an interrupt monitor and a credit-invariant checker (``lnc_credit_link_chk``) on every link direction. ``tb_bist_cost`` is a mesh of ``lnc_router`` instances with the synthetic sources and sinks of ``dv/mesh`` and measures what the test costs in accepted throughput, running the same traffic twice, with the test off and with BIST_PERIOD 1,024.

A fault sits in one cell of one slot, a RAM word bit or a sideband bit, at the paths of *Fault injection points* in *Input slot pool*. A cell can be stuck at 0 or 1, slow to rise or fall, or the victim of a coupling fault that inverts it whenever a write raises the aggressor bit in the slot below. The testbench sets each faulty cell again at every falling edge of the mesh clock, so every read sees the faulty value. Slots are not filled at time zero. An unwritten slot holds unknown values, and ``lnc_ibuf_chk`` checks that none of them reaches the front, the read port or a control output.

A stuck-at or transition fault must be reported within T_DETECT = 2 N max(BIST_PERIOD, 2 BIST_RETENTION + 48) + BIST_PERIOD + 200 cycles, where N is the pool size. A coupling fault must be reported only after the descending pass has tested its pair.

=========================  ===================================================================================================  =======  ==========
Test                       Checks                                                                                               Seeds    Set
=========================  ===================================================================================================  =======  ==========
top_bist_off               random traffic with the test off, no retirement, every transaction exactly once                      1        regression
top_bist_coupling          one coupling fault, no traffic: found only after the descending pass has tested the pair             1 2      regression
bist_cost_4x4              throughput cost on 4 x 4 at 0.3 flits/node/cycle, 5,000-cycle window                                 1        regression
top_bist_detect            one fault in a RAM word bit of each of six random pools under traffic: each reported within          1 2      regression
                           T_DETECT, no corrected or poisoned read afterwards, SPARES_FREE 1 with the test idle
top_bist_detect_side       the same with the faults in sideband bits                                                            1        regression
top_bist_spares            two faults in one pool, then two more: each within T_DETECT, VC depths add up                        1        regression
top_bist_port_fail         every slot of one mesh pool faulty: PORT_FAILED within T_DETECT, the link dies, traffic routes       1        regression
                           around it
top_bist_local_fail        every slot of one local pool faulty: PORT_FAILED, all four links dead, DECERR to and from the tile   1        regression
top_bist_tail              a fault in the slot of a tail flit that waits at the front of its VC: the packet arrives intact      1        regression
top_bist_acceptance        all phases at BIST_PERIOD 1,024                                                                      1 2      regression
top_bist_coupling_1024     the coupling test at BIST_PERIOD 1,024                                                               1 2 3    regression
bist_cost                  throughput cost on 8 x 8 at 0.3 flits/node/cycle, 4-flit packets, at most 3%                         1 2      regression
=========================  ===================================================================================================  =======  ==========

``top_bist_off``, ``top_bist_coupling``, ``bist_cost_4x4``, ``top_bist_detect``, ``top_bist_detect_side``, ``top_bist_spares`` and ``top_bist_tail`` pass with seed 1, and ``bist_cost`` seed 1 gave 0.3007 flits/node/cycle with and without the test, a loss of 0.00%. After credit recall, ``top_bist_local_fail`` ran to its verdict at seed 1 in 213 s and fails: tile 3's local port had not failed 4,616 cycles after every slot went bad, at T_DETECT, with 30 of 34 slots retired, and all 1,249 transactions completed with OKAY. ``top_bist_port_fail`` ran to its verdict at seed 1 in 304 s and fails: tile 14's north pool failed 3,221 cycles after the faults (bound 7,688) after 48 retirements and the link died, but three reads on that link were answered SLVERR before the test's poll saw the failure, and the poll found no PORT_FAILED interrupt 43 cycles after it (*Known issues*). The rest of this paragraph predates credit recall. ``top_bist_local_fail`` failed then too: PORT_FAILED comes 29 retirements and 5,141 cycles after the faults, 525 cycles after T_DETECT, because each test of a fully faulty pool also retires a slot and borrows an entry and takes about 159 cycles instead of the 64 the bound assumes. Link death, DECERR and every one of its 1,238 transactions are then correct. ``top_bist_port_fail`` reached PORT_FAILED 5,777 cycles after the faults (bound 7,688) with 30 retirements and the link died, but the run did not complete. Regression seed 2 of ``top_bist_detect`` and ``top_bist_coupling``, ``top_bist_acceptance``, ``top_bist_coupling_1024`` and ``bist_cost`` seed 2 were not run. While a test runs, a pool may show up to min(2, retired) entries less than its settled depth, because after the second retirement two slots are out and each borrows an entry.

Sizes and parameters
--------------------

The top-level suite of the memory build runs at every mesh size and parameter extreme of the specification. A file list ``dv/top/tb_top_<X>x<Y>.f`` sets the testbench defines ``TB_TOP_MESH_X``, ``TB_TOP_MESH_Y``, ``TB_TOP_FLIT_W``, ``TB_TOP_NUM_VC`` and ``TB_TOP_VC_DEPTH``, and every test name ends in its build's size (for example ``top_smoke_2x2``). The register test computes the expected BUILD_INFO and VC_DEPTH values from the build parameters. On 2 x 2, ``uc1_fuses`` fuses a single link, because two dead links would split the ring of four, and ``uc1_kill`` is not run. At 16 x 16, ``decerr`` is not run, because every tile field then names a tile.

=====  ======  ======  ========  =====================================================  ============================  ==========
Size   FLIT_W  NUM_VC  VC_DEPTH  Tests                                                  Result                        Set
=====  ======  ======  ========  =====================================================  ============================  ==========
2x2    64      1       4         smoke, regs, decerr, tile_reset, uc1_fuses             pass                          CI
2x2    64      1       4         random                                                 pass                          regression
3x5    512     3       16        smoke, regs, decerr, random, tile_reset, uc1_fuses,    pass                          regression
                                 uc1_kill
16x2   256     2       8         smoke, regs, decerr, tile_reset, random                pass                          regression
16x2   256     2       8         uc1_fuses, uc1_fuses_inside                            pass                          regression
16x2   256     2       8         uc1_fuses_over                                         pass, 8 SLVERR by NI_TIMEOUT  regression
16x2   256     2       8         uc1_kill                                               not rerun                     regression
16x16  256     2       8         smoke, random                                          not completed                 regression
=====  ======  ======  ========  =====================================================  ============================  ==========

All runs are seed 1, ``make test T=<test>_<size>``. The 16 x 2 use case 1 runs are named ``top_uc1_fuses_16x2``, ``top_uc1_fuses_16x2_inside`` and ``top_uc1_fuses_16x2_over``, and ``dv/top/tests.mk`` works out the circuit capacity of their fault set. They ran before the testbench's load accounting was corrected, so at about 1.2 times their nominal load: ``top_uc1_fuses_16x2`` completed every transaction with OKAY (ratio 9.29, 29.3 against 271.9 cycles), and ``top_uc1_fuses_16x2_inside`` likewise (ratio 3.09, 28.1 against 86.9 cycles, no busy NACK). ``top_uc1_fuses_16x2_over`` ended 8 transactions around the faults with SLVERR, each after NI_TIMEOUT, and every other one with OKAY and its data (ratio 9.79, 36.3 against 355.0 cycles). Use case 1 on these builds gave a latency ratio of 2.46 on 2 x 2 with one dead link and 5.02 on 3 x 5 with two. The 16 x 16 list is built by Verilator only, because a 4 x 4 top already takes 3 to 4 GB in the simulator. With the plan made from the tile's header, no verilation of it takes more than 1.4 GB. The tile's verilation takes 0.8 GB and makes 75.7 MB of C++, as at 8 x 8, and the rest takes 1.4 GB and makes 136 MB of C++, against 37 MB for the 8 x 8 list. The 16 x 16 list builds at 256-bit flits with no process above 1.8 GB, but the rest's C++ compiles slowly. On the shared machine, at a load of 25 to 37, the build took 71 minutes with the rest compiled without optimization, and ``top_smoke_16x16`` then did not reach the end of reset (mesh cycle 40) in 7 minutes, so it was stopped. Samples of that run were in the rest's trigger evaluation, which runs at every tile clock edge. ``top_smoke_16x16`` and ``top_random_16x16`` have no result. In the simulator, the 8 x 8 acceptance run ``top_uc1_fuses_8x8`` reached cycle 6,000 of its faulty phase with 2,110 of 2,560 requests completed, all OKAY, and then reached its time-out, so it printed no ratio. Built by Verilator (``make test-verilator T=top_uc1_fuses_8x8``), seed 1 runs whole in 724 s and 240 MB and fails its latency check. Each of the 2,560 transactions of both phases completed once with OKAY and its data, and the mean latency is 26.7 mesh cycles fault-free and 184.2 with the six dead links (worst 76 and 2,294), a ratio of 6.91 against at most 2. The links carried 8,856 probe hops in the faulty phase, with 317 busy and 20 other NACKs, 207 KILL, 207 ABORT and 8,312 COMPLETE messages. With ``+verilator+error+limit+100`` the run goes on past that check, and all eight requests to the fused-off tile and the cut-off tile completed with DECERR, the slowest 140 mesh cycles NI to NI (157 at the ports) against a bound of 3,840. ``top_uc1_fuses_hotspot_8x8`` (10% of the requests to tile 36) fails the same check in the same build at seed 1 with the same six fused links. Each of the 2,560 transactions of both phases completed once with OKAY, and the mean latency is 27.3 mesh cycles fault-free and 174.4 with the dead links (worst 138 and 2,372), a ratio of 6.38. The links carried 9,177 probe hops in the faulty phase, with 605 busy and 14 other NACKs, 278 KILL, 278 ABORT and 8,280 COMPLETE messages. All eight requests to the fused-off tile and the cut-off tile completed with DECERR, the slowest 106 mesh cycles NI to NI (124 at the ports) against 3,840. The run took 598 s of processor time and 205 MB. This Verilator build of the 8 x 8 list predates the present probe unit, router and NIs, so both ratios must be measured again. ``top_uc1_kill_8x8`` has not completed in either build.

The stream build's top-level suite runs ``smoke`` and ``random`` at the same sizes and parameter sets. A file list ``dv/top_axis/tb_top_axis_<X>x<Y>.f`` sets ``TB_TOP_AXIS_MESH_X``, ``TB_TOP_AXIS_MESH_Y``, ``TB_TOP_AXIS_FLIT_W``, ``TB_TOP_AXIS_NUM_VC`` and ``TB_TOP_AXIS_VC_DEPTH``, and the test is named after its size with ``+name`` (for example ``top_axis_smoke_3x5``). The fault tests stay at 4 x 4, because they pick their tiles by index.

=====  ======  ======  ========  ===============  ============================  ==========
Size   FLIT_W  NUM_VC  VC_DEPTH  Tests            Result                        Set
=====  ======  ======  ========  ===============  ============================  ==========
2x2    64      1       4         smoke            pass                          CI
2x2    64      1       4         random           pass                          regression
3x5    512     3       16        smoke, random    pass                          regression
16x2   256     2       8         smoke, random    pass                          regression
16x16  256     2       8         smoke, random    not run                       regression
=====  ======  ======  ========  ===============  ============================  ==========

All runs are seed 1, ``make test T=top_axis_<test>_<size>``. Every message was delivered whole and in order, with no mark and no loss. The simulator took 0.8 GB at 2 x 2, 1.7 to 2.0 GB at 3 x 5 and 2.6 to 2.8 GB at 16 x 2. ``top_axis_random_3x5`` ran 2,585 mesh cycles in 1,697 s and ``top_axis_random_16x2`` 3,122 in 1,875 s, because the simulator had fallen back to its slower mode on the loaded machine, so their time-outs are 3,600 s. The 16 x 16 stream list, like the memory build's, needs a Verilator build and was not run.

Stream build
------------

The stream build is verified at two levels. ``dv/axis_ni`` runs ``lnc_mesh_axis`` on a 2 x 2 mesh with every checker bound. Every tile sends on four channels to fixed destinations with the channels interleaved beat by beat, and each beat's data carries its source, channel, message and beat numbers, so every delivered beat is checked for order, TKEEP, TLAST, TUSER, TDEST and TID. A segment is lost by forcing the receiver's poison input. A late segment is made from a lost one: its flits are kept and offered to the receiver again by forcing its inputs while the ejection is held. Credit packets are dropped by forcing their valid low. The testbench also counts stream data heads at each injection port and notices at each ejection port and compares them with the per-channel counters.

``dv/top_axis`` drives the 4 x 4 stream build through its ports only and is written from :doc:`interface` and :doc:`stream`. Random sources and sinks send random lengths, TKEEP, TIDs and destinations with gaps and channel interleaving. A channel changes TDEST only once its burst is delivered, and one sending channel at a time holds a TID toward a receiving tile. A reference model checks per-channel order, exactly-once delivery, the data, TID, TDEST and TUSER, and allows a loss only after a fault or a reset, in which case the message must end with TUSER on its last beat or on an added TKEEP=0 TLAST beat. A segment or a credit is lost by recognizing its head on the sending tile's link word and forcing the receiving tile's link valid low from then on, so the link dies by heartbeat and takes that packet with it. CI shortens the drain bound through ROUTE_CFG (``+short_bounds``).

==============================  =====================================================================================================  ==========
Test                            Checks                                                                                                 Set
==============================  =====================================================================================================  ==========
axis_smoke, axis_smoke_w64      full delivery on every channel and every credit home at the end                                        CI
axis_backpressure               the same with random TREADY gaps                                                                       CI
axis_lost_segment               one segment lost: exactly one skip, TUSER on its message, STREAM_SKIPPED and CNT_TIMEOUT 1             CI
axis_lost_segment_ch0           the same with the segment lost on channel 0, whose sender is tile 2                                    CI
axis_lost_last                  the segment holding TLAST lost: the added TKEEP=0 TLAST TUSER beat                                     CI
axis_lost_credit                credit returns dropped: the credits come back through syncs                                            CI
axis_tile_reset                 a tile reset: the sender restarts, the receiver discards                                               CI
axis_mesh_reset                 a mesh reset in mid traffic: open messages end with the added beat, every credit home                  CI
axis_decerr                     exact CNT_DECERR per tile with a fused-off tile                                                        CI
axis_registers                  STREAM_CFG, STREAM_STATUS, the per-channel counters, COUNTER_LIMIT and CNT_CLEAR                       CI
axis_decerr_detour              traffic around a fused-off tile on 2 x 2                                                               regression
axis_lost_final                 the segment with TLAST lost on a channel that then goes quiet: the message ends with the added beat    CI
axis_lost_final_timeout         the same with STREAM_TIMEOUT 150                                                                       CI
axis_late_segment               a lost segment offered again with its tail in the cycle its number is skipped: the copy dropped and    CI
                                counted in STREAM_DROPPED, the segment skipped once, every other beat in order
axis_lost_boundary              the segment with TLAST lost together with the next message's first segment: the added beat before      CI
                                the next message's surviving beats, TUSER on that message's last beat
axis_lost_first                 segment 0 of a channel lost after power-up with every message longer than one segment: the first       CI
                                message delivered from its next segment with TUSER, STREAM_DROPPED 0 on every channel
axis_throughput                 the rate of one channel with messages of 1 to 23 beats                                                 regression
axis_decerr_overtake            the same as axis_decerr with every sender's notices handed on in reverse order within a window of      CI
                                64 cycles, so a later segment's notice overtakes the first segment's: CNT_DECERR one per message
axis_lost_return                a cut link and no detour at the receiving tile, so credits cannot return while segments arrive: the    CI
                                channel marked UNREACHABLE, ``s_axis`` held for at most 17 NI_TIMEOUT + 2 B_DRAIN + 64, CNT_DECERR
                                one per message not delivered whole
axis_dest_move                  one channel alternates between single-beat messages to a fused-off tile and messages to a live         CI
                                tile: notices of the old generation mark nothing, every message to the live tile arrives whole,
                                CNT_DECERR one per message to the dead tile
axis_tile_reset_storm           forty resets of random tiles for 1 to 12 tile cycles, 30 to 300 mesh cycles apart, under traffic with  CI
                                TVALID one cycle in three: no checker fires, and a last round of messages arrives whole
axis_mesh_reset_storm           the same with forty mesh resets of 1 to 10 cycles                                                      CI
regs_stream                     STREAM_CREDITS and STREAM_TIMEOUT fields, reset values and refused writes                              CI
top_axis_smoke                  one message per channel, 4 x 4                                                                         CI
top_axis_random                 random all-to-all traffic with backpressure                                                            regression
top_axis_credit_stall           one channel's sink stalled until s_axis holds, other channels flowing                                  regression
top_axis_credit_loss            the last credit return of a burst lost: repaired by the sync                                           regression
top_axis_segment_loss           the last segment of a burst lost: skipped after the drain bound, CNT_TIMEOUT, NI_TIMEOUT interrupt     regression
top_axis_dest_cut               a destination cut off with FAULT_SET: its messages accepted and dropped, CNT_DECERR one per message,   regression
                                at full rate while the channel is marked, and the source's other channels never waiting behind it
                                for more than NI_TIMEOUT + B_DECERR + 64
top_axis_mesh_reset             the mesh reset alone in mid traffic                                                                    regression
top_axis_tile_reset             one tile reset alone in mid traffic                                                                    regression
top_axis_perf                   latency at zero load and the rate of one channel between neighbors                                     regression
top_axis_quiet_loss             the last segment lost on a channel that then goes quiet: the message ended within the stated bound     regression
top_axis_credit_limit           STREAM_CREDITS at 1, 3 and 4 between messages: segments past the reader stay within the credits        regression
top_axis_decerr_end             a corner tile's last link cut by force while a long message to it is half sent, the channel then       regression
                                quiet: the added beat within B_DRAIN + NI_TIMEOUT + the receive timeout of the cut, CNT_DECERR 1,
                                UNREACHABLE, ``s_axis`` held for at most NI_TIMEOUT + B_DECERR + 64
top_axis_uncredited_drop        a source reset with a segment open while its receiver is stalled and full: the segment is sent         regression
                                without a credit, STREAM_DROPPED 1, then skipped one receive timeout after the buffered beats
                                (STREAM_SKIPPED, CNT_TIMEOUT) and its message ended at once with the added beat
top_axis_late_segment_2x2       2 x 2 at default parameters, the link from tile 0 to tile 1 fused so segments overtake,                CI
                                STREAM_TIMEOUT 1 to 20, TREADY half the time: every beat as sent or its message marked, no beat
                                inside another message, STREAM_DROPPED equal to STREAM_SKIPPED per channel
top_axis_boundary_loss_2x2      a link on a stream's route killed by FAULT_SET in four rounds at PROBE_TTL 8 and NI_TIMEOUT 300: a     CI
                                message that lost its end is ended by the added beat before the next one starts, and later messages
                                arrive whole
top_axis_stale_notice_2x2       tile 3 fused off, one TID moving between tile 3 and a live tile in four rounds: every message to the   CI
                                live tile arrives whole and CNT_DECERR counts one per message to tile 3
top_axis_sender_reset_2x2       four tile resets of 1 to 60 tile cycles, each of a tile with a message partly taken, all tiles         CI
                                sending to each other: other messages whole, the cut message marked or lost whole, the mesh drains
top_axis_mesh_reset_flight_2x2  four mesh resets of 3 to 12 cycles with messages in flight: no message merged into a later one, beats  CI
                                taken after the reset of a message open on ``s_axis`` never delivered, later messages whole
top_axis_skip_burst_2x2         2 x 2 with 16 channels of 16 segments, three rounds in which every channel toward tile 3 loses all     CI
                                its places (the data segments poisoned as they are written) and, once the syncs have made every gap
                                known, STREAM_TIMEOUT drops to 1 so all channels skip together: 256 skips within 31 cycles, a backlog
                                of at least 192 at one count a cycle, CNT_TIMEOUT and the sum of STREAM_SKIPPED up by 256, 16 per
                                channel, STREAM_DROPPED unchanged, later messages whole
top_axis_decerr_burst_2x2       2 x 2 with 16 channels, tiles 1 and 3 fused off, tiles 0 and 2 sending 64 single-beat messages on      CI
                                every channel at full rate in runs that alternate between the two: CNT_DECERR up by exactly one per
                                message (1,024 per tile), STREAM_NOTICES at least STREAM_SENT on every channel
==============================  =====================================================================================================  ==========

The ``_long`` variants of the ``top_axis`` tests run the reset register values and more messages in the regression. ``top_axis_perf`` measured 23 mesh cycles from the ``s_axis`` handshake to the ``m_axis`` handshake between adjacent tiles at zero load (42.5 on average from tile 0 to tile 15) and 0.974 beats per tile cycle on one channel with long messages. ``axis_throughput`` gives 0.79 beats per tile cycle with messages of 1 to 23 beats. ``top_axis_skip_burst_2x2`` measured 256 skips in 31 cycles, at most 16 in one cycle, which would leave 225 counts waiting at one count a mesh cycle. A receiver cannot go much further, because it knows of at most CHANNEL_SEGMENTS gaps per channel. The sender's CNT_DECERR counts stay near one a mesh cycle at most, because each stands for a message taken on ``s_axis`` at one beat per tile cycle, and only the few notices in flight can add to them. Not checked: that ``m_axis`` interleaves channels only at segment boundaries, SLVERR notices, fuses in the stream build at 4 x 4, and other sizes and widths at the top level.

Mutants
-------

A mutant is a one-line bug put into a copy of the RTL for the tests to find. It is applied only to a copy of the tree in the build folder, and the design has no switch for it. Each row of ``dv/mutants/mutants.tsv`` gives the unit, the file and line, the original and the changed line, the tests that should kill it and the seed of its draw. The table only grows, except that ``make mutants-prune`` removes rows whose line is gone or no longer builds.

``make mutants-draw N= UNITS= [MUTANT_SEED=] [MUTANT_SPREAD=1]`` adds N rows, picked with ``shuf`` from the lines of the named units that a mutation operator can change. A file belongs to the unit with the longest name that begins the file's name, so ``lnc_link`` takes in ``lnc_link_tx``, ``lnc_link_rx`` and ``lnc_link_credit``. Checkers, binds, packages, interfaces, declarations, comments and lines that name a reset are never drawn. Half of the draw, rounded down, comes from control lines, which are lines with ``if``, ``case``, ``unique`` or ``priority``, or with a name that contains state, valid, ready, credit, count, full, empty, grant, req, ack, busy, stall, retire or enable. With ``MUTANT_SPREAD=1`` every named unit gets an equal share of the draw and half of its share, rounded down, from its control lines. Units with an odd share then take one more control line each, in an order set by the seed, until half the draw is control. The tests of a row are those that ``scripts/mutants.py`` maps to its unit, or to its file where they differ (``lnc_route_cache`` belongs to the route unit by name but sits in the probe unit, and ``route_cache`` tests it alone).

``make mutants`` runs every named test on the tree without a mutant first (CI takes these results from its own test step), and a row whose test fails there is reported and fails the step. Then each row of an enabled unit (``dv/mutants/enabled_units.txt``) runs in its own copy of the tree, and its tests run in turn until one fails. Only a failing test kills a mutant, and the testbench's cycle watchdog counts as a failure. A build error, a missing result and a wall-clock time-out are reported and fail the step. Each row's line gives its outcome and time, and the step ends with a count in which a row killed, proved or waived counts as passed. ``MUTANT_ROWS=`` runs the listed rows alone.

A surviving mutant is a gap in the tests, which gets a test that kills it, or an equivalent mutant, which gets a proof in ``dv/mutants/proofs.tsv``. A row with a proof is proved instead of run. Its unit is read from the tree and from the mutated copy at every parameter set of the row, and one of two methods is used:

* ``match`` splits both into single-bit nets, matches them by name and proves the matched nets equal by induction in Yosys (``equiv_make``, ``equiv_simple`` and ``equiv_induct``). Bits that only the mutant has stay unmatched, and so do the nets that the row lists.
* ``reach`` builds a miter of the two, starts every register of both at zero and proves with ABC (``scorr`` and ``pdr``) that no input sequence tells them apart. It suits a register that differs from the design's only in states in which nothing reads it, which induction on matched nets cannot show.

Only a zero exit status together with the prover's own verdict counts as a proof. ``python3 scripts/mutants.py prove --rows <ids>`` runs proofs alone. Up to two rows may be waived with a reason in ``dv/mutants/waivers.tsv``, and m063 is waived now.

=====  ==========================  ======  =============================================================  =====================================
Row    Module                      Method  Why the mutant is equivalent                                   Parameter sets proved
=====  ==========================  ======  =============================================================  =====================================
m007   ``lnc_ibuf_pool``           match   The added slot table element is never read, because the        defaults, the local port, and 1 VC and
                                           padded view and ``slot_state`` take the slots below SLOTS      1 RVC of depth 4
m042   ``lnc_axi_ni_resp_unpack``  match   The line sets ``flit_end`` only at one chunk per flit, where   FLIT_W 64 to 512 in steps of 64
                                           ``in_ready`` does not read it
m051   ``lnc_bist``                reach   Every way from BIST_FLAGS into a state that reads              FLIT_W 64, 1 VC and 1 RVC of depth 4,
                                           ``current_valid_q`` writes it first                            at a mesh port and the local port
m078   ``lnc_xbar``                match   The added top element of the sideband array is cut off at      FLIT_W 64 with the default VCs, and
                                           every output unit, whose port takes five elements              with 1 VC and 1 RVC of depth 4
=====  ==========================  ======  =============================================================  =====================================

The proofs of m051 and m078 read the engine and the crossbar through ``dv/mutants/lnc_bist_flat.sv`` and ``dv/mutants/lnc_xbar_flat.sv``, which give them flat ports. The proof of m078 at the defaults did not end within 1,500 s, so it runs at FLIT_W 64, which leaves the sideband array as it is.

Rows m063 to m078 were drawn with ``MUTANT_SPREAD=1`` from ``lnc_link``, ``lnc_xbar``, ``lnc_route`` and ``lnc_axis_ni``, four from each unit and half of them from control lines. The tests mapped to their units killed nine of them, in a run of 866 s at two jobs. Four of the seven that survived are killed by tests that were already in the suite and now come first in their rows: ``axis_registers`` reads the gap bit that m066 sets, ``router_circuit_close`` finds the missing poisoned tail of m071 and m073, and ``router_circuit_probe`` the probe that m072 never hands to the probe unit. m065 stops the receive timer of channel 0 alone, and no test lost a segment there, so ``axis_lost_segment_ch0`` loses one on channel 0 and kills it. m064 stops every credit packet, so a test fails only once it gives up waiting, and its row also starts with ``axis_lost_segment_ch0``, which gives up after 9,000 mesh cycles where ``axis_smoke`` waits for its watchdog at 200,000. m078 is proved, and m063 survives and is waived with its reason (*Known issues*). A second run of m063 to m066 and m071 to m073 at one job took 780 s, with every row killed except m063, and the proof of m078 took 224 s. Rows m065 and m075 later left the table, because the timing change of the stream receiver and the credit recall in the output unit rewrote their lines.

CI runs every row of an enabled unit that ``dv/mutants/regression_rows.txt`` does not list, and ``make regression`` runs the listed rows (``MUTANT_SET=regression``, or ``MUTANT_SET=all`` for every row). The listed rows are the proofs of m007, m051 and m078, which take several minutes each, m059, m061, m074, m076 and m077, which need ``router_random``, m035, which only the cycle watchdog of ``ni_loopback_w64`` kills after about 445 s, and m064 and m066, which take 80 to 140 s each. Rows m011, m034 and m049 left the table because their lines are gone. One run of the 42 rows of that time at one job (``make mutants MUTANT_SET=all JOBS=1``) took 2,854 s on a shared machine, with every row killed or proved. In that run the rows that CI now runs added up to 1,538 s, against 1,576 s for the 30 rows that CI ran before, counting m007 and m042 with the tests they ran then. The CI step itself has not been timed since, and it took 179 s before.


Formal proofs
-------------

``make formal`` proves four properties of the router and one of the crossing FIFO with SymbiYosys at small sizes, and ``make formal-full``, which ``make regression`` runs, adds the progress of link replay and the cover run of the crossing FIFO, which take too long for CI. Each harness in ``formal/`` wraps the real units, drives their inputs with free values under the assumptions listed below and states the properties as immediate assertions, because Yosys proves only those. The target prints one line per proof with its method and processor time, then a summary. It fails when a proof fails or ends undecided, when it runs past ``FORMAL_TIME_LIMIT`` (300 s, and ``FORMAL_FULL_TIME_LIMIT`` of 3,600 s for ``make formal-full``), when a tool is missing, or when a log holds no verdict. You find each log and any counterexample trace in ``build/formal/<proof>``, and ``FORMAL_PROOFS=<names>`` runs a subset.

Every proof except link_progress is unbounded. k-induction needs the properties to be inductive, so each harness also asserts helper invariants (the ``h_`` assertions) that tie the units' internal state to the harness's counters, for example the tag of every replay buffer entry or the messages still owed in the credit queue. These are proved together with the properties.

================  ===================================================  ============================  =========================================  ====================  =======
Proof             Property                                             Units                         Size                                       Method                CPU (s)
================  ===================================================  ============================  =========================================  ====================  =======
pool              Every entry in service maps to a used slot that      ``lnc_ibuf_pool``,            mesh port, one normal and one recovery VC  k-induction, depth 3  28.8
                  names it, and every used slot is mapped by that      ``lnc_ibuf_vc``               per class, four rings of 4 entries, 18
                  entry, through take, cancel, return, retirement and                                slots
                  lending with SHRINK, GROW and recall
pool_local        The same at a local port, whose recovery VCs have    ``lnc_ibuf_pool``,            two rings of 4 entries, 10 slots           k-induction, depth 3  37.1
                  no entries, and a returned slot never finds both     ``lnc_ibuf_vc``
                  spare list entries taken
credit            Per VC, sender credits plus owed credits plus flits  ``lnc_xbar_out``,             4 VCs of depth 4, depths from 1 to 16      k-induction, depth 3  274.8
                  and YIELDs in flight plus occupied slots equal the   ``lnc_link_credit``
                  advertised depth, the sender's depth plus owed
                  depth changes and YIELDs equals it, the counter
                  stays within the depth, the receiver is never
                  overrun, every RECALL finds the sender at the depth
                  advertised when it was sent, a YIELD comes only for
                  an open RECALL, and the credit queue never
                  overflows
link_replay       Every flit, credit message and circuit message is    ``lnc_link_tx``,              5-bit flits, 8-entry replay buffer, 4-bit  k-induction, depth 2  261.0
                  delivered exactly once and in order over a channel   ``lnc_link_rx``               sequence numbers
                  that drops and corrupts words, the replay buffer
                  never holds more than 8 words and is never
                  overwritten, and the skid queue never overflows
arb               Grants are one-hot, requested and work-conserving    ``lnc_rr_arb``,               5 inputs, 2-bit priority classes           k-induction, depth 4  0.9
                                                                       ``lnc_prio_rr_arb``
alloc_out         VC and switch grants of an output port are one-hot   ``lnc_alloc_out``             ``NUM_VC`` 2, ``NUM_RVC`` 1, 5 ports       k-induction, depth 2  2.5
                  and requested, the VC granted is free, and the
                  one-hot VC vectors match the VC numbers
alloc             VC and switch grants of every output port are        ``lnc_alloc``,                ``NUM_VC`` 1, ``NUM_RVC`` 1, 5 ports       k-induction, depth 2  27.8
                  one-hot, no input is granted by two output ports,    ``lnc_alloc_in``,
                  and each input's read matches its switch grant       ``lnc_alloc_out``
cdc_fifo          Every word read is the next one written, and the     ``lnc_cdc_fifo``,             8 entries of 5 bits, 2 synchronizer        k-induction, depth 4  2.6
                  count between the pointers stays within 0 and the    ``lnc_cdc_reset_ctrl``,       stages
                  depth, with both clocks free at unrelated rates      ``lnc_sync``
link_progress     A word is accepted within 19 cycles of entering the  ``lnc_link_tx``,              1-bit flits, 8-entry replay buffer,        bounded to depth 22   97.5
                  replay buffer when no fault follows, from every      ``lnc_link_rx``               4-bit sequence numbers, REPLAY_TIMEOUT
                  state that the link_replay invariants allow, and                                   8
                  the replay buffer never holds more than 8 words
================  ===================================================  ============================  =========================================  ====================  =======

``make formal`` runs every proof in the table except link_progress, together with pool_cover, credit_cover and link_replay_cover. The processor times of pool, pool_local, credit and link_replay are those of the runs after credit recall, on the loaded machine, and the other proofs were not rerun. pool_cover reaches a take lent by recall and a YIELD given back, and credit_cover a RECALL held at an empty counter and a YIELD. ``make formal-full`` runs link_progress and cdc_fifo_cover. The CI run before cdc_fifo was added, with its cover runs, took 211.9 s of processor time and 228 s on the clock. The basecase and the induction step of a proof run as two processes at once.

A proof under assumptions that rule out the interesting cases would pass without showing anything, so four cover runs check that the harnesses reach them. Each must reach every cover statement of its harness within its depth, or the target fails.

=================  =====  ==================================================================================
Cover run          Depth  Reached
=================  =====  ==================================================================================
pool_cover         16     a swap into a spare and a slot lent by a VC after a SHRINK, at the mesh port (9.3 s)
credit_cover       12     a GROW and a SHRINK applied at the sender, a VC without credit while its slots hold
                          flits (1.6 s)
link_replay_cover  12     a flit, a credit message and a circuit message delivered after a CRC error (2.7 s)
cdc_fifo_cover     22     a full FIFO, a read while it is full, and both pointers wrapped (12.4 s)
=================  =====  ==================================================================================

The harnesses make these assumptions:

* pool and pool_local: the test engine issues one command at a time, holds it with its slot until the done pulse and drops it in the cycle after. A flit is written only while the sender model of ``lnc_ibuf_chk`` holds a credit for its VC, and a VC is read only with a front flit. Circuit holds, releases and rewinds stay low. The RAM, SECDED and the sideband are not part of the harness.
* credit: the allocator grants a VC only with ``credit_ok``. The link is a lossless two-cycle wire for flits and for the credit messages that the link transmitter takes from the queue, because loss and replay are the subject of ``link_replay``. The input VC is a count of occupied slots and an advertised depth that follow the pool's rules: a RETURN or SHRINK frees an occupied slot, a SHRINK leaves at least one entry, a GROW stays at or below 16, and one message leaves per cycle. Probe flits are off.
* link_replay: the channel drops any word or flips one bit of it, which stands for any error that the CRC detects. Acknowledgments and replay requests come back in order over a two-cycle path that can drop them, flits are granted two cycles ahead while ``tx_ready`` is high, and the link can die at any time. Each flit, credit message and circuit message carries the count of its own stream as a tag (in the payload, the credit VC field and the circuit info field), so a tag out of turn shows a loss, a repeat or a reordering. The proof covers safety only, and link_progress covers progress.
* cdc_fifo: the two clocks are free inputs, so each changes at any step of the proof, and they run at any rates and phases against each other. The proof starts where the reset handshake leaves the FIFO, with both sides up and every pointer and synchronizer stage cleared, and neither side is reset again. Writes and reads are offered at will, and each word carries the count of the words written before it. A synchronizer stage takes its whole input word at once, so the proof does not show why the pointers cross in Gray code, and the reset handshake is checked by ``common_cdc_fifo`` only.
* link_progress: one sequenced word is watched from the cycle it enters the replay buffer until the receiver accepts it. The proof starts in any state that meets the invariants of link_replay on sequence numbers, on the words in the window and on the wire and on the acknowledgments on their way back. link_replay proves these for any traffic at 5-bit flits, and the payload reaches no control decision, so the bound holds at any time after reset, whatever faults came before. From there the channel loses or corrupts no word and loses no acknowledgment, which is the fairness assumption, and it may lose every replay request. Flits are the only traffic, the link stays alive, and REPLAY_TIMEOUT is 8, the least value at which :doc:`interface` expects no replays on a healthy link. A bound of 18 cycles fails. The proof does not bound the wait of a flit in the skid queue before its word enters the replay buffer. A limit on consecutive losses alone gives no bound, because a channel that loses only the words carrying the oldest sequence number never loses two words in a row and still stops go-back-N for good. With one lost or corrupted word after the word enters, 32 cycles are not enough: a run to depth 35 (134 s) found a word accepted after 33 cycles, where the fault hits the first word of a replay whose request the receiver has already made, so that only a second replay timeout recovers it. No run deep enough to give that bound was finished.
* alloc_out: an input requests only a group with a free VC, as ``lnc_alloc_in`` does.
* alloc: every input of the allocator is free, so the front flits, output VC state and circuit controls take any value in every cycle.

The same properties run in simulation as concurrent assertions, in the bound checkers and in the credit checker of the testbenches:

================  ==================================================================================================
Proof             Assertions in simulation
================  ==================================================================================================
pool              ``lnc_ibuf_chk``: ``a_entry_maps_used_slot``, ``a_used_slot_owned``
credit            ``lnc_credit_link_chk`` (``dv/checkers``) on every link direction, ``lnc_ibuf_chk``:
                  ``a_credit_invariant``, ``lnc_xbar_out_chk``: ``a_counter_range``, ``a_return_room``,
                  ``a_shrink_room``, ``lnc_link_chk``: ``a_credit_room``
link_replay       ``lnc_link_chk``: ``a_window``, ``a_new_word_room``, ``a_send_in_window``, ``a_rx_in_order``,
                  ``a_skid_room``, and the scoreboard of ``dv/link``
arb               ``lnc_arb_chk``: ``a_one_hot``, ``a_grant_requested``, ``a_work_conserving``
alloc_out         ``lnc_alloc_out_chk``: ``a_va_hot``, ``a_st_hot``, ``a_va_free``
alloc             ``lnc_alloc_chk``: ``a_va_one_hot``, ``a_st_one_hot``, ``a_input_once``, ``a_read_matches``
cdc_fifo          ``lnc_cdc_fifo_chk``: ``a_rd_order``, ``a_wr_fill``, ``a_rd_fill``, ``a_wr_no_overflow``,
                  ``a_rd_no_underflow``
link_progress     ``lnc_link_chk``: ``a_oldest_progress``, ``a_window``, ``a_new_word_room``
================  ==================================================================================================

``a_rd_order`` compares every word read with a queue of the words written. The queue is armed when both sides are up with equal pointers and disarmed by a reset of either side, because words written around a reset may be read or dropped. ``a_wr_fill`` and ``a_rd_fill`` check the count between the true pointers while both sides are up. A simulation does not know which faults the channel made, so ``a_oldest_progress`` checks the part of progress that holds on any channel: the oldest unacknowledged word is acknowledged or replayed within 272 cycles, the largest REPLAY_TIMEOUT of 255 plus two windows. ``common_cdc_fifo`` and the ``link_*`` tests pass with these assertions.

Coverage
--------

The simulator counts no line or branch coverage, so the testbenches also run in Verilator for it. ``make coverage`` builds each file list of ``COVERAGE_LISTS`` in the Makefile with line, branch and user coverage, runs every CI test of those lists on its CI seeds, merges the runs and annotates the sources. In CI the lists are the unit testbenches of the slot pool, the test engine, the link, the fault manager, the registers and the common blocks. ``COVERAGE_FULL=1`` adds the unit testbenches of the router, the AXI NI, the allocator and the probe unit and the top-level testbenches ``dv/top/tb_top_2x2.f`` and ``dv/top_axis/tb_top_axis.f``, which CI leaves out because their models take too long to build (see below). Each model is built by one job, the larger ones first. The summary is written to ``build/coverage/summary.txt`` and the annotated sources to ``build/coverage/annotated``. To measure more, or other tests, run:

.. code-block:: sh

   make coverage COVERAGE_FULL=1
   make coverage T="ibuf_random ibuf_retire"

The design is every file of ``rtl/lnc_mesh_axi.f`` and ``rtl/lnc_mesh_axis.f``. Bound checkers, macro models and testbenches are not counted. Verilator counts a line point for each block of statements and a branch point for each arm of an ``if`` or ``case``, and a point counts as hit when any instance of its module hit it in any run. Continuous assignments get no points. Each design file must reach 90% of its line points and 90% of its branch points, and so must the total of the files run. A design file with procedural code that no run reached counts as below the target.

The step fails on a failed run, on a file or total below the target and on an unhit bin of a cover point of the test plan, unless the file or point is listed in ``dv/coverage_shortfalls.txt`` with its measured figure and reason. A listed entry is printed as a known shortfall and does not fail the step, and one that meets the target again is printed as such. ``dv/coverage_waivers.txt`` lists every exclusion with its reason. Only code that cannot run in the product is waived, such as a function that is called only to compute a parameter at elaboration.

The cover points of the test plan are listed in ``dv/coverage_points.txt``, each with the pattern that selects its bins among the cover statements and cover group bins. A point whose pattern selects no bin has no cover statement yet.

Of the test plan's cover points, only the AXI responses and the resets in mid-traffic have bins, in the cover group of the memory build's top-level scoreboard (*Cover points*), which CI does not build. Every fault kind at every port, every NACK cause, K from 0 to 4, every circuit message, retirement with and without spares and every stream TUSER mark have no cover statement yet. All eight are listed as shortfalls, and so are the 49 design files that only the models of ``COVERAGE_FULL=1`` reach.

Coverage results
~~~~~~~~~~~~~~~~

These figures were measured by ``make coverage JOBS=2`` on the shared machine at a load of 25 to 45, from 88 runs of the 45 CI tests of the eleven CI lists, all passed. The step built ten of the models and took 1,175 s (914 s of processor time), and the fault manager's model had been built for the run below. Over the files run, 363 of 367 line points (98.9%) and 434 of 456 branch points (95.2%) were hit, and no file or cover point failed beyond the listed shortfalls. The models of ``COVERAGE_FULL=1`` were not completed, so the router, the AXI NI, the allocator, the probe unit and the stream NI have no figures yet.

===============================  ===================  ===================  =========================================
Design file                      Line points          Branch points        Testbench
===============================  ===================  ===================  =========================================
``lnc_sync``                     5 of 5, 100%         4 of 4, 100%         ``tb_lnc_cdc_fifo``
``lnc_cdc_reset_ctrl``           7 of 7, 100%         10 of 10, 100%       ``tb_lnc_cdc_fifo``
``lnc_cdc_fifo``                 10 of 10, 100%       10 of 10, 100%       ``tb_lnc_cdc_fifo``
``lnc_rr_arb``                   5 of 5, 100%         4 of 4, 100%         ``tb_lnc_arb``
``lnc_prio_rr_arb``              7 of 7, 100%         4 of 4, 100%         ``tb_lnc_arb``
``lnc_ram_1r1w``                 5 of 5, 100%         6 of 6, 100%         ``tb_lnc_ram_1r1w``
``lnc_ibuf``                     26 of 26, 100%       32 of 32, 100%       ``tb_lnc_ibuf``
``lnc_ibuf_vc``                  40 of 41, 97.6%      72 of 74, 97.3%      ``tb_lnc_ibuf``
``lnc_ibuf_pool``                64 of 66, 97.0%      65 of 74, 87.8%      ``tb_lnc_ibuf``
``lnc_bist``                     29 of 30, 96.7%      48 of 56, 85.7%      ``tb_lnc_bist``
``lnc_link``                     9 of 9, 100%         14 of 14, 100%       ``tb_lnc_link``
``lnc_link_tx``                  17 of 17, 100%       32 of 32, 100%       ``tb_lnc_link``
``lnc_link_rx``                  6 of 6, 100%         12 of 12, 100%       ``tb_lnc_link``
``lnc_link_credit``              16 of 16, 100%       18 of 18, 100%       ``tb_lnc_link``
``lnc_fmgr``                     38 of 38, 100%       32 of 32, 100%       ``tb_lnc_fmgr``
``lnc_reach``                    15 of 15, 100%       16 of 16, 100%       ``tb_lnc_fmgr``
``lnc_regs``                     6 of 6, 100%         none                 ``tb_lnc_regs``, ``tb_lnc_regs_stream``
``lnc_regs_apb``                 7 of 7, 100%         8 of 8, 100%         ``tb_lnc_regs``, ``tb_lnc_regs_stream``
``lnc_regs_mesh``                4 of 4, 100%         4 of 4, 100%         ``tb_lnc_regs``, ``tb_lnc_regs_stream``
``lnc_regs_file``                24 of 24, 100%       35 of 38, 92.1%      ``tb_lnc_regs``, ``tb_lnc_regs_stream``
``lnc_regs_counters``            23 of 23, 100%       8 of 8, 100%         ``tb_lnc_regs``, ``tb_lnc_regs_stream``
===============================  ===================  ===================  =========================================

``make coverage T="fmgr_causes fmgr_flood" JOBS=2`` (5 runs) on its own hits every point of ``lnc_reach`` and every line point and 31 of 32 branch points (96.9%) of ``lnc_fmgr``. The branch it misses is the count of the death notice timer, which ``fmgr_router_death`` reaches. That step fails, because it counts every other file of the CI lists as not run.

``lnc_crc16``, ``lnc_secded_enc`` and ``lnc_secded_dec`` compute their outputs in continuous assignments, which Verilator does not count, and their only procedural code is the waived mask functions. The C++ that Verilator writes for a coverage model is large, and its compile takes most of the step:

=========================  ==========  ===================================================================
Testbench                  C++ files   Build
=========================  ==========  ===================================================================
``tb_lnc_arb``             9           118 s, 30 s of processor time
``tb_lnc_cdc_fifo``        9           124 s, 30 s of processor time
``tb_lnc_ram_1r1w``        11          121 s, 29 s of processor time
``tb_lnc_crc16``           9           152 s, 57 s of processor time
``tb_lnc_secded``          13          231 s, 63 s of processor time
``tb_lnc_regs``            33          224 s, 66 s of processor time
``tb_lnc_regs_stream``     21          176 s, 48 s of processor time
``tb_lnc_ibuf``            44          348 s, 94 s of processor time
``tb_lnc_link``            39          252 s, 70 s of processor time
``tb_lnc_fmgr``            35          116 s, 102 s of processor time
``tb_lnc_bist``            48          373 s, 110 s of processor time
``tb_lnc_route_cache``     28          145 s, 43 s of processor time
``tb_lnc_probe``           32          not completed
``tb_lnc_router_circuit``  137         not completed
``tb_lnc_axi_ni``          92          5 files compiled after 10 minutes
``tb_lnc_alloc``           96          5 files compiled after 8 minutes
``tb_top_2x2`` (tile)      126         12 files compiled after 19 minutes
``tb_lnc_axis_ni``         323         verilation alone took 2.7 GB, 5 files compiled after 15 minutes
=========================  ==========  ===================================================================

``tb_lnc_route_cache`` builds in Verilator, but every ``randomize()`` of its stimulus class fails there, because Verilator reports the ``dist`` constraints unsatisfied, so its runs stop at once and it is left out. The largest C++ file of a model compiles for minutes. Two single files of the probe unit's and the router's models had taken 3.4 and 1.8 minutes of processor time, with up to 1.5 GB, when they were stopped. Verilator takes ``tb_lnc_axis_ni`` since its link cuts force the mesh's nets instead of the tile's input ports, which Verilator refuses to force, but no build of it has been completed. It is left out for the size of its flat model, and ``COVERAGE_FULL=1`` builds ``tb_top_axis`` for the stream build instead, with the tile as one hierarchical block. No coverage run of ``tb_top_2x2`` or ``tb_top_axis`` has been completed. The file lists of the parameter variants (``_local``, ``_min``, ``_max``, ``_w64``, ``_w512``) and the 4 x 4 lists of the memory build, the circuit tests and the mesh tests are not part of the coverage run.

Continuous integration
----------------------

``.ci/run`` installs what is missing, checks the tools and runs ``make ci``. That runs lint, test, coverage, elab, formal and mutants in this order and ends with the time of each step and the test count. The job count is the number of cores that ``nproc`` reports, which ``taskset`` limits, and at most one job per 4 GiB of memory, and each simulation gets the cores divided by the jobs as threads. On two cores that is two jobs of one thread. CI must end within 60 minutes on two cores, so the longer runs are kept for ``make regression``.

Note that a simulation started with one thread keeps a second thread busy. Pinned to two cores, ``top_smoke_2x2`` took 10.2 s of processor time, and pinned to one core it took 6.1 s in about the same wall time (26 s against 29 s on the loaded machine), so two jobs on two cores run up to four busy threads, and the second thread of each takes processor time from the other job.

These runs left CI for the regression, each with the twin that stays in CI:

==============================  ============  ==============================================================
Run                             2-core time   Twin in CI
==============================  ============  ==============================================================
top_stale_response              559 s         ``ni_stale_response``, ``ni_stale_tile_resets``, ``top_lifetime``
top_k_change                    105 s         ``circuit_mixed_k``, ``probe_k_carried``, ``regs_access`` (K in ROUTE_CFG), ``top_k_change_detours_short``
circuit_use_case1_short         124 s         ``top_uc1_fuses``
circuit_boot_link_k2            88 s          ``circuit_mixed_k``, ``probe_k2``
circuit_smoke                   52 s          ``mesh_smoke_2x2``, ``mesh_sizes_3x5_w64``
circuit_death_router            50 s          ``fmgr_router_death``, ``top_uc1_unreachable``
mesh_smoke                      54 s          ``mesh_smoke_2x2``, ``mesh_sizes_3x5_w64``
top_axis_credit_loss            53 s          ``axis_lost_credit``
top_axis_segment_loss           71 s          ``axis_lost_segment``
top_axis_quiet_loss             63 s          ``axis_lost_final``
top_axis_decerr_end             72 s          ``axis_cut_open``
==============================  ============  ==============================================================

``.ci/run`` on a clean clone with an empty HOME, pinned to two cores with ``taskset``, took these times. For its first 4 minutes two simulations used two of the other six cores.

========  ==========  ====================================================================
Step      Time        Note
========  ==========  ====================================================================
lint      215 s       21 tops, four of them at the parameter extremes
test      1,174 s     336 runs passed
coverage  196 s       passed, 122 known shortfalls
elab      6 s
formal    223 s       11 proofs passed
mutants   118 s       41 rows, 40 killed and 1 proved
total     1,932 s     32 minutes, against 60
========  ==========  ====================================================================

The run logged no restart of a simulation in the simulator's slower mode. The build threads are capped, a run with one thread keeps to one CPU, compiled work is cached per build folder, and the long 4 x 4 runs are kept in the regression (*Known issues*).
