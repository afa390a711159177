Known issues
============

This is the one list of features not yet built, failing tests, missed targets and known limitations. Work can land with entries here, but a release has all its features and no known data corruption or hang.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - ``lnc_probe`` is not built
     - Reachability search and circuits wait for the probe model's rules (:doc:`models`), so packets are not routed around dead links or routers.
   * - ``lnc_bist`` is not built
     - It follows ``lnc_ibuf`` in the build order, so slots are not tested in operation and none is retired.
   * - ``lnc_fmgr`` is not built
     - Fault state from fuses, links and software is not gathered or sent to neighbors, and the reroute cache is not flushed.
   * - ``lnc_axis_ni`` is not built
     - The stream NI comes last in the build order.
   * - The stream build (``lnc_mesh_axis``, ``lnc_tile_axis``) is not built
     - It needs ``lnc_axis_ni``.
   * - coverage is not run
     - It starts once every unit runs at the top level.
   * - formal is not run
     - It starts once every unit runs at the top level.
   * - pnr is not run
     - It runs for a release, outside the per-landing checks.
   * - PROBE_TTL, DETOUR_LIMIT, K and BACKOFF_LIMIT have no effect
     - They are used only by ``lnc_probe``.
   * - BIST_ENABLE, BIST_PERIOD, BIST_RETENTION, SLOT_STATUS.RETIRED and the SLOT_RETIRED interrupt have no effect
     - They belong to ``lnc_bist``.
   * - FAULT_SET and the neighbor fields of FAULT_MAP have no effect
     - They belong to ``lnc_fmgr``.
   * - The targets of :doc:`architecture` (hop latency, NI-to-NI latency, throughput, use case 1 latency, BIST cost) and the single-AWID write figure are not measured
     - The tests that measure them are pending.

Design limitations and open points
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The reachability search has no encoding
     - ``head_t`` has no search mode and ``circ_op_e`` no search code. How the search travels without reserving a VC is left to the probe model.
   * - The outcome of a reachable packet whose TTL is spent by refused attempts is open
     - Every attempt costs TTL, so under heavy contention a connected packet can spend its budget. The probe model decides whether it fails or keeps its age priority.
   * - Recovery VC load in use case 1 may exceed three VCs per class
     - Keeping a hop until COMPLETE passes holds the first hops of an 8-hop circuit about 46 cycles instead of 16. At 0.05 circuits per cycle that keeps about 2.3 of 3 recovery VCs busy, and refusals will raise the latency ratio.
   * - The drain bound assumes no queueing
     - Under sustained overload a packet can stay in the network longer than B_DRAIN, and a late response could then complete a reused tag of the same epoch.
   * - K must be equal in every tile
     - Every hop applies its own K, and no hardware checks that the tiles agree or that no probe is in flight when K changes.
   * - NI_TIMEOUT must be equal in every tile
     - The target's discard of late slave responses relies on it, and no hardware checks it.
   * - Exclusive access does not work across the mesh
     - The target port gives every transaction its own ID, so a slave that pairs exclusive reads and writes by ID cannot match them.
   * - A master streaming writes on one AWID gets one burst per round trip
     - The network does not order packets of one flow. Pipelining same-ID writes belongs with end-to-end retransmission (later work).
   * - A timed-out write can be performed after a newer write to the same address
     - The hold keeps the newer write from reaching the target port first, but the two carry different IDs on ``m_axi`` and a slave may reorder them.
   * - The stream segment length is a parameter (SEGMENT_FLITS)
     - No register field was assigned for it.
   * - ``lnc_cfg_if`` carries no slot status, VC depths, software-added faults or NI events
     - ``router_events_t`` has no slot-retired event and no DECERR, SLVERR or timeout events, so SLOT_STATUS, VC_DEPTH, FAULT_SET, CNT_DECERR, CNT_SLVERR, CNT_TIMEOUT and the SLOT_RETIRED and NI_TIMEOUT interrupts have no source until the shared definitions carry them.
