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
   * - Switching packets still keep their normal VC, and a normal VC has one switch context
     - *Switch contexts* in *Probe unit* specifies two contexts per normal VC and held runs that are read sources of their own, so that packets behind a switching packet read on and at least two circuits of one VC are in flight. The router still has one context per normal VC, and a switching packet stays at the front of its VC until its COMPLETE, so the next switching head and every packet behind it wait for the round trip of its probe and COMPLETE. A first build of held runs that are read only at a packet boundary of their VC's front was dropped, because a bound run can then wait for a normal packet whose head waits for the run's own circuit (row 84 of *Design review*).
   * - The probe's steps miss the figures of *Circuit timing*
     - At the link ports the launch takes 13 cycles against 11, a probe hop 7 against 6 and an ACK hop 6 against 3 (``circuit_probe_timing``, listed as failing). The pass-through of ACK and COMPLETE from the message flags is not built.
   * - The defaults are NUM_VC 2 and K 2, where the redesign needs NUM_VC 3 and K 1
     - The capacity estimate of *Performance* needs NUM_VC 3 and K 1 with the steps of *Circuit timing* to stay within a use of 0.7 on every 8 x 8 fault set. The defaults change with the two items above, because without them the estimate misses at any default.
   * - ``make model`` does not pass, and the new counterexample cases have no circuit test
     - The probe model has circuit tags, freeing behind the tail, discard per circuit and two contexts with held runs (*Protocol models*). At K = 1, scenarios 1 to 6 pass and the three replaced-rule runs (``probe_tail_frees_hop``, ``probe_match_vc_only``, ``probe_discard_after_tail``) find their counterexamples, but scenario 7 and the new scenario 8 (a link death at any step) run past the five-minute limit, so no passing run shows the link-death cases. K = 0 and 2 to 4, the mixed-K runs, the older replaced-rule runs, the link model and the pipeline model were not rerun. The cases ``model_probe_waits_for_discard``, ``model_ack_by_tag`` and ``model_no_drain_after_tail`` of ``dv/tests/cases`` have no ``circuit_case_*`` test. The probe unit tests ``probe_tag_reuse`` and ``probe_tag_kill_behind_tail`` reach the hazards of the last two. The model has no mesh reset, so a reset in mid-setup is left to the testbenches. From earlier runs, ``link_window_too_deep`` runs with one fault because two took 459 s, and the pipeline order runs use 3 records, 2 other entries and a 1-cycle drain, so they show that no wait exceeds its bound, not that the bound is reached at 4 stages.
   * - Coverage in CI measures 21 design files only
     - ``make coverage``, which CI runs, builds 11 unit testbench models in Verilator and gives 98.9% of line and 95.2% of branch points over the 21 design files they measure, ``lnc_fmgr`` and ``lnc_reach`` at 100% of both (*Coverage results* in *Verification*). The router, probe unit, allocator, crossbar, AXI NI, stream NI and tile files are reached only by the models that ``make coverage COVERAGE_FULL=1`` adds, and none of those builds finished on the loaded machine, so those 49 files have no figure and stand in ``dv/coverage_shortfalls.txt``. ``lnc_ibuf_pool`` reaches 87.8% and ``lnc_bist`` 85.7% of their branches, for the reasons given in that list. Six of the test plan's cover points have no cover statement (fault kind per port, NACK cause, K 0 to 4, circuit messages, retirement, stream TUSER marks), and the AXI response and mid-traffic reset points exist only in the top-level cover group, which CI does not build. ``tb_lnc_route_cache`` does not run in Verilator, because ``randomize()`` fails on its ``dist`` constraints there.
   * - Formal proofs run at small sizes, with models at their edges
     - ``make formal`` proves the redirection table, the credit invariant, link replay, one-hot grants and the crossing FIFO's order (*Formal proofs* in *Verification*). The credit proof takes a model of the input VC and a lossless link, with RECALLs from that model answered over a second lossless wire, and the pool proof issues one test command at a time. With the recall the credit proof takes 274.8 s of processor time, close to the 300 s limit of ``make formal``. ``link_progress`` (``make formal-full``) bounds replay progress at 19 cycles, to depth 22, only for a word after which no fault comes. With one fault the bound is above 32 cycles and was not found. The crossing FIFO proof starts after the reset handshake and takes each synchronizer word whole, so it does not show why the pointers cross in Gray code. Larger sizes rely on the simulation assertions.
   * - Layout runs on the memory build tile at 64-bit flits only
     - ``make pnr`` lays out ``lnc_tile_axi_syn`` with FLIT_W 64. The 2 x 2 mesh and the tile at 256-bit flits were not laid out, because the tile's detailed route alone peaked at 7 GB. The routed netlist is not simulated, not checked for DRC and LVS in KLayout and not checked for equivalence with the RTL (*Layout* in *Synthesis*).
   * - The mesh tops are not synthesized
     - The router, the AXI NI and both tiles are (``make synth TOP=lnc_router_syn``, ``lnc_axi_ni_syn``, ``lnc_tile_axi_syn``, ``lnc_tile_axis_syn``).
   * - No 16 x 16 mesh has been simulated
     - The 16 x 16 memory build fits the machine in Verilator at 256-bit flits (the tile's verilation took 0.8 GB, the rest's 1.4 GB, no compile above 1.8 GB). An optimized build was not finished, and with the rest compiled without optimization ``top_smoke_16x16`` did not pass its reset in 7 minutes, so ``top_smoke_16x16`` and ``top_random_16x16`` have no verdict. The stream build's 16 x 16 list was not run. The stream build's smoke and random tests pass at 2 x 2, 3 x 5 and 16 x 2 (*Sizes and parameters* in *Verification*).
   * - The hierarchical Verilator build compiles each block library twice
     - The top's verilation keeps ``--binary``, so its own make builds the block library beside the hierarchical make, under the same job slots. ``make regression`` runs the 8 x 8 and 16 x 16 acceptance tests in the simulator, where the 16 x 16 ones need more memory than the machine has; they have been run only from ``make test-verilator``.
   * - The mutant table has no rows for ``lnc_probe``
     - Its lines were being rewritten when the rows were drawn. The table holds 53 rows, 26 of them from ``lnc_bist``, ``lnc_link``, ``lnc_route``, ``lnc_xbar`` and ``lnc_axis_ni``. Five rows left it because their lines are gone (m011, m034, m049, and m065 and m075 after the timing changes of the stream receiver and the credit recall in the output unit). The proof of m051 covers FLIT_W 64 with one VC and one recovery VC of depth 4 only, and that of m078 covers FLIT_W 64 only.
   * - Mutant m063 is waived on reasoning alone
     - The mutant makes the stream NI take a class 1 flit as a credit packet when its message is a credit, whatever its kind and type, or when it is a single data flit of any message. The mesh sends neither, because credit packets are the only class 1 data and a class 1 packet that fails is dropped without a notice, so no test of the stream build can kill it. A proof needs ``lnc_axis_ni_mesh`` with its ejected class 1 flits limited to credits and notices, and that harness has not been written, so the row is waived (``dv/mutants/waivers.tsv``), the only waiver of the table.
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
   * - The router misses the mesh clock of 1,876 ps
     - ``make synth TOP=lnc_router_syn`` on the tree before the circuit tags gives stage 1 -252, stage 2 -296 (an input VC's state), probe unit -192, slot pool -190 and buffer test -99 ps before placement, with stage 3, stage 4, the link and the fault manager met (*Fault manager and buffer test* in *Synthesis*), and a layout estimate 15 ps to spare. Runs of this router move by up to about 350 ps from one build to the next after small changes. The buffer test's path ends at ``access_read_q`` in ``lnc_ibuf``, which the allocator's late read grant sets, so it needs the raw read decided from a register in the input buffer. The late grant still drives the input buffer's VC state and the slot RAM address, and the RAM address needs an early read request in ``lnc_ivc_if``. The slot pool path ends in ``lnc_ibuf``'s credit compare and ``lnc_route``'s tail choice, which a registered freed flag from the pool and a prefix OR would shorten. The paths from a link's input register through the CRC check into the fault manager belong to no path group and were timed apart at -101 ps.
   * - The memory build tile misses the mesh clock before placement
     - ``make synth TOP=lnc_tile_axi_syn`` gives a layout estimate 4 ps to spare with clock trees and 217 ps short with ideal clocks. Before placement stage 2 is at -227, the probe unit at -160, the NI's injection at -147, stage 1 at -142, the buffer test at -61, the slot pool at -42 and the NI's delivery at -11 ps (*NI and register block paths in the tiles* in *Synthesis*). The injection path met the clock with 142 ps to spare in the run before, with the same logic, and runs through the injection arbiter's grant into the choice of the 256-bit flit. The tag table (+400 ps), the rest of the initiator (+221 ps), the target (+252 ps) and the register block (+375 ps) meet their clocks. Every top is built flat (*Synthesis*).
   * - The stream build tile misses the mesh clock
     - ``make synth TOP=lnc_tile_axis_syn`` gives a layout estimate 140 ps short, on a router path from a link's dead flag to an input VC's room flag. Before placement the slot pool is at -299, stage 2 at -218, stage 1 at -208, the probe unit at -141 and the stream receiver's delivery at -172 ps (*NI and register block paths in the tiles* in *Synthesis*). The receiver's path runs from a channel's head sequence through the delivery arbiter to the start of the picked segment. Its earlier worst paths, into the drop backlog and the known count, now meet the clock. The sender's channel state (+221 ps) and the register block (+245 ps) meet the clock, and every tile-clock path meets 2,500 ps.
   * - The NI alone has not been synthesized since the buffer space check changed
     - ``make synth TOP=lnc_axi_ni_syn`` gave -1 ps in the target (the read buffer's used count) and +1 ps in the delivery before the change, and a layout estimate 24 ps to spare. The read buffer now keeps its free count, so its space check is one compare of two registers, and the target meets the clock by 252 ps inside the memory build tile. The stamp check adds compares to the NI's ejection and slot paths.
   * - The Verilator build of the 4 x 4 top has not been shown within 10 minutes
     - The tiles have plain ports and build once as hierarchical blocks. ``make test-verilator T=top_reroute_after`` built the 4 x 4 memory top in 2,409 s (1,619 s of processor time, 1.5 GB) at a machine load of 25 to 44, and a build for ``top_smoke`` took 4,400 s at a load of about 30. No build was timed on an idle machine. The cross-tile credit checker is left out of the hierarchical builds, because it compares two routers.
   * - The local port does not recall credits
     - The NIs do not answer a RECALL, so ``lnc_ibuf`` keeps RECALL at 0 at the local port and lends there only by SHRINK. With the spares in use, a take at a local port without traffic waits for a freed credit and is cancelled after 1,023 cycles, and the slot is tested in a later pass. A mesh port lends by recall within about 14 cycles.
   * - A lending VC whose only empty entry is its write entry waits for its next read
     - After a loan by SHRINK or by recall the VC holds at most its new depth of flits, counting those in flight, so this happens only when it holds exactly that many and none is in flight. The write entry is not removed, so the take waits for a read of that VC.
   * - Use case 1 on the 8 x 8 memory build misses its latency target
     - ``top_uc1_fuses_8x8`` measured a ratio of 6.91 against at most 2 (see *Failing tests*) at about 0.119 flits/node/cycle, because the testbench counted 3.2 flits per transaction where its traffic takes 3.8. The load is now computed from the flits of each transaction, and the 8 x 8 run at 0.1 was not repeated. The traced 4 x 4 run (``top_uc1_fuses_trace``) gives 4.29 at 0.1 and 2.01 at 0.05, and shows the cause (*Use case 1 latency* in *Performance*): a normal VC carries one circuit at a time, its switch context is busy for about 18 cycles plus 13 a circuit hop, and packets queued behind a switching head wait for it. The memory build's packets average 1.9 flits, so each class carries about twice the circuits of 4-flit traffic. ``dv/top/uc1_capacity.py`` estimates a use of 1.96 at the worst switch port of the 8 x 8 fault set, so the circuit throughput must rise about fourfold, which needs circuits that carry more than one packet or hops held for less than a round trip. The hotspot variant gives 6.38, and the kill variant has no verdict.
   * - The slot test's worst-case detection time is not simulated at the defaults
     - One sweep is 2 (S - 1) test periods, 116,736 cycles for a mesh port at the defaults. ``router_bist_sweep`` runs one router at BIST_PERIOD 1,024 with a stuck-at and a transition fault in VCs without traffic, and both were retired within the bound (9,296 and 32,882 cycles against 117,760), but both slots come early in the ascending pass. A fault placed just behind the test, which waits almost a whole sweep, was not simulated at the defaults. The unit tests run at BIST_RETENTION 4 and a 48-cycle period.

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
   * - ``circuit_probe_timing`` (regression)
     - The probe's steps miss the figures of *Circuit timing* in *Probe unit* (PROBE_LAUNCH_MAX 11, PROBE_FORWARD_HOP_MAX 6 and ACK_HOP_MAX 3 in ``tb_circuit_pkg``). At seed 1 every circuit measured a launch of 13 cycles, a forward step of 7 cycles per hop and an ACK step of 6 cycles per hop, at K = 0 to 4 and on circuits of 3 to 5 hops, before the circuit tags (see *Features not yet built*).
   * - ``circuit_read_on`` (regression)
     - A packet behind a switching packet in its normal VC waits for that packet's whole circuit, because the VC carries one circuit at a time (see *Features not yet built*). At seed 1 and K = 2, before the circuit tags, the two packets behind a 4-flit switching packet waited 64 cycles each, the second switching packet 68 cycles and the packet behind both 120 cycles, at zero load and at 0.05 flits/node/cycle elsewhere alike, against bounds of 33 and 65 cycles.
   * - ``top_bist_local_fail`` (regression)
     - At seed 1 after credit recall, which the local port does not use, tile 3's local port had not failed at T_DETECT, 4,616 cycles after every slot went bad, with 30 of 34 slots retired (SLOT_STATUS 0x00001E00), so every VC was down to its last slot. Before the recall PORT_FAILED came 525 cycles after T_DETECT, after 29 retirements. With every slot faulty each test also retires a slot and borrows an entry, so it takes about 159 cycles instead of the 64 the bound assumes. All 1,249 transactions completed with OKAY.
   * - ``top_bist_port_fail`` (regression)
     - At seed 1 after credit recall the run completed in 304 s with a time-out of 1,200 s (``TEST_TIMEOUT``), and fails with 23 errors and no assertion failure. Tile 14's north pool failed 3,221 cycles after every slot went bad, within the bound of 7,688, after 48 retirements, because its recovery VCs now lend as well, and the link died. Three reads (src 14 to dst 1, src 6 to dst 12 and one more) were answered SLVERR in the cycles around the failure, 22 beats in all, before the test's poll, which runs every 64 cycles, had seen the failure and allowed SLVERR on that link. The same poll found no PORT_FAILED interrupt 43 cycles after the failure, and the interrupt status showed it 128 cycles after. Whether both are only the order of the test's checks was not settled. Every one of the 2,220 transactions completed, 2,217 with OKAY. Before the recall PORT_FAILED came at 5,777 cycles and the run did not complete.
   * - ``top_tag_losses`` (regression)
     - Losing more than 16 answers on one tag takes at least nine 65,536-cycle slices, about 720,000 mesh cycles and 17 hours in the simulator here. Its first stage passed, and the run was not completed. ``top_tag_losses_short`` (regression) runs the same test with 4,096-cycle slices (``LNC_SLICE_W``). A run at 8,192-cycle slices reached its pass line at cycle 84,191 (17 answers lost on tag 0, 64 reads open at once), and the registered run at 4,096 cycles was not run. ``ni_lost_answers`` loses 17 answers on one tag at the NI alone and passes.
   * - ``top_uc1_fuses_8x8`` (regression)
     - From the Verilator build at seed 1, with links 14-15, 32-40, 39-47, 42-43, 50-51 and 52-60 fused, at about 0.119 flits/node/cycle: the faulty-phase mean latency is 184.2 mesh cycles (worst 2,294) against 26.7 fault-free, a ratio of 6.91 against at most 2. All 2,560 transactions of each phase completed once with OKAY, and the 8 requests to the two cut-off tiles ended with DECERR, the worst after 140 cycles against 3,840. The cause is the circuit throughput at the switch routers next to the fused links (above). ``top_uc1_fuses_hotspot_8x8`` fails likewise (below).
   * - ``top_uc1_fuses_hotspot_8x8`` (regression)
     - From a Verilator build that predates the present probe unit, router and NIs, at seed 1 and about 0.119 flits/node/cycle: 27.3 cycles fault-free and 174.4 with the six fused links (worst 138 and 2,372), a ratio of 6.38 against at most 2. All 5,120 transactions completed once with OKAY, and all 8 requests to unreachable tiles got DECERR, the slowest after 106 cycles NI to NI against 3,840. ``top_uc1_kill_8x8`` was stopped in its drain wait at cycle 8,000 with no error, which is no result.
   * - ``top_uc1_group_cut_8x8`` (regression)
     - At seed 1, with tiles 21, 22, 29, 30, 37 and 38 cut off and six more links dead, all 36 requests across the cut ended with DECERR within the bound (worst 2,007 mesh cycles NI to NI against 3,840), but transactions between connected tiles ended with SLVERR by the initiator's timeout from cycle 4,766 (for example a write from tile 1 to tile 61 and a read from tile 56 to tile 44), with a mean packet latency of 413 cycles and a worst of 4,849. The circuits around the group and the other dead links do not carry the load, as in ``top_uc1_fuses_8x8``, so a reachable destination is still answered SLVERR under use case 1 load on 8 x 8.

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
   * - At 64-bit flits, W runs at one beat every 4 mesh cycles with VC_DEPTH 4 and at half a beat per tile cycle with more slots
     - Every W beat takes a strobe flit and a data flit, and four slots do not cover the local port's credit loop (*NI packet formats*, Limits).
   * - At 256-bit flits, single-beat writes enter the network at one every two cycles
     - Every write carries a header flit before its data.
   * - A notice circuit whose first hop dies after COMPLETE, before the notice leaves, is dropped
     - It is counted as ``class1_dropped``, and the initiator's timeout answers.
   * - A flit waiting in a link's transmit queue when the link detects its own death is lost
     - The link takes granted flits into its 4-entry queue while it replays or its replay buffer is full, and clears the queue when its dead flag rises. Those flits never left on the link, but their VC freed them when the link took them, so a head among them is lost and its transaction ends by the initiator's timeout. This was found by reading ``lnc_link_tx``, and no test shows it.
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
   * - A request launched before every reach set is complete depends on the search for its DECERR
     - Reach sets are complete T_REACH after the last death (at most 424 cycles on 8 x 8 at HEARTBEAT_TIMEOUT 64, *Reach sets* in *Interface*). A request launched earlier searches and can be refused as busy, and its DECERR is bounded by T_REACH + 6 PROBE_TTL + 4 BACKOFF_LIMIT (1,448 cycles on 8 x 8 at the defaults) only through its next launch.
   * - CNT_DECERR and CNT_SLVERR are exact only while the tile clock is below twice the mesh clock
     - In the memory build each error count crosses to the mesh domain as a Gray-coded count of completions, and the mesh side takes at most two completions of one crossing between two mesh edges. A larger step is dropped, because a reset of the tile side alone also moves the count. Three completions of one kind in one mesh cycle need a tile clock above twice the mesh clock, so the rated clocks (400 and about 533 MHz) never lose a count this way.
   * - Fault records go ahead of probe messages on a link
     - A burst of deaths, or a reset with many fuses, delays the circuit messages of a link by one cycle for every record it carries.
   * - A kept head delays its packet's credits by two cycles
     - A head read toward a link, and the flit read behind it, return their credits once the link has taken them, two cycles late, and while the port is read every cycle the rest of the packet's credits stay two cycles late. A single-VC stream whose credit loop needs the whole VC depth slows down (``mesh_throughput`` gives 0.375 flits/node/cycle). After a kept single-flit packet, the next head of the same VC waits one cycle if it goes to another port, so that a recall does not send it twice.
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
   * - A stream channel whose credits cannot come back holds ``s_axis`` for up to 17 NI_TIMEOUT + 2 B_DRAIN + 64 cycles
     - That is 89,374 mesh cycles on 4 x 4 at the reset registers. A sync left unanswered for 16 NI_TIMEOUT + 2 B_DRAIN marks the channel as after a DECERR, and the sixteen sync periods let a shorter loss of credits be repaired (``axis_lost_credit`` drops every credit for 2,000 cycles). A credit loss longer than that also marks a reachable channel, which then drops its messages until a probe is answered.
   * - With STREAM_CREDITS of 8 or more, the first segment of a message can wait for a free message slot
     - A slot is given again only once its old message has no segment out. No test runs at that setting, and the throughput cost is not measured.
   * - NI_TIMEOUT must be alike on every tile of the stream build
     - A receiver ends a quiet message after its own NI_TIMEOUT plus the receive timeout, which covers the sender's sync interval only when both tiles have the same NI_TIMEOUT.
   * - More than four initiator threads interleaving exclusive sequences at one target can keep failing
     - They take each other's pairing entries, so progress is not guaranteed under sustained contention.
   * - A packet that stays 2^32 mesh cycles in one buffer escapes the lifetime check
     - The stamp counts slices modulo 65,536 (*Packet lifetime* in *Architecture*). Routers check it at every read from an input VC, the target continuously at ejection and every 64 cycles in its slot table, so only a stay of hang length in one buffer escapes. Discards for an expired stamp are counted only at the initiator (CNT_TIMEOUT, CNT_SLVERR, and CNT_LATE for an answer that arrives). Heads built by hand in the router, mesh, circuit and allocator testbenches carry stamp 0, which routers poison after 262,144 cycles; no registered run of those testbenches is that long.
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
     - A take is cancelled after 1,023 cycles. At a mesh port this happens when the tested entry stays occupied that long, or when the recalled VC is full, unread and its sender holds no credit while no other VC frees one. At the local port it also happens on a port without traffic. The one-sweep bound does not hold for such a slot.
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
   * - ``lnc_probe.sv`` and ``lnc_probe_decide.sv`` are longer than about 600 lines of logic
     - ``lnc_probe.sv`` has 623 lines of logic, mostly the declarations and wiring of the switch contexts, and ``lnc_probe_decide.sv`` 667, most of them one decision block. The search and backtrack tail is the next part to split from it. The AXI NI's mesh side, the register file and the stream sender and receiver are below 600 lines.
   * - A local port with every slot faulty fails only through a corrected error whose take runs out of time
     - Its VCs lend only when they carry traffic, and a take of a slot with a corrected error that times out with no spare left fails the port. A mesh port recalls from its idle VCs, recovery VCs included, and retires slots until every VC has one (``bist_min_exhaust``).
   * - The slot test's read right after its write checks the sideband write register
     - The sideband is written one cycle after its flit, from a register. The re-read after BIST_RETENTION checks the sideband flops.
   * - A waiting switch context gets a freed recovery VC ahead of younger packets only through its claim
     - A launch refused only by the router's own circuits waits and relaunches when an output VC is freed or after 64 cycles, and its claim lapses after C cycles. There is no other bound on the wait.
   * - A probe arrival's bound B_ARRIVAL excludes three waits
     - B_ARRIVAL (62 cycles at the defaults, *Order of steps* in *Probe unit*) does not count cycles spent waiting for the ABORT of a killed circuit, cycles in which the VC still holds flits after the drain, or cycles on a dead input link. Any other request of the probe unit now waits up to S_O cycles (1,151 at the defaults, *Order of steps* in *Probe unit*), because probe arrivals go first, and the per-hop times behind the claim timeout assume far less, as they did before.
   * - A read that finds the release idle gives its first R beat one tile cycle later
     - The next tag is chosen a cycle ahead. Bursts with different IDs still follow each other with no idle cycle, and two bursts with the same ARID have two idle tile cycles between them (one before), because the tag table makes the next read of an ID ready only after the previous one is released. NI to NI stays at 9 mesh cycles (``top_ni_latency``).
   * - The narrow tiles are not linted in CI
     - ``make lint`` runs the AXI NI at 64-bit and 512-bit flits and both tiles at 512-bit flits, three VCs of each kind and 16 slots. ``lnc_tile_axi_small`` and ``lnc_tile_axis_small`` (64-bit flits, one VC of each kind, 4 slots) are left out (``LINT_EXTREME_PENDING`` in ``rtl/lint/tops.mk``): Verilator warns that the probe unit indexes 4-entry vectors with 4-bit VC numbers (``lnc_probe_switch``, ``lnc_probe_track``, ``lnc_probe``), and elab finds slot pool reads that can pass the end of flop RAMs of 10 and 18 words in ``lnc_ram_1r1w``. The simulations at those parameters pass.
   * - Stream sequence numbers are 8 bits and generations 4 bits
     - A segment held longer than the drain bound could be taken as new after 256 later segments, and a stale sync can reach a receiver again after 16 TDEST changes within one drain bound.
   * - The per-channel stream events travel in reserved STREAM_STATUS bits inside the tile
     - ``lnc_tile_core`` takes bits 4:2 off before the registers see the status, and ``lnc_regs`` takes off the drop pulse in bit 5, so the ports of ``lnc_tile_core`` stayed those that both tiles share.
   * - After a mesh reset a target issues nothing until its slave has answered every request issued before the reset
     - The slave must answer every request (*Interface*). A slave that never answers blocks its target for good, as a request that carries a new fence count already does.
   * - Stream notices rely on routers copying the stamp bits of the failed head
     - The channel generation of a DECERR notice travels in the stamp bits, which every notice takes from its head. No checker asserts the copy. The cut-link tests and ``top_axis_stale_notice_2x2`` pass.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Issue
     - Reason
   * - Verilator 5.052 keeps one copy of a ``$past`` operand for all generate blocks of a module
     - When a ``$past`` or ``|=>`` operand in a generate block names only signals declared in that block, Verilator 5.052 keeps a single copy of it, taken from the first block, and every other block checks with those values. This stopped ``fmgr_causes`` and ``fmgr_flood`` at ``a_received`` of ``lnc_fmgr_chk`` in the Verilator build, while the simulator passed them: at ``fmgr_flood`` seed 1, time 335 (cycle 33), the assertion of router 0's east link checked the record that had arrived on its north link. ``a_received`` now registers the received record in its own block, and both tests pass in both builds at seeds 1 to 5. A reading of the other checkers found no other assertion of this form, but no check keeps a new one out.
   * - The flop build of ``lnc_ram_1r1w`` and ``lnc_ibuf_vc`` read past their end at sizes that are not a power of two
     - ``make elab`` now fails on any read that can pass the end of an array, and no lint top has one. The flop build of the RAM wrapper reads past its end when the slot count is not a power of two (FLIT_W 64 in the 2 x 2 tests), and ``lnc_ibuf_vc`` reads past its ring arrays at VC depths that are not a power of two, which the specification allows but no test uses.
   * - The full regression has not been run as a whole
     - Its 8 x 8 memory-build runs (``top_uc1_fuses_8x8``, ``top_uc1_fuses_hotspot_8x8``, ``top_uc1_kill_8x8``), ``top_bist_acceptance``, ``top_bist_coupling_1024``, ``top_uc3_crc_long``, ``circuit_drain_8x8`` seed 3 and the extra seeds were not completed. The regression runs that were made are named in *Verification*.
   * - The per-link credit checker stops once either end of its link is dead
     - After a death only the ``lnc_ibuf_chk`` assertions guard the credits of that link.
   * - ``top_reroute_at`` reaches a head refused before its grant
     - It counts the death from the fault map, which shows it a cycle after the link's own flag, so its head is refused before the VC grant. ``top_reroute_won`` (regression) has the plan of ``top_reroute_after`` and reaches the head that wins its VC and gives it back, and ``top_reroute_won_late`` the head whose link dies a cycle after the grant. The head whose flits have left is detected and printed, but no plan reaches it.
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
   * - The credit queue's merging of depth changes is checked only by the link testbench's model and the credit proof
     - ``lnc_link_chk`` does not see the queue's state. The credit proof follows the pool's rule and sends no SHRINK on a VC whose RECALL is open, so a SHRINK queued behind a RECALL of its own VC is checked only by ``link_credit_recall``.
   * - Most synthesis figures predate credit recall
     - The recall adds a RECALL and YIELD path to every output unit, link credit queue and mesh pool and widens the link word to 318 bits. ``make synth`` of the router, the NI and the stream build tile was not rerun, ``lnc_ibuf_credit`` has no coverage figure, and ``bist_cost`` was not rerun on 8 x 8, so the 0.00% cost figure is from before the change. ``make pnr``, which synthesizes the memory build tile at 64-bit flits, was rerun after it.
   * - Propagation bounds of fault state are checked on modelled links only
     - The three-router fault manager testbench checks them on idle links, and the ``reach_*`` tests check the flood and the reach sets on 4 x 4 and 5 x 3 with random readiness and lost messages on modelled links. No test has probe messages competing for the link's circuit queue, or replays.
   * - The probe unit tests give a full reach set, and the probe model has no reach verdict
     - A partial reach set reaches the probe unit only in the circuit and top-level tests.
   * - The 4 x 4 cut-off tests were timed only on a loaded machine
     - ``top_uc1_group_cut`` (CI) took 575 s and ``top_stale_neighbor`` (regression) 2,250 s at a machine load of 25 to 30. ``top_uc1_group_cut_8x8`` has not been run.
   * - The use case 1 tests print an offered load below the real one
     - The load is divided by the span until the last generator finishes.
   * - The probe model leaves out a link death together with a competing packet
     - The combined run took more than five minutes. The model also leaves out credits in flight, more than one recovery VC per port, the second message class, the reroute cache order, NACK causes other than busy, the link's error window and early replay timeouts.
   * - The crossing FIFO's order check runs only between resets
     - ``a_rd_order`` turns off at a reset of either side and on again when both sides are up with equal pointers, because words written around a reset may be read or dropped.
   * - A flit's wait in the link's skid queue is not bounded by a proof
     - ``a_oldest_progress`` checks only that the oldest unacknowledged word is acknowledged or replayed within 272 cycles.
   * - An insert in the cycle of a rewind has no targeted test
     - Reading the ring insert found that an insert in the same cycle as a rewind, on a VC with no unread flit, moved the read pointer past the held flits. The read pointer now follows the rewind. ``ibuf_circuit`` passes but is not shown to reach the case.
   * - The glitch of the target's busy vector has no simulation test
     - ``ni_exclusive_busy`` passes before and after the busy and unusable vectors were registered, because a zero-delay simulation shows no glitch. Only the structural assertion ``a_sync_in_registered`` failed before.
