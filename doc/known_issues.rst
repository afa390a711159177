Known issues
============

This is the one list of features not yet built, missed targets, failing tests, departures from the specification and known limitations. Work can land with entries here, but a release has all its features and no known data corruption or hang.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - ``lnc_probe`` is not built, so a head whose output port is dead waits in its VC without limit
     - It is next in the build order, now that the probe model has settled its rules (*Protocol models*). Until it is built, no packet is routed around a dead link or router, and a packet toward one holds its VC and the packets behind it for good. This hang under faults blocks a release.
   * - Heads on recovery VCs are given a VC like normal heads
     - Recovery VCs are meant to be reserved by probes, which only ``lnc_probe`` sends.
   * - The router does not apply the link-death rules
     - A dead link holds ``tx_ready`` and ``tx_circ.ready`` high and drops what it is given. Discarding the rest of a cut worm upstream and closing it with a poisoned tail downstream belong to the fault handling that is not built, so a worm cut by a link death keeps its VCs downstream.
   * - The nine model counterexamples (``dv/tests/cases/model_*.txt``) are not directed tests yet
     - They are written for the testbench of ``lnc_probe``.
   * - ``lnc_bist`` is not built
     - It follows ``lnc_ibuf`` in the build order, so slots are not tested in operation and none is retired. Only the ``lnc_ibuf`` unit test drives the pool's test port.
   * - ``lnc_fmgr`` is not built
     - The tile builds its fault map from the fuses alone. Link deaths in operation and FAULT_SET are not sent to the neighbors or entered in the map, and the reroute cache is not flushed.
   * - ``lnc_axis_ni`` is not built
     - The stream NI comes last in the build order.
   * - The stream build (``lnc_mesh_axis``, ``lnc_tile_axis``) is not built
     - It needs ``lnc_axis_ni``.
   * - Coverage is not run
     - Line, branch and functional coverage start once every unit runs at the top level.
   * - Formal proofs are not run
     - They start once every unit runs at the top level. The reset handshake of the clock-domain crossings has no proof either.
   * - Placement and routing are not run
     - They run for a release, outside the per-landing checks. Clock tree, hold timing and the fast corner are therefore not checked.
   * - The NI, the tile and the mesh top are not synthesized
     - Only the router is synthesized. Two NI paths are long and untimed: the match of 64 tags with the tag allocation, and the injection arbitration that reads the crossing outputs.
   * - PROBE_TTL, DETOUR_LIMIT, K and BACKOFF_LIMIT have no effect
     - They are used only by ``lnc_probe``.
   * - BIST_ENABLE, BIST_PERIOD, BIST_RETENTION and the SLOT_RETIRED interrupt have no effect
     - They belong to ``lnc_bist``.
   * - FAULT_SET has no effect, and FAULT_MAP shows only the fuses
     - Both need ``lnc_fmgr``.
   * - SLOT_STATUS.SPARES_FREE, SLOT_STATUS.RETIRED and the VC_DEPTH registers read their reset values
     - The router does not bring its pool status out, so the tile ties these inputs of ``lnc_regs`` to fixed values. PORT_FAILED follows the router's events.

Missed and unmeasured targets
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Stage 2 (VA/SA) of the router misses the mesh clock of 1,876 ps
     - ``make synth TOP=lnc_router_syn`` gives -175 ps in the stage 2 report and -52 ps by the layout estimate of the whole design, the best of two attempts. Before them it gave -171 ps and, by the layout estimate, -122 ps. Capturing the link word in every cycle, selecting the next VC front state by the grant and a one-pass priority arbiter moved the worst endpoint to a VC's route state (``route_port_q``) but did not close the stage, see *Synthesis*.
   * - Latency of use case 1 and the BIST cost are not measured
     - They need ``lnc_probe`` and ``lnc_bist``.
   * - No 16 x 16 mesh has been simulated
     - The mesh tests ran 2 x 2, 4 x 4, 3 x 5, 16 x 2 and 8 x 8 meshes, with FLIT_W 64, 256 and 512, NUM_VC 1 and 3 and VC_DEPTH 4 and 16 (*Performance*).

Failing tests
-------------

These tests stay in the suite and are listed in ``dv/known_failures.txt``, so that ``make test`` reports them without failing.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``top_random_init``
     - From a random initial state, the bound checkers of the clock-domain crossings (``a_rd_up_empty``, ``a_wr_up_empty``) and of the register block (``a_pready_in_access``) fire at the first two clock edges, while both resets are asserted. The reset behavior of these units from an unknown state has to be settled.

Departures from the specification
---------------------------------

The specification keeps its rule for each of these, because the built behavior is weaker.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Link error windows are consecutive, not sliding
     - A burst of errors split across a window edge can reach almost twice ERROR_THRESHOLD before the link dies.
   * - The waiting age of a head is not written back into the flit
     - ``lnc_ibuf`` uses it only for ``front_prio``. The age in ``head_t`` counts hops alone, so a packet that waited long gains no priority downstream.
   * - At 64-bit flits, W and R run at about half a beat per tile cycle
     - Every beat takes a strobe or response flit and a data flit.
   * - At 256-bit flits, single-beat writes enter the network at one every two cycles
     - Every write carries a header flit before its data.
   * - The error counters can be slightly off around resets
     - Counts of events close to a reset of either domain are not exact.

