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
   * - Coverage has been run on one unit test only
     - ``make coverage`` builds the testbench in Verilator with line, branch and cover-point coverage. It ran on ``common_crc16``. The top-level suite builds flat in Verilator, in about half an hour and up to 17 GB, so its coverage was not run.
   * - Formal proofs are not run
     - ``make formal`` is not provided. The one-to-one redirection table, the credit invariant, replay without loss or duplication and one-hot grants are checked by assertions in simulation only.
   * - Placement and routing are not run
     - ``make pnr`` is not provided. Clock tree, hold timing and the fast corner are therefore not checked.
   * - The mesh tops, the stream NI and the stream tile are not synthesized
     - The router, the AXI NI and the memory build tile are (``make synth TOP=lnc_router_syn``, ``lnc_axi_ni_syn``, ``lnc_tile_axi_syn``).
   * - No 16 x 16 mesh has been simulated, and the stream build runs at 2 x 2 and 4 x 4 only
     - The memory build's top-level suite ran at 2 x 2, 3 x 5, 16 x 2 and 4 x 4 (*Sizes and parameters* in *Verification*). ``top_smoke_16x16`` and ``top_random_16x16`` are registered in the regression and were not run, because no run had the memory free.
   * - The mutant table has no rows for ``lnc_probe``, ``lnc_bist``, ``lnc_link``, ``lnc_xbar``, ``lnc_route`` and ``lnc_alloc``
     - Their lines were being rewritten when the 31 rows were drawn, so the new rows come from the common units, ``lnc_fmgr``, the registers and the NI's inner units.
   * - The stream NI has no credit or timeout register
     - Credits are fixed at CHANNEL_SEGMENTS, and the receive timeout is the drain bound taken from ROUTE_CFG.
   * - ``lnc_axis_ni`` has no lint top of its own
     - slang refuses a top with interface ports, so it is linted inside ``lnc_tile_axis``.

