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
   * - ``lnc_axis_ni`` and the stream build (``lnc_tile_axis``, ``lnc_mesh_axis``) are not built
     - The stream NI comes last in the build order. Lint, elab and the tests cover the memory build only, and the stream fields of the register map are not defined.
   * - Coverage is not run
     - Line, branch and functional coverage need the top-level suite in Verilator, and the 4 x 4 top takes about half an hour to build there. ``make coverage`` is not provided.
   * - Formal proofs are not run
     - ``make formal`` is not provided. The one-to-one redirection table, the credit invariant, replay without loss or duplication and one-hot grants are checked by assertions in simulation only.
   * - Placement and routing are not run
     - ``make pnr`` is not provided. Clock tree, hold timing and the fast corner are therefore not checked.
   * - The tile and the mesh top are not synthesized
     - The router (``make synth TOP=lnc_router_syn``) and the NI (``make synth TOP=lnc_axi_ni_syn``) are synthesized on their own.
   * - The AXI4 interface joins the NI's inner units only
     - ``lnc_axi_ni`` still has flat AXI ports, so ``lnc_tile_axi`` and its testbenches connect it port by port.
   * - The suite has not been run at every size of use case 5
     - The mesh tests ran 2 x 2, 4 x 4, 3 x 5, 16 x 2 and 8 x 8 with FLIT_W 64, 256 and 512. The top-level and circuit suites ran at 4 x 4 and 8 x 8 only, and no 16 x 16 mesh has been simulated.
   * - The mutant table holds 16 rows, and ``lnc_probe``, ``lnc_bist``, ``lnc_fmgr``, ``lnc_link``, ``lnc_xbar``, ``lnc_route`` and the common units have none
     - Fourteen rows left the table because their lines were rewritten. New rows for the remaining units are not drawn yet, so the table is below the 30 that the mutant step asks for.

Missed and unmeasured targets
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Use case 1 latency is 5.67 times the fault-free mean, against at most 2
     - ``circuit_use_case1`` (8 x 8, six dead links, 0.1 flits/node/cycle, 4-flit packets) measured 168.1 cycles against 29.6 fault-free, with 1,534 switched packets, one launch each and no NACK or KILL. Each input port has one switch context per class, so the packets that switch at one port set up their circuits one after another, and each waits for the previous circuit's COMPLETE. More switch contexts per port, or carrying several packets over one circuit, would be needed.
   * - The router misses the mesh clock of 1,876 ps in several path groups
     - ``make synth TOP=lnc_router_syn`` gives -538 ps in stage 1 (the write decode of the slot sideband, mostly unbuffered fan-out), -254 ps in stage 2 (credit flag through the switch arbiters to the RAM read address), -413 ps inside the probe unit (record stage to the claim timers and record table), -258 ps from the fault map through the dead-port mask to the RAM read address, -231 ps in the slot pool's lending, -140 ps into the buffer test's raw read and -44 ps in the link's error monitor. The layout estimate misses by 137 ps. Stage 2 missed by 175 ps after two attempts before the probe unit was added and was not redesigned since. The fault map needs a register stage or a written multicycle exception.
   * - Two tile-side RAM address paths of the NI miss in the stage reports
     - ``make synth TOP=lnc_axi_ni_syn`` gives -545 ps (initiator) and -1,707 ps (target) before placement, where a full adder drives 16 macro pins without buffers. The layout estimate meets both with 395 ps or more.
   * - A slot test can stall for 1,023 cycles on an idle VC once the spares are in use
     - The SHRINK that frees the tested slot needs a freed credit of its VC, which an idle VC never gives, so the detection bound of one sweep does not hold for a pool with spares in use. The top-level buffer tests above fail on it.
   * - Use case 1 latency on the memory build is measured on 4 x 4 only
     - ``top_uc1_fuses`` with two dead links gave 75.5 cycles against 15.5 fault-free (ratio 4.89, printed and not held to 2 on 4 x 4). The 8 x 8 regression runs (``top_uc1_fuses_8x8``, ``top_uc1_fuses_hotspot_8x8``, ``top_uc1_kill_8x8``) were not completed.
   * - The slot test's detection bound is computed, not simulated at the defaults
     - One sweep is 2 (S - 1) test periods, 116,736 cycles for a mesh port at the defaults. The unit tests run at BIST_RETENTION 4 and a 48-cycle period.

Failing tests
-------------

