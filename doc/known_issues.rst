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
     - ``make coverage`` builds the testbench in Verilator with line, branch and cover-point coverage. It ran on ``common_crc16``. The tiles now build once as Verilator hierarchical blocks, but the coverage of the unit and top-level suites was not run.
   * - Formal proofs run at small sizes, with models at their edges
     - ``make formal`` proves the redirection table, the credit invariant, link replay and one-hot grants (*Formal proofs* in *Verification*). The credit proof takes a model of the input VC and a lossless link, the replay proof covers safety and not progress, and the pool proof issues one test command at a time. Larger sizes rely on the simulation assertions.
   * - Layout runs on the memory build tile at 64-bit flits only
     - ``make pnr`` lays out ``lnc_tile_axi_syn`` with FLIT_W 64. The 2 x 2 mesh and the tile at 256-bit flits were not laid out, because the tile's detailed route alone peaked at 7 GB. The routed netlist is not checked for equivalence with the RTL, not simulated, and not checked for DRC and LVS in KLayout.
   * - The mesh tops are not synthesized
     - The router, the AXI NI and both tiles are (``make synth TOP=lnc_router_syn``, ``lnc_axi_ni_syn``, ``lnc_tile_axi_syn``, ``lnc_tile_axis_syn``).
   * - No 16 x 16 mesh has been simulated, and the stream build runs at 2 x 2 and 4 x 4 only
     - The memory build's top-level suite ran at 2 x 2, 3 x 5, 16 x 2 and 4 x 4 (*Sizes and parameters* in *Verification*). ``top_smoke_16x16`` and ``top_random_16x16`` are registered in the regression and were not run, because no run had the memory free.
   * - The mutant table has no rows for ``lnc_probe``, ``lnc_bist``, ``lnc_link``, ``lnc_xbar`` and ``lnc_route``
     - Their lines were being rewritten when the rows were drawn, so the rows come from the common units, the input buffer, the registers and the NI's inner units. Two rows left the table because their lines are gone, and one row was drawn from ``lnc_alloc`` in their place, so it holds 30.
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
     - The latest ``make synth TOP=lnc_router_syn`` gives -237 ps in stage 1, -165 ps in stage 2 (the allocator's notice flag to an input buffer's room flag), -43 ps in the link and -557 ps inside the probe unit (record stage to the claim timers), with stage 3, stage 4, the slot pool, the buffer test and the fault manager met. The layout estimate misses by 66 ps, on a path from the link's input register to the probe unit's stage 1. Stage 2 was redesigned after two earlier attempts and its figures move by up to about 350 ps from one build to the next after small changes. The late grant still drives the input buffer's VC state and the slot RAM address, and the RAM address passes (+143 ps in a trial) once the buffer reads from the input arbiter's early request, which needs a new signal in ``lnc_ivc_if``.
   * - The memory build tile misses the mesh clock
     - ``make synth TOP=lnc_tile_axi_syn`` gives a layout estimate 75 ps short (202 ps with ideal clocks) on the router's own worst path, from a link's input register to the probe unit's stage 1. Before placement the probe unit is at -420, stage 2 at -195, the register block's event count to ``irq`` at -110, the initiator's read release at -58, the injection path at -57 and the tag table at -40 ps. The earlier miss of 896 ps came from synthesis building the repeated modules (input buffers, links, crossing FIFOs) apart against port budgets, which relaxed the whole mesh clock. Every top is now built flat (*Synthesis*). The layout figures of ``make pnr`` predate the flat build.
   * - The stream build tile misses the mesh clock
     - ``make synth TOP=lnc_tile_axis_syn`` gives a layout estimate 292 ps short. That is 15.6% of the period, above the point at which synthesis trades timing for area on every mesh path, so its groups are worse than the logic allows (stage 2 -373, register block -364, delivery -169 and buffer test -159 ps before placement). The register block's path runs from the APB address through a channel counter's clear and limit compare to ``irq``. Two rewrites of the limit compare (a headroom subtraction, a registered limit flag) made the tile worse and were not kept. Every tile-clock path meets 2,500 ps.
   * - Hold at BC misses on the link inputs after layout
     - ``make pnr`` gives -28 ps (total -125 ps) from ``link_rx_word`` into the link input register, because the minimum input delay is 0 against a receive window of 10% of the period at WC. A minimum input delay taken from the sending router's clock-to-output is needed.
   * - The initiator's read release is one tile cycle of arbitration and lookup
     - It is -384 ps in the tile run and +152 ps in the NI's own run. Choosing the next tag a cycle ahead would close it at the cost of one tile cycle between back-to-back reads.
   * - The NI's own synthesis misses by 96 ps before placement
     - ``make synth TOP=lnc_axi_ni_syn`` gives -96 ps in the initiator, from the AR stage to the reorder buffer's used count, and meets every mesh path (the injection path with the epoch choice at +75 ps). The layout estimate meets the clock with 17 ps to spare.
   * - The Verilator build of the 4 x 4 top has not been shown within 10 minutes
     - The tiles have plain ports and build once as hierarchical blocks. ``make test-verilator T=top_reroute_after`` built the 4 x 4 memory top in 2,409 s (1,619 s of processor time, 1.5 GB) at a machine load of 25 to 44, and a build for ``top_smoke`` took 4,400 s at a load of about 30. No build was timed on an idle machine. The cross-tile credit checker is left out of the hierarchical builds, because it compares two routers.
   * - A slot test waits on a port without traffic once the spares are in use
     - No VC frees a credit to lend, so the take is cancelled after 1,023 cycles and the slot is tested in a later pass. A lending VC whose only empty entry is its write entry waits for its next read.
   * - Use case 1 on the 8 x 8 memory build has no verdict
     - ``top_uc1_fuses_8x8`` needs about 2,500 CPU seconds in the simulator and reached its time-out with 2,110 of 2,560 faulty-phase requests completed, all OKAY. From the Verilator build, a shortened run (``+transactions=5``) completed all 640 transactions of both phases and failed its ratio check at 3.47, which is no verdict on the full run. ``top_uc1_fuses_hotspot_8x8`` and ``top_uc1_kill_8x8`` were not run.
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
   * - ``top_k_change_detours_short``
     - With the capped backoff, retries come sooner, and at seed 1 a probe arrival at tile (1,2) waits 65 to 73 cycles for the probe unit's pipeline, against the 64 that ``a_probe_taken`` allows. Every transaction completes OKAY. The stage 1 round robin over 74 entries has no 64-cycle bound by construction, so either the bound must be derived from the pipeline or arrivals must go first. ``top_k_change_detours`` and ``top_k_change_one_detours`` pass at their seeds.
   * - ``top_tag_losses`` (regression)
     - Losing more than 16 answers on one tag takes at least nine 65,536-cycle slices, about 720,000 mesh cycles and 17 hours in the simulator here. Its first stage passed (8 answers lost in the first slice, a lone read then took another tag), and the run was not completed. ``ni_lost_answers`` loses 17 answers on one tag at the NI alone and passes.
   * - ``top_axis_dest_cut_long`` (regression)
     - The part the test checks first passes at seed 1: the messages toward the cut tile leave ``s_axis`` at full rate once it is marked, CNT_DECERR counts 12, and the reachable channels waited at most 1,539 cycles against the bound of 7,872. The final drain then misses the testbench's 400,000-cycle watchdog with 18 messages reported open, of which 12 are the dropped ones toward the cut tile. The cause was not found.