Design limitations and open points
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - ``head_t`` and ``link_ctl_t`` do not yet carry everything that the probe rules need
     - A record holds an attempt number and a busy flag that PROBE carries, and a KILL can have the cause stuck (*Protocol models*, rules 3, 6 and 7). ``head_t`` has no field for either, and ``circ.cause`` has no stuck bit. Bits 44:41 of ``head_t`` are reserved and free.
   * - The backoff and the claim timeout have no values yet
     - Rule 13 asks for a backoff, from the second retry on, longer than the hop hold time plus the claim timeout, and rule 14 for a claim timeout longer than the claimant's longest retry interval. The values that meet both for packets of every age are open until ``lnc_probe`` is designed, and the model checks the retry bound only under its own backoff rule.
   * - Under load, an unreachable destination can still answer SLVERR
     - DECERR comes only from an attempt that met no busy VC. When busy refusals keep forcing retries with doubling backoffs past NI_TIMEOUT, the initiator's timeout answers first.
   * - Recovery VC load in use case 1 rises with the path length
     - Keeping a hop until both the tail and COMPLETE have passed raises the refusal rate of three recovery VCs from about 16% to 19% for six-hop circuits and to about 27% for eight-hop circuits (estimate in *Protocol models*). Refusals are retried, so the default stands, and the use case 1 run must report the rate.
   * - The link queues two circuit messages, and the probe model needed room for seven
     - ``lnc_probe`` must wait while ``tx_circ.ready`` is low. Whether it can always do so is checked only once it is built.
   * - The drain bound covers two attempts and no queueing
     - A packet that retries more often, or waits in queues under sustained overload, can stay in the network longer than B_DRAIN. A late response could then complete a reused tag of the same epoch.
   * - The 4-bit reset epoch wraps after 16 tile resets
     - Sixteen tile resets within one drain period could let a very late response complete a new transaction.
   * - Slot arrival times in the target are 17 bits
     - A slave that answers after more than 131,071 mesh cycles may be taken as on time.
   * - K must be equal in every tile
     - Every hop applies its own K, and no hardware checks that the tiles agree or that no probe is in flight when K changes.
   * - NI_TIMEOUT must be equal in every tile
     - The target's discard of late slave responses relies on it, and no hardware checks it.
   * - Exclusive access does not work across the mesh
     - The target port gives every transaction its own ID, so a slave that pairs exclusive reads and writes by ID cannot match them.
   * - A master streaming writes on one AWID gets one burst per round trip
     - The network does not order packets of one flow. Pipelining same-ID writes belongs with end-to-end retransmission (later work). ``top_same_awid_writes`` measures the rate.
   * - A timed-out write can be performed after a newer write to the same address
     - The hold keeps the newer write from reaching the target port first, but the two carry different IDs on ``m_axi`` and a slave may reorder them.
   * - The stream segment length is a parameter (SEGMENT_FLITS)
     - No register field was assigned for it.
   * - The NI's late-response event is not counted by any register
     - The register map has no counter for it.
   * - Only two SHRINK or GROW messages of one VC may wait in a link
     - A third one is lost, and only the link checker flags it.
   * - A repeated error on a word whose replay was already requested is recovered only by the replay timeout
     - The receiver asks once per gap.
   * - A line that loses many acknowledgments dies at the default ERROR_THRESHOLD of 16
     - Replays count toward the threshold as the specification asks, though no word was corrupted. The link tests raise the threshold to 255.
   * - With no spare free, a slot take waits for a read on its VC
     - An idle VC therefore stalls the take, and a take cannot be cancelled.
   * - A take that finds no slot fails the port and still signals done
     - The test engine must check ``port_failed`` before it tests the slot.
   * - The flag check catches a wrong count only when the VC is empty or full
     - The check compares full and empty flags, which tell the counts apart only at those two points. The route, kind, QoS and age of each entry are kept in flops outside SECDED and outside the slot test.
   * - ``access_ready`` of ``lnc_ibuf`` is combinational from ``in.valid`` and the read grant
     - It follows the datapath in the same cycle, so the test engine sees a combinational path from the stage 1 flit and the grant.
   * - Allocator fairness has no proven bound
     - The tests fail at a wait of 400 cycles (800 in ``alloc_saturate``), and the longest wait seen is about 355 cycles.
   * - An input can lose a cycle during a link replay
     - Link readiness is applied after output arbitration, because it arrives late from the link.
   * - Speculative switch grants are rare under load
     - About 0.2% of VC grants come with a speculative switch grant, because a speculative request is dropped whenever a non-speculative request wants the same output.
   * - Router events reach the registers one cycle late
     - They are registered in the router.
   * - Small NI tables are flop arrays, not ``lnc_ram_1r1w`` instances
     - They are below the 4,096 bits at which the wrapper places a macro, so the logic is the same, but the wrapper's checker does not see them.
   * - The RAM macro's write mask is tied high
     - This assumes that a high mask bit means write, which the PDK does not state.
   * - Synthesis warns that reads of arrays whose size is not a power of two can pass their end
     - In ``lnc_ibuf``, ``lnc_ibuf_pool`` and ``lnc_xbar_out``, an index beyond the last entry gives X in simulation and any value in the netlist.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Synchronizer uncertainty is modelled only as a whole word resolved one cycle late
     - A testbench define selects it. There is no bit-level metastability model.
   * - Few reads of the crossing FIFO land in the first cycle after a side comes up
     - The FIFO is empty then in the tests.
   * - An event in the cycle in which its counter is cleared, and an event in the cycle of a W1C write, are not checked
     - The register tests do not line them up, and the saturation test forces a counter directly.
   * - No router-level test drives SHRINK or GROW
     - Only assertions cover them in the router. The ``lnc_ibuf`` unit test drives them.
   * - The two 8 x 8 throughput runs leave out the bound checkers of ``lnc_ibuf`` and the common units
     - They make the run several times slower. The other checkers stay in.
   * - The probe model leaves out a link death together with a competing packet
     - The combined run took more than five minutes. The model also leaves out credits in flight, more than one recovery VC per port, the second message class, the reroute cache order, NACK causes other than busy, the link's error window and early replay timeouts.
