// Slot pool service and credits

module lnc_ibuf_pool
  import lnc_pkg::*;
  import lnc_ibuf_pkg::*;
#(
    parameter int unsigned NUM_VC = NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = NUM_RVC_DEFAULT,
    parameter int unsigned VC_DEPTH = VC_DEPTH_DEFAULT,
    parameter int unsigned RVC_DEPTH = RVC_DEPTH_DEFAULT,
    parameter bit LOCAL = 1'b0,
    parameter bit RECALL = 1'b1,
    localparam int unsigned NVC = NUM_CLASSES * (NUM_VC + NUM_RVC),
    localparam int unsigned SLOTS = pool_slot_count(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL),
    localparam int unsigned SLOT_AW = slot_addr_w(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL)
) (
    input logic clk,
    input logic rst_n,

    input logic [NVC-1:0][DEPTH_MAX-1:0] entry_on,
    input logic [NVC-1:0][  DEPTH_W-1:0] ring_size,

    output ring_op_e               ring_request,
    output logic     [   VC_W-1:0] ring_vc,
    output logic     [INDEX_W-1:0] ring_index,
    output logic     [SLOT_AW-1:0] ring_slot,
    input  logic     [SLOT_AW-1:0] ring_op_slot,
    input  logic                   ring_applied,

    input  logic        [ NVC-1:0]              read_free_request,
    input  logic        [ NVC-1:0]              free_pending,
    output logic        [ NVC-1:0]              free_grant,
    output credit_msg_t                         credit_msg,
    output logic        [ NVC-1:0][DEPTH_W-1:0] depth,
    input  credit_msg_t                         answer_msg,
    output logic                                yield_valid,
    output logic        [VC_W-1:0]              yield_vc,

    input  logic               take_valid,
    input  logic [SLOT_AW-1:0] take_slot,
    output logic               take_done,
    input  logic               take_cancel,
    output logic               take_skipped,
    input  logic               return_valid,
    input  logic [SLOT_AW-1:0] return_slot,
    output logic               return_done,
    input  logic               retire_valid,
    input  logic [SLOT_AW-1:0] retire_slot,
    output logic               retire_done,
    output logic [  SLOT_AW:0] spares_free,
    output logic [  SLOT_AW:0] retired,
    output logic               slots_exhausted,
    input  logic               fail_port,

    output slot_state_e [  SLOTS-1:0]              slot_state,
    output logic        [  SLOTS-1:0][   VC_W-1:0] owner_vc,
    output logic        [  SLOTS-1:0][INDEX_W-1:0] owner_index,
    output logic                                   table_swap,
    output logic                                   table_lend,
    output logic        [   VC_W-1:0]              table_vc,
    output logic        [INDEX_W-1:0]              table_index,
    output logic        [SLOT_AW-1:0]              table_slot,
    output logic        [SLOT_AW-1:0]              table_old_slot
);

  localparam int unsigned ENTRIES_TOTAL = pool_entries(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL);
  localparam int unsigned TREE_LEAVES = 1 << $clog2(NVC);
  localparam int unsigned RING_VCS = count_ring_vcs();
  localparam int unsigned SLOT_SPAN = 1 << SLOT_AW;

  // Encode the sequencer one-hot, so that the ring request to every VC is one
  // state bit and a VC number compare.
  typedef enum logic [10:0] {
    SEQ_IDLE    = 11'b000_0000_0001,
    SEQ_DECIDE  = 11'b000_0000_0010,
    SEQ_SWAP    = 11'b000_0000_0100,
    SEQ_SHRINK  = 11'b000_0000_1000,
    SEQ_CANCEL  = 11'b000_0001_0000,
    SEQ_REMOVE  = 11'b000_0010_0000,
    SEQ_INSERT  = 11'b000_0100_0000,
    SEQ_GROW    = 11'b000_1000_0000,
    SEQ_DONE    = 11'b001_0000_0000,
    SEQ_SWAPPED = 11'b010_0000_0000,
    SEQ_LENT    = 11'b100_0000_0000
  } seq_state_e;

  typedef struct packed {
    logic               valid;
    logic [VC_W-1:0]    vc;
    logic [DEPTH_W-1:0] depth;
  } candidate_t;

  typedef logic [NVC-1:0][DEPTH_W-1:0] depths_t;
  typedef logic [NVC-1:0][VC_W-1:0] owners_t;

  // Reset owner of every slot
  function automatic logic [SLOTS-1:0][VC_W-1:0] reset_owner_vc();
    logic [SLOTS-1:0][VC_W-1:0] owners;
    int unsigned first;
    int unsigned entries;
    owners = '0;
    for (int unsigned vc = 0; vc < NVC; vc++) begin
      first   = vc_first_slot(vc, NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL);
      entries = vc_entries(VC_W'(vc), NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL);
      for (int unsigned i = 0; i < entries; i++) begin
        owners[first+i] = VC_W'(vc);
      end
    end
    return owners;
  endfunction

  function automatic logic [SLOTS-1:0][INDEX_W-1:0] reset_owner_index();
    logic [SLOTS-1:0][INDEX_W-1:0] indices;
    int unsigned first;
    int unsigned entries;
    indices = '0;
    for (int unsigned v = 0; v < NVC; v++) begin
      first   = vc_first_slot(v, NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL);
      entries = vc_entries(VC_W'(v), NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL);
      for (int unsigned i = 0; i < entries; i++) begin
        indices[first+i] = INDEX_W'(i);
      end
    end
    return indices;
  endfunction

  function automatic depths_t nominal_depths();
    depths_t depths;
    for (int unsigned v = 0; v < NVC; v++) begin
      depths[v] = DEPTH_W'(vc_entries(VC_W'(v), NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL));
    end
    return depths;
  endfunction

  // VCs that own entries, each needing one healthy slot
  function automatic int unsigned count_ring_vcs();
    int unsigned vcs;
    vcs = 0;
    for (int unsigned v = 0; v < NVC; v++) begin
      if (vc_entries(VC_W'(v), NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL) > 0) vcs++;
    end
    return vcs;
  endfunction

  localparam logic [SLOTS-1:0][VC_W-1:0] OWNER_VC_RESET = reset_owner_vc();
  localparam logic [SLOTS-1:0][INDEX_W-1:0] OWNER_INDEX_RESET = reset_owner_index();
  localparam depths_t NOMINAL = nominal_depths();

  // Pick the better of two candidates; the lower VC wins a tie
  function automatic candidate_t pick_shallower(candidate_t low, candidate_t high);
    if (!high.valid) return low;
    if (!low.valid) return high;
    return (high.depth < low.depth) ? high : low;
  endfunction

  function automatic candidate_t pick_deeper(candidate_t low, candidate_t high);
    if (!high.valid) return low;
    if (!low.valid) return high;
    return (high.depth > low.depth) ? high : low;
  endfunction

  // Reduce candidates as a tree
  function automatic candidate_t reduce_tree(candidate_t [TREE_LEAVES-1:0] leaves, bit deeper);
    candidate_t [TREE_LEAVES-1:0] level;
    level = leaves;
    for (int unsigned width = TREE_LEAVES / 2; width >= 1; width /= 2) begin
      for (int unsigned k = 0; k < width; k++) begin
        level[k] = deeper ? pick_deeper(level[2*k], level[2*k+1]) :
            pick_shallower(level[2*k], level[2*k+1]);
      end
    end
    return level[0];
  endfunction

  // Slot table
  slot_state_e [SLOTS-1:0] state_q;
  logic [SLOTS-1:0][VC_W-1:0] owner_vc_q;
  logic [SLOTS-1:0][INDEX_W-1:0] owner_index_q;
  slot_state_e [SLOT_SPAN-1:0] state_padded;
  logic [SLOT_SPAN-1:0][VC_W-1:0] owner_vc_padded;
  logic [SLOT_SPAN-1:0][INDEX_W-1:0] owner_index_padded;

  // Spare list
  logic [SPARE_SLOTS-1:0] spare_valid_q;
  logic [SPARE_SLOTS-1:0][SLOT_AW-1:0] spare_slot_q;
  logic spare_any;
  logic [SLOT_AW-1:0] spare_lowest;

  // Sequencer
  seq_state_e seq_q;
  command_e command_q;
  logic [SLOT_AW-1:0] command_slot_q;
  logic [VC_W-1:0] target_vc_q;
  logic [INDEX_W-1:0] target_index_q;
  logic [SLOT_AW-1:0] target_slot_q;
  logic skipped_q;
  logic exhausted_q;
  logic [SLOT_AW:0] retired_q;

  // Credits and depths
  depths_t depth_q;
  logic [NVC-1:0] shrink_pending_q;
  logic grow_pending_q;
  logic [VC_W-1:0] grow_vc_q;
  credit_msg_t credit_q;
  logic shrink_sent;

  // Recall
  logic recall_start;
  logic recall_withdraw;
  logic recall_wanted;
  logic recall_busy;
  logic [NVC-1:0] recall_hot;
  logic recall_lent;
  logic [VC_W-1:0] recall_vc;
  candidate_t [TREE_LEAVES-1:0] recall_leaves;
  // The depth of the pick only ranks it
  /* verilator lint_off UNUSEDSIGNAL */
  candidate_t recall_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  logic recall_found_q;
  logic [VC_W-1:0] recall_pick_q;

  // Decision inputs
  slot_state_e command_state;
  logic [VC_W-1:0] command_vc;
  logic [INDEX_W-1:0] command_index;
  logic [NVC-1:0] lender;
  logic [VC_SET_W-1:0][DEPTH_MAX-1:0] missing;
  candidate_t [TREE_LEAVES-1:0] grow_leaves;
  candidate_t grow_q;
  logic [INDEX_W-1:0] grow_index_q;
  candidate_t grow;
  logic [INDEX_W-1:0] grow_index;

  // Find the lowest free spare
  always_comb begin
    spare_any = |spare_valid_q;
    if (spare_valid_q[0] && spare_valid_q[1]) begin
      spare_lowest = (spare_slot_q[1] < spare_slot_q[0]) ? spare_slot_q[1] : spare_slot_q[0];
    end else begin
      spare_lowest = spare_valid_q[1] ? spare_slot_q[1] : spare_slot_q[0];
    end
    spares_free = (SLOT_AW + 1)'(spare_valid_q[0]) + (SLOT_AW + 1)'(spare_valid_q[1]);
  end

  // Pad the slot table to every slot number
  // A number past the last slot reads as retired, so a command on it changes
  // nothing.
  always_comb begin
    for (int unsigned s = 0; s < SLOT_SPAN; s++) begin
      state_padded[s] = SLOT_RETIRED;
    end
    owner_vc_padded = '0;
    owner_index_padded = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      state_padded[s] = state_q[s];
      owner_vc_padded[s] = owner_vc_q[s];
      owner_index_padded[s] = owner_index_q[s];
    end
  end

  // Look up the command slot
  assign command_state = state_padded[command_slot_q];
  assign command_vc = owner_vc_padded[command_slot_q];
  assign command_index = owner_index_padded[command_slot_q];

  // Find the VCs that can lend a slot and a VC to grow
  always_comb begin
    for (int unsigned v = 0; v < TREE_LEAVES; v++) begin
      grow_leaves[v] = '0;
      if (v < NVC) begin
        grow_leaves[v].valid = (ring_size[v] < NOMINAL[v]);
        grow_leaves[v].vc = VC_W'(v);
        grow_leaves[v].depth = ring_size[v];
      end
    end
    grow = reduce_tree(grow_leaves, 1'b0);
    for (int unsigned v = 0; v < NVC; v++) begin
      lender[v] = depth_q[v] >= DEPTH_W'(2);
    end
  end

  // Find the deepest VC that can lend, to recall a credit from it
  always_comb begin
    for (int unsigned v = 0; v < TREE_LEAVES; v++) begin
      recall_leaves[v] = '0;
      if (v < NVC) begin
        recall_leaves[v].valid = lender[v];
        recall_leaves[v].vc = VC_W'(v);
        recall_leaves[v].depth = depth_q[v];
      end
    end
    recall_pick = reduce_tree(recall_leaves, 1'b1);
  end

  // Mark the missing entries of every VC
  // The mask is padded with zeros to every VC number, so no select passes its end.
  always_comb begin
    missing = '0;
    for (int unsigned v = 0; v < NVC; v++) begin
      for (int i = 0; i < DEPTH_MAX; i++) begin
        missing[v][i] = !entry_on[v][i] && (i < int'(NOMINAL[v]));
      end
    end
  end

  // Pick the lowest missing entry of the VC to grow
  always_comb begin
    grow_index = '0;
    for (int i = DEPTH_MAX - 1; i >= 0; i--) begin
      if (missing[grow.vc][i]) begin
        grow_index = INDEX_W'(i);
      end
    end
  end

  // Register the candidates
  // Only the sequencer's own steps change depths and rings, and it decides at
  // least one cycle after its last step, so a candidate one cycle old is exact.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grow_q <= '0;
      grow_index_q <= '0;
      recall_found_q <= 1'b0;
      recall_pick_q <= '0;
    end else begin
      grow_q <= grow;
      grow_index_q <= grow_index;
      recall_found_q <= recall_pick.valid;
      recall_pick_q <= recall_pick.vc;
    end
  end

  // Request the ring change of the current step
  // The VC applies it in a cycle its entry allows and reports when it did.
  always_comb begin
    ring_request = RING_NONE;
    ring_vc = target_vc_q;
    ring_index = target_index_q;
    ring_slot = target_slot_q;
    if ((seq_q & SEQ_SWAP) != '0) begin
      ring_request = RING_SWAP;
    end else if ((seq_q & SEQ_REMOVE) != '0) begin
      ring_request = RING_REMOVE;
    end else if ((seq_q & SEQ_INSERT) != '0) begin
      ring_request = RING_INSERT;
    end
  end

  // Run service commands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_q <= SEQ_IDLE;
      command_q <= COMMAND_TAKE;
      command_slot_q <= '0;
      target_vc_q <= '0;
      target_index_q <= '0;
      target_slot_q <= '0;
      skipped_q <= 1'b0;
      exhausted_q <= 1'b0;
      retired_q <= '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        state_q[s] <= (s < ENTRIES_TOTAL) ? SLOT_USED : SLOT_SPARE;
      end
      owner_vc_q <= OWNER_VC_RESET;
      owner_index_q <= OWNER_INDEX_RESET;
      spare_valid_q <= '1;
      for (int unsigned k = 0; k < SPARE_SLOTS; k++) begin
        spare_slot_q[k] <= SLOT_AW'(ENTRIES_TOTAL + k);
      end
      shrink_pending_q <= '0;
      grow_pending_q <= 1'b0;
      grow_vc_q <= '0;
    end else begin
      case (seq_q)
        SEQ_IDLE: begin
          skipped_q <= 1'b0;
          if (retire_valid) begin
            command_q <= COMMAND_RETIRE;
            command_slot_q <= retire_slot;
            seq_q <= SEQ_DECIDE;
          end else if (return_valid) begin
            command_q <= COMMAND_RETURN;
            command_slot_q <= return_slot;
            seq_q <= SEQ_DECIDE;
          end else if (take_valid) begin
            command_q <= COMMAND_TAKE;
            command_slot_q <= take_slot;
            seq_q <= SEQ_DECIDE;
          end
        end

        SEQ_DECIDE: begin
          seq_q <= SEQ_DONE;
          case (command_q)
            COMMAND_TAKE: begin
              if (command_state == SLOT_SPARE) begin
                state_q[command_slot_q] <= SLOT_OUT;
                for (int unsigned k = 0; k < SPARE_SLOTS; k++) begin
                  if (spare_valid_q[k] && (spare_slot_q[k] == command_slot_q)) begin
                    spare_valid_q[k] <= 1'b0;
                  end
                end
              end else if (command_state == SLOT_USED) begin
                target_vc_q <= command_vc;
                target_index_q <= command_index;
                if (spare_any) begin
                  target_slot_q <= spare_lowest;
                  seq_q <= SEQ_SWAP;
                end else if (|lender) begin
                  if (recall_start) begin
                    shrink_pending_q <= lender & ~(NVC'(1) << recall_pick_q);
                  end else begin
                    shrink_pending_q <= lender & ~recall_hot;
                  end
                  seq_q <= SEQ_SHRINK;
                end else begin
                  skipped_q <= 1'b1;
                end
              end
            end
            COMMAND_RETURN: begin
              if (command_state == SLOT_OUT) begin
                if (grow_q.valid) begin
                  target_vc_q <= grow_q.vc;
                  target_index_q <= grow_index_q;
                  target_slot_q <= command_slot_q;
                  seq_q <= SEQ_INSERT;
                end else begin
                  state_q[command_slot_q] <= SLOT_SPARE;
                  if (!spare_valid_q[0]) begin
                    spare_valid_q[0] <= 1'b1;
                    spare_slot_q[0]  <= command_slot_q;
                  end else begin
                    spare_valid_q[1] <= 1'b1;
                    spare_slot_q[1]  <= command_slot_q;
                  end
                end
              end
            end
            COMMAND_RETIRE: begin
              if ((command_state == SLOT_OUT) || (command_state == SLOT_SPARE)) begin
                state_q[command_slot_q] <= SLOT_RETIRED;
                retired_q <= retired_q + 1'b1;
                if (int'(SLOTS) - int'(retired_q) - 1 < int'(RING_VCS)) begin
                  exhausted_q <= 1'b1;
                end
                for (int unsigned k = 0; k < SPARE_SLOTS; k++) begin
                  if (spare_valid_q[k] && (spare_slot_q[k] == command_slot_q)) begin
                    spare_valid_q[k] <= 1'b0;
                  end
                end
              end
            end
            default: ;
          endcase
        end

        // Wait for the SHRINK in the message register
        // The first VC that frees a slot lends it.
        SEQ_SHRINK: begin
          if (shrink_sent) begin
            target_vc_q <= credit_q.vc;
            seq_q <= SEQ_REMOVE;
          end else if (recall_lent) begin
            target_vc_q <= recall_vc;
            shrink_pending_q <= '0;
            seq_q <= SEQ_REMOVE;
          end else if (take_cancel) begin
            skipped_q <= 1'b1;
            shrink_pending_q <= '0;
            seq_q <= SEQ_CANCEL;
          end
        end

        // Give the credit back if the SHRINK left in the cycle of the cancel
        SEQ_CANCEL: begin
          if (shrink_sent) begin
            grow_pending_q <= 1'b1;
            grow_vc_q <= credit_q.vc;
            seq_q <= SEQ_GROW;
          end else begin
            seq_q <= SEQ_DONE;
          end
        end

        // Make the lent slot a spare and decide the take again
        SEQ_REMOVE: begin
          if (ring_applied) begin
            target_slot_q <= ring_op_slot;
            seq_q <= SEQ_LENT;
          end else if (take_cancel) begin
            skipped_q <= 1'b1;
            grow_pending_q <= 1'b1;
            grow_vc_q <= target_vc_q;
            seq_q <= SEQ_GROW;
          end
        end

        SEQ_LENT: begin
          state_q[target_slot_q] <= SLOT_SPARE;
          spare_valid_q[0] <= 1'b1;
          spare_slot_q[0] <= target_slot_q;
          seq_q <= SEQ_DECIDE;
        end

        SEQ_SWAP: begin
          if (ring_applied) begin
            seq_q <= SEQ_SWAPPED;
          end else if (take_cancel) begin
            skipped_q <= 1'b1;
            seq_q <= SEQ_DONE;
          end
        end

        // Update the slot table the cycle after the ring change
        // The late write valid then reaches one state flop instead of the
        // table. No command reads the table in between.
        SEQ_SWAPPED: begin
          state_q[target_slot_q] <= SLOT_USED;
          owner_vc_q[target_slot_q] <= target_vc_q;
          owner_index_q[target_slot_q] <= target_index_q;
          state_q[command_slot_q] <= SLOT_OUT;
          for (int unsigned k = 0; k < SPARE_SLOTS; k++) begin
            if (spare_valid_q[k] && (spare_slot_q[k] == target_slot_q)) begin
              spare_valid_q[k] <= 1'b0;
            end
          end
          seq_q <= SEQ_DONE;
        end

        SEQ_INSERT: begin
          state_q[target_slot_q] <= SLOT_USED;
          owner_vc_q[target_slot_q] <= target_vc_q;
          owner_index_q[target_slot_q] <= target_index_q;
          grow_pending_q <= 1'b1;
          grow_vc_q <= target_vc_q;
          seq_q <= SEQ_GROW;
        end

        SEQ_GROW: begin
          if (!grow_pending_q) begin
            seq_q <= SEQ_DONE;
          end
        end

        SEQ_DONE: begin
          seq_q <= SEQ_IDLE;
        end

        default: begin
          seq_q <= SEQ_IDLE;
        end
      endcase

      // Settle credit side effects
      if (shrink_sent) begin
        shrink_pending_q <= '0;
      end
      if (grow_pending_q) begin
        grow_pending_q <= 1'b0;
      end
      if (fail_port) begin
        exhausted_q <= 1'b1;
      end
    end
  end

  // Start a recall with a lending take
  // One recall is open at a time. Its VC lends no SHRINK while it is open, so
  // the two never take a slot from the same VC for one take.
  assign recall_start = RECALL && ((seq_q & SEQ_DECIDE) != '0) && (command_q == COMMAND_TAKE)
      && (command_state == SLOT_USED) && !spare_any && (|lender) && recall_found_q && !recall_busy;
  assign recall_wanted = (seq_q & SEQ_SHRINK) != '0;
  assign recall_withdraw = recall_wanted && take_cancel && !shrink_sent && !recall_lent;

  lnc_ibuf_credit #(
      .NVC    (NVC),
      .NOMINAL(NOMINAL),
      .RECALL (RECALL)
  ) u_credit (
      .clk              (clk),
      .rst_n            (rst_n),
      .read_free_request(read_free_request),
      .free_pending     (free_pending),
      .free_grant       (free_grant),
      .grow_request     (grow_pending_q),
      .grow_vc          (grow_vc_q),
      .shrink_request   (shrink_pending_q),
      .shrink_sent      (shrink_sent),
      .recall_start     (recall_start),
      .recall_start_vc  (recall_pick_q),
      .recall_withdraw  (recall_withdraw),
      .recall_wanted    (recall_wanted),
      .answer_msg       (answer_msg),
      .recall_busy      (recall_busy),
      .recall_hot       (recall_hot),
      .recall_lent      (recall_lent),
      .recall_vc        (recall_vc),
      .yield_valid      (yield_valid),
      .credit_msg       (credit_q),
      .depth            (depth_q)
  );

  assign yield_vc = recall_vc;

  // Drive outputs
  assign credit_msg = credit_q;
  assign depth = depth_q;
  assign take_done = (seq_q == SEQ_DONE) && (command_q == COMMAND_TAKE);
  assign take_skipped = take_done && skipped_q;
  assign return_done = (seq_q == SEQ_DONE) && (command_q == COMMAND_RETURN);
  assign retire_done = (seq_q == SEQ_DONE) && (command_q == COMMAND_RETIRE);
  assign slots_exhausted = exhausted_q;
  assign retired = retired_q;
  assign slot_state = state_q;
  assign owner_vc = owner_vc_q;
  assign owner_index = owner_index_q;

  // Show the table update of the next edge to the checker
  assign table_swap = (seq_q & SEQ_SWAPPED) != '0;
  assign table_lend = (seq_q & SEQ_LENT) != '0;
  assign table_vc = target_vc_q;
  assign table_index = target_index_q;
  assign table_slot = target_slot_q;
  assign table_old_slot = command_slot_q;

endmodule