Departures from the specification
---------------------------------

The specification keeps its rule for each of these, because the built behavior is weaker.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - The error window can span up to 9 ceil(ERROR_WINDOW / 8) cycles
     - The window slides in steps of one eighth of ERROR_WINDOW, so errors up to one eighth further apart can add up.
   * - At 64-bit flits, W and R run at about half a beat per tile cycle
     - Every beat takes a strobe or response flit and a data flit.
   * - At 256-bit flits, single-beat writes enter the network at one every two cycles
     - Every write carries a header flit before its data.
   * - A head granted in the two cycles before its link detects its own death is lost
     - A link that dies by heartbeat loss or the error threshold stops sending when its dead flag rises, and a flit reaches the link two cycles after its grant. The allocator stops grants in the cycle the flag rises, so such a packet is answered by the initiator's timeout. Deaths that go through the fault manager (fuses, FAULT_SET, a failed pool, a neighbor's report) are exact.
   * - A notice circuit whose first hop dies after COMPLETE, before the notice leaves, is dropped
     - It is counted as ``class1_dropped``, and the initiator's timeout answers.
   * - The link counts each error one cycle late
     - The error pulses are registered ahead of the window count, so a link dies one cycle later than the error that crosses the threshold.
   * - A stream message of which no beat reached ``m_axis`` before a mesh reset is lost without a mark
     - A mesh reset loses every message in flight. One that had started on ``m_axis`` is ended with the added beat (TKEEP zero, TLAST and TUSER set), but one still in the network or in the sending crossing leaves no trace at the receiver, and the rest of a message cut at the sender is dropped up to its TLAST and counted nowhere. Such a loss can be found only at the application level, for example by numbering messages.
   * - A whole stream message inside a skipped or dropped segment leaves no mark on ``m_axis``
     - Only CNT_TIMEOUT, STREAM_SKIPPED and STREAM_DROPPED show it.
   * - Trailing stream segments lost together are skipped one receive timeout apart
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
   * - An unreachable group of two or more live tiles gets DECERR only from a search without a busy refusal
     - The fault map decides DECERR at once only for a tile that is cut off alone (its router dead or every link of it dead), at a router next to it. For a group of live tiles that no live path joins to the switch router, under load the initiator's timeout can answer SLVERR first. A search that looks past busy hops needs per-router state that a bounded table cannot give without waiting.
   * - The DECERR bound under load needs routers that know the cut
     - The cut-off verdict needs a router next to the destination that has learned every link death of it, and a neighbor whose own link to the destination died first never receives the later fault-state messages. The first request from a switch router that is not next to a cut-off tile has no DECERR bound under load, because its probe must reach a router that knows. Later requests use the cut-off entry that the KILL left in the reroute cache.
   * - The progress bound of the oldest packet is a liveness bound
     - B_PROGRESS is 6,720 cycles with one competing claim at the defaults, above NI_TIMEOUT, and holds only when every hop passes one flit of a circuit per cycle. Rank ages saturate at 15, after which the order falls back to a fixed one by router, context and destination, and with one recovery VC per class a claim left by a packet that finished elsewhere closes that port to lower-ranked packets for up to the claim timeout.
   * - A router's death notice can be lost
     - A router whose local pool fails tells its neighbors and kills its links 32 cycles later. If the notice is not delivered within that time (a replay on the link), the neighbors learn only of their own link's death, by heartbeat, and NEIGHBOR_ROUTER_DEAD stays clear.
   * - The far side of a link killed at one side learns of it only by heartbeat loss
     - The dead side sends nothing, so the far side keeps sending into the link for up to HEARTBEAT_TIMEOUT + 8 cycles.
   * - The drain bound covers two attempts and no queueing
     - A packet that retries more often, or waits in queues under sustained overload, can stay in the network longer than B_DRAIN. The AXI NI's destination holds then stop keeping a later request from overtaking an old one, and the target refuses the old one with SLVERR.
   * - A request overtaken in the network after a timeout of its NI completes with SLVERR
     - The target refuses a request whose timeout count is below one it has taken from that tile, even though that request had not timed out itself.
   * - A request carrying a new timeout count waits at its target until ``m_axi`` is idle
     - The requests behind it wait too.
   * - The timeout count compares correctly within 32,768
     - A source whose count moved on further since the target last took one of its requests is refused until the count moves on again.
   * - A stream segment closed without a credit can find no place at the receiver
     - A segment of an unreachable channel, or one left open when the sender restarts after a tile reset, is sent without a credit because its credits may never return. Without a place it is dropped, counted in STREAM_DROPPED, skipped one receive timeout after it enters the window, and its message ends with the added beat.
   * - CNT_DECERR of the stream build can count a message twice
     - A notice carries no segment number, so when the notice of a later segment overtakes that of the message's first segment, the message is counted twice. ``axis_decerr_detour`` saw 13 for 12 once, with a message shape that the registered stimulus no longer makes.
   * - A stream channel whose credit returns cannot come back while its segments arrive holds ``s_axis``
     - DECERR marks only the forward path, so such a channel is never marked and its source waits for credits indefinitely. It was seen in a run with DETOUR_LIMIT 0 on one tile only.
   * - NI_TIMEOUT must be alike on every tile of the stream build
     - A receiver ends a quiet message after its own NI_TIMEOUT plus the receive timeout, which covers the sender's sync interval only when both tiles have the same NI_TIMEOUT.
   * - More than four initiator threads interleaving exclusive sequences at one target can keep failing
     - They take each other's pairing entries, so progress is not guaranteed under sustained contention.
   * - An answer that stays in the network for more than 524,288 mesh cycles can complete a later use of its tag
     - The epoch of a use comes from a window of eight 65,536-cycle slices, so it comes round again, and the network enforces no packet lifetime. A test with an answer held back for 16 slices (outside the suite) saw it complete a newer read. Every other late answer is discarded and counted in CNT_LATE.
   * - A tag takes eight lost answers at once and then one per slice
     - A tag whose whole window of epochs is abandoned stays out of use until the next slice begins, at most 65,536 mesh cycles, so the 64 tags together sustain one lost answer per 1,024 mesh cycles.
   * - A master streaming writes on one AWID gets one burst per round trip
     - The network does not order packets of one flow. Pipelining same-ID writes belongs with end-to-end retransmission (later work). ``top_same_awid_writes`` measures the rate.
   * - The stream segment length is a parameter (SEGMENT_FLITS)
     - No register field is assigned for it until the stream NI is built.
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
   * - ``lnc_probe.sv``, ``lnc_probe_decide.sv``, ``lnc_axi_ni_mesh.sv``, ``lnc_regs_file.sv``, ``lnc_axis_ni_recv.sv`` and ``lnc_axis_ni_send.sv`` are longer than about 600 lines
     - Most of ``lnc_probe.sv`` and ``lnc_axi_ni_mesh.sv`` is the port wiring of their sub-units. The stream channel counters would be the next unit to split from ``lnc_regs_file``, and the sync and probe logic from the stream sender.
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
     - ``lnc_tile_core`` takes bits 4:2 off before the registers see the status, and ``lnc_regs`` takes off the drop pulse in bit 5, so the ports of ``lnc_tile_core`` stayed those that both tiles share.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - CI is not shown within 45 minutes on two cores
     - ``.ci/run`` pinned to two cores with ``taskset`` on a clean clone with an empty HOME, while the other six cores ran other simulations at a load of 25 to 40, was stopped after 86 minutes in its test step, with five 4 x 4 top-level tests at their 600 s time-out after the simulator restarted in its slower mode. The simulator's threads and the job count now follow the cores the run may use, and the slower 4 x 4 memory-build and stream-build tests moved to the regression. The last ``.ci/run`` on a clean clone with an empty HOME, before three more tests moved (``top_apb_mesh_reset``, ``top_reroute_after``, ``top_axis_dest_cut``), passed in 1,379 s on eight cores with five jobs (lint 159, test 761, elab 4, formal 276 and mutants 179 s) and used 126 minutes of processor time, which is about 63 minutes on two cores. No two-core run of it was made, and coverage is not yet part of CI.
   * - The flop build of ``lnc_ram_1r1w`` and ``lnc_ibuf_vc`` read past their end at sizes that are not a power of two
     - ``make elab`` now fails on any read that can pass the end of an array, and no lint top has one. The flop build of the RAM wrapper reads past its end when the slot count is not a power of two (FLIT_W 64 in the 2 x 2 tests), and ``lnc_ibuf_vc`` reads past its ring arrays at VC depths that are not a power of two, which the specification allows but no test uses.
   * - The full regression has not been run as a whole
     - Its 8 x 8 memory-build runs (``top_uc1_fuses_8x8``, ``top_uc1_fuses_hotspot_8x8``, ``top_uc1_kill_8x8``), ``top_bist_acceptance``, ``top_bist_coupling_1024``, ``top_uc3_crc_long``, ``circuit_drain_8x8`` seed 3 and the extra seeds were not completed. The regression runs that were made are named in *Verification*.
   * - The per-link credit checker stops once either end of its link is dead
     - After a death only the ``lnc_ibuf_chk`` assertions guard the credits of that link.
   * - In the hierarchical Verilator build, the timing of a forced link death depends on the order of processes
     - The testbench's request and the tap's force run at the same falling edge and meet only through a C array, so if the order differed between tiles a death would land a cycle off its plan. ``top_reroute_after`` failed once in that build (a read answered SLVERR by the NI timeout) and passes now at seeds 1 to 18, with logs that match the simulator's; the failure was not reproduced from committed sources. Deciding each death one falling edge ahead, latched by the tap at the rising edge, would remove the dependence.
   * - ``top_reroute_at`` and ``top_reroute_before`` never see the head win its VC
     - The link's dead flag rises one cycle before the fault map shows the death, so in both tests the head is refused before its VC grant. Only ``top_reroute_after`` exercises a head that gives back a VC it has won.
   * - ``top_axis_dest_cut`` cuts its destination through FAULT_SET
     - FAULT_SET is a product input, and the testbench should cut links by force on their wires. The newer stream tests (``top_axis_decerr_end``, ``top_axis_uncredited_drop``) use force, and ``top_axis_dest_cut`` keeps FAULT_SET so that its earlier checks and timing stay as they were.
   * - The wait behind an unreachable stream channel is measured at the ports
     - A held beat of the watched channel is charged to every waiting message of another channel, even when a segment of a third channel waiting for a credit is ahead of it in the crossing, and the bound is stated for zero load while ``top_axis_dest_cut`` runs under traffic.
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
   * - ``make model`` has not been run whole since the claim and verdict rules changed
     - Scenarios 6 and 7 ran at every K and in both mixed-K pairs, scenarios 1 to 5 at K = 0, and the four replaced-rule runs found their counterexamples. Scenarios 1 to 5 at K = 1 to 4 and their mixed-K pairs, and the link and pipeline models, were not run again. *Protocol models* marks these results as not run. Scenario 7 is cut down to a TTL of 8 and two early retries of the younger packet.
