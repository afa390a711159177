// Redirection table proof harness

module lnc_ibuf_pool_formal
  import lnc_pkg::*;
  import lnc_ibuf_pkg::*;
#(
    parameter int unsigned NUM_VC = 1,
    parameter int unsigned NUM_RVC = 1,
    parameter int unsigned VC_DEPTH = 4,
    parameter int unsigned RVC_DEPTH = 4,
    parameter bit LOCAL = 1'b1,
    parameter bit CHECK_SPARES = 1'b1,
    localparam int unsigned NVC = NUM_CLASSES * (NUM_VC + NUM_RVC),
    localparam int unsigned SLOTS = pool_slot_count(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL),
    localparam int unsigned SLOT_AW = slot_addr_w(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_valid,
    input logic       [   VC_W-1:0] in_vc,
    input flit_kind_e               in_kind,
    input port_e                    in_port,
    input logic                     read_now,
    input logic       [   VC_W-1:0] read_vc,
    input side_t                    front_side,
    input logic                     take_valid,
    input logic       [SLOT_AW-1:0] take_slot,
    input logic                     take_cancel,
    input logic                     yield_now,
    input logic                     return_valid,
    input logic       [SLOT_AW-1:0] return_slot,
    input logic                     retire_valid,
    input logic       [SLOT_AW-1:0] retire_slot,
    input logic                     fail_port
);

  logic started;

  // VC state
  logic [NVC-1:0] write_valid;
  logic [NVC-1:0] read_valid;
  logic [NVC-1:0] read_free_request;
  logic [NVC-1:0] free_pending;
  logic [NVC-1:0] free_grant;
  logic [NVC-1:0] front_valid;
  ring_op_e [NVC-1:0] vc_ring_request;
  ring_op_e [NVC-1:0] vc_ring_op;
  logic [NVC-1:0][INDEX_W-1:0] vc_ring_op_index;
  logic [NVC-1:0][SLOT_AW-1:0] vc_ring_op_slot;
  logic [NVC-1:0] vc_ring_applied;
  logic [NVC-1:0][DEPTH_MAX-1:0] entry_on;
  logic [NVC-1:0][DEPTH_MAX-1:0][SLOT_AW-1:0] entry_slot;
  logic [NVC-1:0][DEPTH_W-1:0] count;
  logic [NVC-1:0][DEPTH_W-1:0] ring_size;
  logic [NVC-1:0][DEPTH_W-1:0] depth;

  // Pool state
  ring_op_e ring_request;
  logic [VC_W-1:0] ring_vc;
  logic [INDEX_W-1:0] ring_index;
  logic [SLOT_AW-1:0] ring_slot;
  logic [SLOT_AW-1:0] ring_op_slot;
  logic ring_applied;
  credit_msg_t credit_msg;
  credit_msg_t answer_msg;
  logic yield_sent;
  logic take_done;
  logic return_done;
  logic retire_done;
  slot_state_e [SLOTS-1:0] slot_state_table;
  logic [SLOTS-1:0][VC_W-1:0] owner_vc_table;
  logic [SLOTS-1:0][INDEX_W-1:0] owner_index_table;
  logic table_swap;
  logic table_lend;
  logic [VC_W-1:0] table_vc;
  logic [INDEX_W-1:0] table_index;
  logic [SLOT_AW-1:0] table_slot;
  logic [SLOT_AW-1:0] table_old_slot;

  // Start from reset
  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Model the sender's credits
  logic [NVC-1:0][DEPTH_W:0] sender_q;

  function automatic logic [DEPTH_W-1:0] nominal(int unsigned v);
    return DEPTH_W'(vc_entries(VC_W'(v), NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL));
  endfunction

  // Answer an open recall from a credit the sender still holds after its write
  assign yield_sent = yield_now && u_pool.u_credit.recall_open_q && !u_pool.u_credit.recall_unsent_q
      && !u_pool.u_credit.yield_q
      && (sender_q[u_pool.u_credit.recall_vc_q] > (DEPTH_W + 1)'(write_valid[u_pool.u_credit.recall_vc_q]));
  assign answer_msg = yield_sent ? '{op: CREDIT_YIELD, vc: u_pool.u_credit.recall_vc_q} : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned v = 0; v < NVC; v++) begin
        sender_q[v] <= (DEPTH_W + 1)'(nominal(v));
      end
    end else begin
      for (int unsigned v = 0; v < NVC; v++) begin
        sender_q[v] <= sender_q[v] - (DEPTH_W + 1)'(write_valid[v]) + (DEPTH_W + 1)'(
            (credit_msg.vc == VC_W'(v))
            && ((credit_msg.op == CREDIT_RETURN) || (credit_msg.op == CREDIT_GROW)))
            - (DEPTH_W + 1)'(yield_sent && (answer_msg.vc == VC_W'(v)));
      end
    end
  end

  // Write only with a credit, read only a front flit
  always_comb begin
    for (int unsigned v = 0; v < NVC; v++) begin
      write_valid[v] = in_valid && (in_vc == VC_W'(v));
      read_valid[v]  = read_now && (read_vc == VC_W'(v));
    end
    if (rst_n) begin
      if (in_valid) assume ((in_vc < VC_W'(NVC)) && (sender_q[in_vc] != '0));
      if (read_now) assume ((read_vc < VC_W'(NVC)) && front_valid[read_vc]);
    end
  end

  // Hold each command until its done pulse
  logic take_q;
  logic take_cancel_q;
  logic return_q;
  logic retire_q;
  logic [SLOT_AW-1:0] take_slot_q;
  logic [SLOT_AW-1:0] return_slot_q;
  logic [SLOT_AW-1:0] retire_slot_q;
  logic done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q <= 1'b0;
      take_cancel_q <= 1'b0;
      return_q <= 1'b0;
      retire_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      take_q <= take_valid && !take_done;
      take_cancel_q <= take_cancel && !take_done;
      return_q <= return_valid && !return_done;
      retire_q <= retire_valid && !retire_done;
      done_q <= take_done || return_done || retire_done;
    end
    take_slot_q   <= take_slot;
    return_slot_q <= return_slot;
    retire_slot_q <= retire_slot;
  end

  always_comb begin
    if (rst_n) begin
      assume ((32'(take_valid) + 32'(return_valid) + 32'(retire_valid)) <= 1);
      assume (!take_cancel || take_valid);
      if (take_q) assume (take_valid && (take_slot == take_slot_q));
      if (take_cancel_q) assume (take_cancel);
      if (return_q) assume (return_valid && (return_slot == return_slot_q));
      if (retire_q) assume (retire_valid && (retire_slot == retire_slot_q));
      if (done_q) assume (!take_valid && !return_valid && !retire_valid);
      assume (take_slot < SLOT_AW'(SLOTS));
      assume (return_slot < SLOT_AW'(SLOTS));
      assume (retire_slot < SLOT_AW'(SLOTS));
    end
  end

  for (genvar v = 0; v < NVC; v++) begin : g_vc
    localparam int unsigned ENTRIES = vc_entries(
        VC_W'(v), NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL
    );
    localparam int unsigned FIRST_SLOT = vc_first_slot(
        v, NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL
    );

    assign vc_ring_request[v] = (ring_vc == VC_W'(v)) ? ring_request : RING_NONE;

    if (ENTRIES > 0) begin : g_ring
      lnc_ibuf_vc #(
          .ENTRIES   (ENTRIES),
          .SLOT_AW   (SLOT_AW),
          .FIRST_SLOT(FIRST_SLOT)
      ) u_vc (
          .clk              (clk),
          .rst_n            (rst_n),
          .write_valid      (write_valid[v]),
          .write_kind       (in_kind),
          .write_port       (in_port),
          .write_switch     (1'b0),
          .write_qos        (1'b0),
          .write_age        ('0),
          .write_slot       (),
          .read_valid       (read_valid[v]),
          .hold             (1'b0),
          .release_held     (1'b0),
          .rewind           (1'b0),
          .held_none        (),
          .room             (),
          .read_free_request(read_free_request[v]),
          .free_pending     (free_pending[v]),
          .free_grant       (free_grant[v]),
          .front_valid      (front_valid[v]),
          .front_kind       (),
          .front_port       (),
          .front_prio       (),
          .front_switch     (),
          .front_slot       (),
          .ring_front_slot  (),
          .ring_front_side  (front_side),
          .ring_request     (vc_ring_request[v]),
          .ring_index       (ring_index),
          .ring_slot        (ring_slot),
          .ring_op          (vc_ring_op[v]),
          .ring_op_index    (vc_ring_op_index[v]),
          .ring_op_slot     (vc_ring_op_slot[v]),
          .ring_applied     (vc_ring_applied[v]),
          .entry_on         (entry_on[v]),
          .entry_free       (),
          .entry_slot       (entry_slot[v]),
          .read_index       (),
          .write_index      (),
          .pointer_empty    (),
          .pointer_full     (),
          .count            (count[v]),
          .ring_size        (ring_size[v]),
          .flag_error       ()
      );
    end else begin : g_no_ring
      assign read_free_request[v] = 1'b0;
      assign free_pending[v] = 1'b0;
      assign front_valid[v] = 1'b0;
      assign vc_ring_op[v] = RING_NONE;
      assign vc_ring_op_index[v] = '0;
      assign vc_ring_op_slot[v] = '0;
      assign vc_ring_applied[v] = 1'b1;
      assign entry_on[v] = '0;
      assign entry_slot[v] = '0;
      assign count[v] = '0;
      assign ring_size[v] = '0;
    end
  end

  lnc_ibuf_pool #(
      .NUM_VC   (NUM_VC),
      .NUM_RVC  (NUM_RVC),
      .VC_DEPTH (VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH),
      .LOCAL    (LOCAL),
      .RECALL   (!LOCAL)
  ) u_pool (
      .clk              (clk),
      .rst_n            (rst_n),
      .entry_on         (entry_on),
      .ring_size        (ring_size),
      .ring_request     (ring_request),
      .ring_vc          (ring_vc),
      .ring_index       (ring_index),
      .ring_slot        (ring_slot),
      .ring_op_slot     (ring_op_slot),
      .ring_applied     (ring_applied),
      .read_free_request(read_free_request),
      .free_pending     (free_pending),
      .free_grant       (free_grant),
      .credit_msg       (credit_msg),
      .depth            (depth),
      .answer_msg       (answer_msg),
      .yield_valid      (),
      .yield_vc         (),
      .take_valid       (take_valid),
      .take_slot        (take_slot),
      .take_done        (take_done),
      .take_cancel      (take_cancel),
      .take_skipped     (),
      .return_valid     (return_valid),
      .return_slot      (return_slot),
      .return_done      (return_done),
      .retire_valid     (retire_valid),
      .retire_slot      (retire_slot),
      .retire_done      (retire_done),
      .spares_free      (),
      .retired          (),
      .slots_exhausted  (),
      .fail_port        (fail_port),
      .slot_state       (slot_state_table),
      .owner_vc         (owner_vc_table),
      .owner_index      (owner_index_table),
      .table_swap       (table_swap),
      .table_lend       (table_lend),
      .table_vc         (table_vc),
      .table_index      (table_index),
      .table_slot       (table_slot),
      .table_old_slot   (table_old_slot)
  );

  assign ring_op_slot = vc_ring_op_slot[ring_vc];
  assign ring_applied = vc_ring_applied[ring_vc];

  // Apply the table update that the pool makes one cycle after a ring change
  slot_state_e [SLOTS-1:0] slot_state;
  logic [SLOTS-1:0][VC_W-1:0] owner_vc;
  logic [SLOTS-1:0][INDEX_W-1:0] owner_index;

  always_comb begin
    slot_state  = slot_state_table;
    owner_vc    = owner_vc_table;
    owner_index = owner_index_table;
    if (table_swap) begin
      slot_state[table_slot] = SLOT_USED;
      owner_vc[table_slot] = table_vc;
      owner_index[table_slot] = table_index;
      slot_state[table_old_slot] = SLOT_OUT;
    end
    if (table_lend) begin
      slot_state[table_slot] = SLOT_SPARE;
    end
  end

  // One-to-one map onto healthy slots
  // Every entry in service maps to a used slot that names it, and every used
  // slot is mapped by the entry it names, so no two entries share a slot and
  // no entry reaches a spare, out or retired slot.
  always_comb begin
    if (started && rst_n) begin
      for (int unsigned v = 0; v < NVC; v++) begin
        for (int unsigned i = 0; i < DEPTH_MAX; i++) begin
          if (entry_on[v][i]) begin
            assert ((entry_slot[v][i] < SLOT_AW'(SLOTS))
                && (slot_state[entry_slot[v][i]] == SLOT_USED)
                && (owner_vc[entry_slot[v][i]] == VC_W'(v))
                && (owner_index[entry_slot[v][i]] == INDEX_W'(i)));
          end
        end
      end
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (slot_state[s] == SLOT_USED) begin
          assert ((owner_vc[s] < VC_W'(NVC)) && entry_on[owner_vc[s]][owner_index[s]]
              && (entry_slot[owner_vc[s]][owner_index[s]] == SLOT_AW'(s)));
        end
      end
    end
  end

  // Inductive strengthening
  // Each sequencer step keeps its target slots in the states that its next
  // table update expects.
  localparam logic [10:0] SEQ_DECIDE = 11'b000_0000_0010;
  localparam logic [10:0] SEQ_SWAP = 11'b000_0000_0100;
  localparam logic [10:0] SEQ_SHRINK = 11'b000_0000_1000;
  localparam logic [10:0] SEQ_REMOVE = 11'b000_0010_0000;
  localparam logic [10:0] SEQ_INSERT = 11'b000_0100_0000;
  localparam logic [10:0] SEQ_SWAPPED = 11'b010_0000_0000;
  localparam logic [10:0] SEQ_LENT = 11'b100_0000_0000;

  logic [10:0] seq;
  logic [VC_W-1:0] target_vc;
  logic [INDEX_W-1:0] target_index;
  logic [SLOT_AW-1:0] target_slot;
  logic [SLOT_AW-1:0] command_slot;

  assign seq = u_pool.seq_q;

  // Count slots by state and entries by ring
  logic [DEPTH_W+1:0] used_count;
  logic [DEPTH_W+1:0] entries_on;
  logic [DEPTH_W-1:0] spare_count;
  logic [DEPTH_W-1:0] spare_now;
  logic [DEPTH_W-1:0] out_count;
  logic [DEPTH_W-1:0] retired_count;
  logic [DEPTH_W-1:0] short_count;

  always_comb begin
    used_count = '0;
    spare_count = '0;
    spare_now = '0;
    out_count = '0;
    retired_count = '0;
    entries_on = '0;
    short_count = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      used_count += (DEPTH_W + 2)'(slot_state[s] == SLOT_USED);
      spare_count += DEPTH_W'(slot_state_table[s] == SLOT_SPARE);
      spare_now += DEPTH_W'(slot_state[s] == SLOT_SPARE);
      out_count += DEPTH_W'(slot_state[s] == SLOT_OUT);
      retired_count += DEPTH_W'(slot_state[s] == SLOT_RETIRED);
    end
    for (int unsigned v = 0; v < NVC; v++) begin
      entries_on += (DEPTH_W + 2)'(ring_size[v]);
      short_count += nominal(v) - ring_size[v];
    end
  end
  assign target_vc = u_pool.target_vc_q;
  assign target_index = u_pool.target_index_q;
  assign target_slot = u_pool.target_slot_q;
  assign command_slot = u_pool.command_slot_q;

  // Reach a swap and a loan
  always_comb begin
    if (started && rst_n) begin
      c_swapped : cover (seq == SEQ_SWAPPED);
      c_lent : cover (seq == SEQ_LENT);
      c_recall_lent : cover (u_pool.recall_lent);
      c_recall_given_back : cover (u_pool.u_credit.yield_q && !u_pool.recall_lent);
    end
  end

  always_comb begin
    if (started && rst_n) begin
      h_seq_one_hot : assert ((seq != '0) && ((seq & (seq - 1'b1)) == '0));
      h_spares_apart :
      assert (!(&u_pool.spare_valid_q) || (u_pool.spare_slot_q[0] != u_pool.spare_slot_q[1]));
      for (int unsigned k = 0; k < SPARE_SLOTS; k++) begin
        if (u_pool.spare_valid_q[k]) begin
          assert ((u_pool.spare_slot_q[k] < SLOT_AW'(SLOTS))
              && (slot_state_table[u_pool.spare_slot_q[k]] == SLOT_SPARE));
        end
      end
      if ((seq == SEQ_SWAP) || (seq == SEQ_SWAPPED)) begin
        h_swap_target :
        assert ((target_slot < SLOT_AW'(SLOTS)) && (command_slot < SLOT_AW'(SLOTS))
            && (slot_state_table[target_slot] == SLOT_SPARE)
            && (slot_state_table[command_slot] == SLOT_USED)
            && (owner_vc_table[command_slot] == target_vc)
            && (owner_index_table[command_slot] == target_index));
      end
      if (seq == SEQ_SWAP) begin
        h_swap_pending :
        assert (entry_on[target_vc][target_index]
            && (entry_slot[target_vc][target_index] == command_slot));
      end
      if (seq == SEQ_SWAPPED) begin
        h_swap_done :
        assert (entry_on[target_vc][target_index]
            && (entry_slot[target_vc][target_index] == target_slot));
      end
      h_command_slot : assert (command_slot < SLOT_AW'(SLOTS));
      if ((seq == SEQ_SHRINK) || (seq == SEQ_REMOVE) || (seq == SEQ_LENT)) begin
        h_lending : assert ((u_pool.command_q == COMMAND_TAKE) && (u_pool.spare_valid_q == '0));
      end
      for (int unsigned v = 0; v < NVC; v++) begin
        assert (ring_size[v] == DEPTH_W'($countones(entry_on[v])));
      end
      if ((seq == SEQ_DECIDE) && u_pool.grow_q.valid) begin
        h_grow :
        assert ((u_pool.grow_q.vc < VC_W'(NVC))
            && !entry_on[u_pool.grow_q.vc][u_pool.grow_index_q]
            && (u_pool.grow_index_q < INDEX_W'(nominal(
            u_pool.grow_q.vc
        ))));
      end
      if (seq == SEQ_INSERT) begin
        h_insert :
        assert ((target_slot < SLOT_AW'(SLOTS)) && (target_vc < VC_W'(NVC))
            && (slot_state_table[target_slot] == SLOT_OUT) && !entry_on[target_vc][target_index]
            && (target_index < INDEX_W'(nominal(
            target_vc
        ))));
      end
      if (seq == SEQ_REMOVE) begin
        h_remove : assert ((target_vc < VC_W'(NVC)) && (nominal(target_vc) != '0));
      end
      h_recall_vc :
      assert (!u_pool.u_credit.recall_busy || ((u_pool.u_credit.recall_vc_q < VC_W'(NVC))
          && (nominal(
          u_pool.u_credit.recall_vc_q
      ) != '0)));
      h_recall_pick :
      assert (LOCAL || !u_pool.recall_found_q || ((u_pool.recall_pick_q < VC_W'(NVC)) && (nominal(
          u_pool.recall_pick_q
      ) != '0)));
      if (seq == SEQ_LENT) begin
        h_lent :
        assert ((target_slot < SLOT_AW'(SLOTS))
            && (slot_state_table[target_slot] == SLOT_USED)
            && !entry_on[owner_vc_table[target_slot]][owner_index_table[target_slot]]);
      end
    end
  end

  // Spare list
  // The census of slot states makes the proof several times slower at the
  // mesh port, so it runs at the local port size only.
  if (CHECK_SPARES) begin : g_spares
    always_comb begin
      if (started && rst_n) begin
        a_spare_room :
        assert (!((seq == SEQ_DECIDE) && (u_pool.command_q == COMMAND_RETURN)
              && (slot_state_table[command_slot] == SLOT_OUT) && !u_pool.grow_q.valid
              && (&u_pool.spare_valid_q)));
        h_census : assert (used_count == entries_on);
        h_spare_list : assert (spare_count == DEPTH_W'($countones(u_pool.spare_valid_q)));
        h_free_slots :
        assert ((spare_now + out_count + retired_count) == DEPTH_W'(SPARE_SLOTS) + short_count);
        h_grow_exact : assert ((seq != SEQ_DECIDE) || (u_pool.grow_q.valid == (short_count != '0)));
      end
    end
  end

endmodule