These tests stay in the suite and are listed in ``dv/known_failures.txt``, so that ``make test`` and ``make regression`` report them without failing.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``circuit_use_case1`` (regression)
     - The latency ratio is 5.67 against the target of 2, see above.
   * - ``top_bist_detect``, ``top_bist_detect_side`` and ``top_bist_tail`` (regression)
     - Every fault is found and retired within the bound and every transaction completes exactly once, but SLOT_STATUS.SPARES_FREE reads 0 instead of 1 with the test idle. A slot test that waits for a freed credit on an idle VC holds a spare until its take is cancelled after 1,023 cycles, also after BIST_ENABLE is cleared.
   * - ``top_bist_spares``, ``top_bist_port_fail`` and ``top_bist_local_fail`` (regression)
     - Once the spares are in use, every slot test borrows a credit of the tested slot's VC, and a test of a slot of an idle VC (recovery VCs in a fault-free mesh) waits up to 1,023 cycles. The sweep slows down, so the second retirement comes after the detection bound and a pool with every slot faulty does not reach PORT_FAILED within it (23 of 58 and 13 of 34 slots retired). The checks after a port failure (link death, rerouting, DECERR) are not reached.

Departures from the specification
---------------------------------

The specification keeps its rule for each of these, because the built behavior is weaker.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - A head that won its VC before its output port died is dropped with the rest of its packet
     - The allocator drops the rest of every active VC whose port died, so such a packet is not rerouted by a circuit. The initiator's timeout answers with SLVERR. Heads that have not won a VC switch to circuit mode as specified.
   * - A class 0 packet whose notice port is dead at its switch router gets no notice
     - The notice leaves on the XY port toward the source. When that port is dead, the packet is dropped and counted as ``class1_dropped``, and the initiator's timeout answers.
   * - The waiting age of a head is not written back into the flit
     - ``lnc_ibuf`` uses it only for ``front_prio``. The age in ``head_t`` counts hops alone, so a packet that waited long gains no priority downstream.
   * - The error window can span up to 9 ceil(ERROR_WINDOW / 8) cycles
     - The window slides in steps of one eighth of ERROR_WINDOW, so errors up to one eighth further apart can add up.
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
   * - Claims can lapse from a packet's second busy failure on
     - The backoff must exceed the claim timeout (rule 13) and the claim timeout must exceed the claimant's retry interval (rule 14), which cannot both hold for one packet. The values in *Probe unit* meet rule 13 and meet rule 14 up to the second busy failure.
   * - Busy retries can delay a DECERR past the drain bound
     - ``circuit_case_busy_ttl_unreachable`` saw 2,603 cycles on 3 x 3 at PROBE_TTL 12, against a drain bound of 1,015. NI_TIMEOUT still answers, and a late notice is discarded by the NI.
   * - Under load, an unreachable destination can still answer SLVERR
     - DECERR comes only from an attempt that met no busy VC. When busy refusals keep forcing retries past NI_TIMEOUT, the initiator's timeout answers first.
   * - Two packets in flight with equal class, msg, source, destination and return handle are taken for one
     - A hop of the other then counts as a loop, not as busy. The AXI NI keeps return handles unique. The stream NI must do the same.
   * - The attempt number of a probe wraps after eight attempts
     - A fragment of a circuit that old would be taken as a loop.
   * - A router's death notice can be lost
     - A router whose local pool fails tells its neighbors and kills its links 32 cycles later. If the notice is not delivered within that time (a replay on the link), the neighbors learn only of their own link's death, by heartbeat, and NEIGHBOR_ROUTER_DEAD stays clear.
   * - The far side of a link killed at one side learns of it only by heartbeat loss
     - The dead side sends nothing, so the far side keeps sending into the link for up to HEARTBEAT_TIMEOUT + 8 cycles.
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
   * - More than four initiator threads interleaving exclusive sequences at one target can keep failing
     - They take each other's pairing entries, so progress is not guaranteed under sustained contention.
   * - A master streaming writes on one AWID gets one burst per round trip
     - The network does not order packets of one flow. Pipelining same-ID writes belongs with end-to-end retransmission (later work). ``top_same_awid_writes`` measures the rate.
   * - A timed-out write can be performed after a newer write to the same address
     - The hold keeps the newer write from reaching the target port first, but the two carry different IDs on ``m_axi`` and a slave may reorder them.
   * - The stream segment length is a parameter (SEGMENT_FLITS)
     - No register field is assigned for it until the stream NI is built.
   * - The NI's late-response event is not counted by any register
     - The register map has no counter for it.
   * - NI port-to-port latency is 2 to 3 mesh cycles longer than before the NI was pipelined
     - Requests are staged for the tag match, the crossing outputs are registered, and response heads are looked up a cycle ahead. NI to NI stays at 9 cycles.
   * - A repeated error on a word whose replay was already requested is recovered only by the replay timeout
     - The receiver asks once per gap.
   * - A line that loses many acknowledgments dies at the default ERROR_THRESHOLD of 16
     - Replays count toward the threshold as the specification asks, though no word was corrupted. The link tests raise the threshold to 255.
   * - A slot whose take is cancelled is skipped for that pass
     - With no spare free, a take waits for the VC to free a credit. It is cancelled after 1,023 cycles, and an idle VC or an entry occupied that long leaves its slot untested until the next pass, so the one-sweep bound does not hold for it.
   * - Slot tests stop when every VC is down to one slot
     - No slot can then be taken without emptying a VC. Only a corrected error can still fail the port.
   * - Raw test accesses wait for idle RAM cycles
     - A port that is written or read in every cycle stalls the slot test.
   * - Slot sideband flops that were never written are unknown in simulation
     - They hold data, so they are not reset. A slot test of a slot that never held a flit compares unknown values and stops in simulation, so the top-level buffer tests fill the RAM words and sideband flops with random values at time zero. Silicon powers up with some value, which the transparent test handles.
   * - The sideband of every slot is stored three times
     - A single stuck flop must not misroute a flit. This costs 1,914 flops per mesh port at the defaults, and the area is not measured after layout.
   * - The flag check catches a wrong count only when the VC is empty or full
     - The check compares full and empty flags, which tell the counts apart only at those two points.
   * - ``access_ready`` of ``lnc_ibuf`` is combinational from ``in.valid`` and the read grant
     - It follows the datapath in the same cycle, so the test engine sees a combinational path from the stage 1 flit and the grant.
   * - Allocator fairness has no proven bound
     - The tests fail at a wait of 400 cycles (800 in ``alloc_saturate``), and the longest wait seen is about 355 cycles.
   * - An input can lose a cycle during a link replay
     - Link readiness is applied after output arbitration, because it arrives late from the link.
   * - Speculative switch grants are rare under load
     - About 0.2% of VC grants come with a speculative switch grant, because a speculative request is dropped whenever a non-speculative request wants the same output.
   * - Peek, notice and discard requests are served one cycle after they are raised at the earliest
     - They are registered in ``lnc_alloc``.
   * - The error notice adds a 2:1 multiplexer in stage 3
     - It selects the notice head, kind and poison bit in front of the crossbar.
   * - Router events reach the registers one cycle late
     - They are registered in the router.
   * - Small NI tables are flop arrays, not ``lnc_ram_1r1w`` instances
     - They are below the 4,096 bits at which the wrapper places a macro, so the logic is the same, but the wrapper's checker does not see them.
   * - The RAM macro's write mask is tied high
     - This assumes that a high mask bit means write, which the PDK does not state.
   * - Synthesis warns that reads of arrays in the probe unit can pass their end
     - In ``lnc_probe``, ``lnc_probe_decide``, ``lnc_probe_switch`` and ``lnc_probe_fifo``, an index beyond the last entry gives X in simulation and any value in the netlist.
   * - ``lnc_probe.sv`` and ``lnc_probe_decide.sv`` are longer than about 600 lines of logic
     - They were not split further.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The CI time on two cores is estimated, not measured
     - ``.ci/run`` took 13 minutes with five jobs on eight cores and used 89 minutes of CPU time, which gives about 45 minutes on two cores. No run was made on a two-core machine.
   * - The full regression has not been run as a whole
     - Its 8 x 8 memory-build runs (``top_uc1_fuses_8x8``, ``top_uc1_fuses_hotspot_8x8``, ``top_uc1_kill_8x8``), ``top_bist_acceptance``, ``top_bist_coupling_1024``, ``top_uc3_crc_long``, ``circuit_drain_8x8`` seed 3 and the extra seeds were not completed. The regression runs that were made are named in *Verification*.
   * - Synchronizer uncertainty is modelled only as a whole word resolved one cycle late
     - A testbench define selects it. There is no bit-level metastability model.
   * - Few reads of the crossing FIFO land in the first cycle after a side comes up
     - The FIFO is empty then in the tests.
   * - An event in the cycle in which its counter is cleared, and an event in the cycle of a W1C write, are not checked
     - The register tests do not line them up, and the saturation test forces a counter directly.
   * - The two 8 x 8 throughput runs leave out the bound checkers of ``lnc_ibuf`` and the common units
     - They make the run several times slower. The other checkers stay in.
   * - The circuit tests reach the model cases' step order only by timing
     - The testbench cannot stop a router at a given step, so each case is repeated at a range of offsets on 3 x 3.
   * - The credit queue's merging of depth changes is checked only by the link testbench's model
     - ``lnc_link_chk`` does not see the queue's state.
   * - Propagation bounds of fault state are checked only in the three-router fault manager testbench on idle links
     - No test has probe messages competing for the link's circuit queue, or replays.
   * - The probe model leaves out a link death together with a competing packet
     - The combined run took more than five minutes. The model also leaves out credits in flight, more than one recovery VC per port, the second message class, the reroute cache order, NACK causes other than busy, the link's error window and early replay timeouts.