Missed and unmeasured targets
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Use case 1 latency is 2.02 times the fault-free mean, against at most 2
     - ``circuit_use_case1_window`` (8 x 8, six dead links, 0.1 flits/node/cycle, 4-flit packets, a 1,000-cycle window, seed 1) measured 59.7 cycles against 29.6. Every normal VC now has its own switch context, but a VC carries one circuit at a time and a probe hop costs about 12 cycles round trip, so the next switching head of a VC waits for the COMPLETE of the packet ahead of it. The 3,000-cycle ``circuit_use_case1`` did not complete. On the memory build the ratio was 2.46 on 2 x 2 with one dead link and 5.02 on 3 x 5 with two, where the target does not apply.
   * - The router misses the mesh clock of 1,876 ps in several path groups
     - ``make synth TOP=lnc_router_syn`` gives -289 ps in stage 2, -261 ps in stage 1, -523 ps inside the probe unit (record stage to the claim timers), -65 ps in the slot pool and -43 ps into the buffer test's raw read. The layout estimate misses by 63 ps, on a path from the link's input register to the probe unit's stage 1. Stage 2 was redesigned (an arbiter without a search, one-hot grants, grant registers loaded every cycle) after two earlier attempts, and moved from -254 to -289 ps as other units changed. The allocator's own endpoints are at -170 to -226 ps. The late grant still drives the input buffer's VC state and the slot RAM address, and the RAM address passes (+143 ps in a trial) once the buffer reads from the input arbiter's early request, which needs a new signal in ``lnc_ivc_if``. In stage 1 the late flit valid reaches the ring pointers through an insert's link choice. The fault-map and link-monitor misses are closed.
   * - The memory build tile misses the mesh clock
     - ``make synth TOP=lnc_tile_axi_syn`` gives a layout estimate 738 ps short. Before placement, stage 2 is at -1,008, the probe unit at -851, the buffer test at -692, stage 1 at -539 and the register block's event counter to ``irq`` at -869 ps. Because the mesh clock cannot be met, synthesis trades timing for area across the whole tile, so these figures are worse than the router's own.
   * - The initiator's read release is one tile cycle of arbitration and lookup
     - It is -384 ps in the tile run and +152 ps in the NI's own run. Choosing the next tag a cycle ahead would close it at the cost of one tile cycle between back-to-back reads.
   * - The NI's own synthesis misses by a few picoseconds before placement
     - ``make synth TOP=lnc_axi_ni_syn`` gives -14 ps (mesh_deliver) and -7 ps (tile_target). The layout estimate meets with 7 ps to spare.
   * - The Verilator build of the 4 x 4 top takes about half an hour, against at most 10 minutes
     - The tile takes its AXI ports as interfaces, and Verilator cannot compile a module with interface ports as a hierarchical block, so the mesh is built flat (about 1.2 GB of C++, up to 17 GB). With the tile as a block the build used 0.5 GB per process and produced 75 MB of code, but took 42 minutes on a machine at load 50, so the 10-minute figure was not shown either way. A flat-port tile wrapper in the mesh would let the tile be built once.
   * - One stream channel carries about 0.8 beats per tile cycle with short messages
     - ``axis_throughput`` gives 0.79 with messages of 1 to 23 beats, because the receiver's delivery unit idles about three mesh cycles between segments and does not read the next segment early. Long messages reach 0.974.
   * - A slot test waits on a port without traffic once the spares are in use
     - No VC frees a credit to lend, so the take is cancelled after 1,023 cycles and the slot is tested in a later pass. A lending VC whose only empty entry is its write entry waits for its next read.
   * - Use case 1 on the 8 x 8 memory build has no verdict
     - ``top_uc1_fuses_8x8`` needs about 2,500 CPU seconds and reached its time-out with 2,110 of 2,560 faulty-phase requests completed, all OKAY. ``top_uc1_fuses_hotspot_8x8`` and ``top_uc1_kill_8x8`` were not run.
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
   * - ``circuit_use_case1`` and ``circuit_use_case1_window`` (regression)
     - The latency ratio is above the target of 2, see above. ``circuit_use_case1`` did not complete.
   * - ``top_bist_local_fail`` (regression)
     - PORT_FAILED comes 525 cycles after T_DETECT, after 29 retirements. With every slot faulty each test also retires a slot and borrows an entry, so it takes about 159 cycles instead of the 64 the bound assumes. Link death, DECERR and every transaction are then correct.
   * - ``top_bist_port_fail`` (regression)
     - PORT_FAILED came within the bound (5,777 of 7,688 cycles) and the link died, but the run did not complete.
   * - ``top_uc1_fuses_16x2`` (regression)
     - With links 1-17 and 26-27 fused at 0.031 requests per tile and cycle, 73 requests end with SLVERR from NI_TIMEOUT from cycle 5,880 on. The bisection of 16 x 2 is two links wide, and the circuits around the fused links do not carry the load.
   * - ``top_uc1_kill_16x2`` (regression)
     - 63 cycles after router 22 is cut, the east input of tile 21 takes a write to VC 1 without a credit (``a_write_with_credit`` in ``lnc_ibuf_chk``, cycle 1,925).
   * - ``axis_decerr_detour`` and ``circuit_fused_detour_parallel`` (regression)
     - On 2 x 2 with tile 3 fused off, router 2 sends DECERR for a packet that is reachable through tile 0, because another packet of the same identity holds an uncompleted hop there (see the limitation on packet identity below).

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
   * - The error window can span up to 9 ceil(ERROR_WINDOW / 8) cycles
     - The window slides in steps of one eighth of ERROR_WINDOW, so errors up to one eighth further apart can add up.
   * - At 64-bit flits, W and R run at about half a beat per tile cycle
     - Every beat takes a strobe or response flit and a data flit.
   * - At 256-bit flits, single-beat writes enter the network at one every two cycles
     - Every write carries a header flit before its data.
   * - A head granted in the cycle after its output's death reaches the fault map is lost, and its hop is marked cut
     - The allocator registers the dead-port mask, so such a packet is answered by the initiator's timeout instead of a retry. The same can happen in the window before the fault map shows the death.
   * - The link counts each error one cycle late
     - The error pulses are registered ahead of the window count, so a link dies one cycle later than the error that crosses the threshold.
   * - A stream message of which no beat reached ``m_axis`` before a mesh reset is lost without a mark
     - A mesh reset loses every message in flight. One that had started on ``m_axis`` is ended with the added beat (TKEEP zero, TLAST and TUSER set), but one still in the network or in the sending crossing leaves no trace at the receiver, and the rest of a message cut at the sender is dropped up to its TLAST and counted nowhere. Such a loss can be found only at the application level, for example by numbering messages.
   * - A stream message whose segment with TLAST is lost stays open on ``m_axis`` until its channel sends another message
     - The receiver adds the end beat only before the next message's first segment, so a channel that goes quiet leaves its receiver in mid-message.
   * - A whole stream message inside a skipped segment leaves no mark on ``m_axis``
     - Only CNT_TIMEOUT and STREAM_SKIPPED show it.
   * - Trailing stream segments lost together are skipped one drain bound apart
     - The receiver learns of the next gap only after it skips the first.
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
     - An uncompleted hop of the other then counts as a loop, not as busy (a completed one counts as busy). The AXI NI keeps return handles unique. The stream NI does not: every segment of a channel has the same handle, and a channel can have segments on several VCs at once, so a segment that must detour can end with DECERR and be skipped at the receiver (``axis_decerr_detour``, ``circuit_fused_detour_parallel``). Distinct handles for segments in flight together, or a launch tag carried by the probe, would remove it.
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
   * - ``lnc_probe.sv`` (688 lines), ``lnc_probe_decide.sv`` (621) and ``lnc_regs_file.sv`` (610) are longer than about 600 lines
     - Most of ``lnc_probe.sv`` is the port wiring of its sub-units. The stream channel counters would be the next unit to split from ``lnc_regs_file``.
   * - A mesh port with every slot faulty fails only through a corrected error whose take runs out of time
     - Its idle recovery VCs can never lend, so retirement stops at 30 of 58 slots, and a take of a slot with a corrected error that times out with no spare left fails the port.
   * - The slot test's read right after its write checks the sideband write register
     - The sideband is written one cycle after its flit, from a register. The re-read after BIST_RETENTION checks the sideband flops.
   * - A waiting switch context gets a freed recovery VC ahead of younger packets only through its claim
     - A launch refused only by the router's own circuits waits and relaunches when an output VC is freed or after 64 cycles, and its claim lapses after C cycles. There is no other bound on the wait.
   * - Lint is clean at the default parameters only
     - At 2 x 2 with FLIT_W 64, NUM_VC 1 and VC_DEPTH 4, Verilator warns of VC indices truncated in ``lnc_ibuf``, ``lnc_alloc_in``, ``lnc_probe`` and ``lnc_probe_switch``, and of slices past the flit in ``lnc_axi_ni_req_unpack`` and ``lnc_axi_ni_resp_unpack``. The simulations at those parameters pass.
   * - Stream sequence numbers are 8 bits and generations 4 bits
     - A segment held longer than the drain bound could be taken as new after 256 later segments, and a stale sync can reach a receiver again after 16 TDEST changes within one drain bound.
   * - The per-channel stream events travel in reserved STREAM_STATUS bits inside the tile
     - ``lnc_tile_core`` takes them off before the registers see the status, so its ports stayed those that both tiles share.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The CI time on two cores is estimated, not measured
     - ``.ci/run`` on a clean clone took 15 minutes with five jobs on eight cores and used 97 minutes of CPU time, 90 of them in the simulator, which gives about 49 minutes on two cores. No run was made on a two-core machine.
   * - Synthesis warns of array reads that can pass their end in ``lnc_ibuf``, ``lnc_ibuf_pool``, ``lnc_xbar_out`` and ``lnc_alloc_in``
     - ``make elab`` lists them. An index beyond the last entry gives X in simulation and any value in the netlist. The probe unit and the NI no longer have such reads.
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
