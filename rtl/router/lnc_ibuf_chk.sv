// Slot pool assertions

module lnc_ibuf_chk
  import lnc_pkg::*;
  import lnc_ibuf_pkg::*;
#(
    parameter int unsigned NUM_VC = NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = NUM_RVC_DEFAULT,
    parameter int unsigned VC_DEPTH = VC_DEPTH_DEFAULT,
    parameter int unsigned RVC_DEPTH = RVC_DEPTH_DEFAULT,
    parameter bit LOCAL = 1'b0,
    localparam int unsigned NVC = NUM_CLASSES * (NUM_VC + NUM_RVC),
    localparam int unsigned SLOTS = pool_slot_count(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL),
    localparam int unsigned SLOT_AW = slot_addr_w(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL)
) (
    input logic clk,
    input logic rst_n,

    input logic                               in_valid,
    input logic       [VC_W-1:0]              in_vc,
    input logic       [ NVC-1:0]              write_valid,
    input logic                               read_grant,
    input logic       [VC_W-1:0]              read_vc,
    input logic       [ NVC-1:0]              read_valid,
    input logic       [ NVC-1:0]              front_valid,
    input flit_kind_e [ NVC-1:0]              front_kind,
    input port_e      [ NVC-1:0]              front_port,
    input logic       [ NVC-1:0][        1:0] front_prio,
    input logic       [ NVC-1:0]              front_switch,
    input logic       [ NVC-1:0][SLOT_AW-1:0] front_slot,

    input logic [ NVC-1:0][DEPTH_MAX-1:0]              entry_on,
    input logic [ NVC-1:0][DEPTH_MAX-1:0]              entry_free,
    input logic [ NVC-1:0][DEPTH_MAX-1:0][SLOT_AW-1:0] entry_slot,
    input logic [ NVC-1:0][  INDEX_W-1:0]              read_index,
    input logic [ NVC-1:0][  INDEX_W-1:0]              write_index,
    input logic [ NVC-1:0]                             pointer_empty,
    input logic [ NVC-1:0][  DEPTH_W-1:0]              count,
    input logic [ NVC-1:0]                             vc_room,
    input logic [ NVC-1:0]                             vc_credit,
    input logic [ NVC-1:0]                             read_free_request,
    input logic [ NVC-1:0]                             free_pending,
    input logic [ NVC-1:0]                             free_grant,
    input logic [ NVC-1:0]                             hold,
    input logic [ NVC-1:0]                             release_held,
    input logic [ NVC-1:0]                             rewind,
    input logic [ NVC-1:0]                             held_none,
    input logic                                        peek_grant,
    input logic [VC_W-1:0]                             peek_vc,
    input logic [ NVC-1:0][  DEPTH_W-1:0]              ring_size,
    input logic [ NVC-1:0][  DEPTH_W-1:0]              depth,
    input logic [ NVC-1:0]                             flag_error,

    input ring_op_e               ring_op,
    input logic     [   VC_W-1:0] ring_vc,
    input logic     [INDEX_W-1:0] ring_index,
    input logic     [INDEX_W-1:0] ring_op_index,
    input logic     [SLOT_AW-1:0] ring_slot,
    input logic                   ring_applied,

    input slot_state_e [  SLOTS-1:0]              slot_state_table,
    input logic        [  SLOTS-1:0][   VC_W-1:0] owner_vc_table,
    input logic        [  SLOTS-1:0][INDEX_W-1:0] owner_index_table,
    input logic                                   table_swap,
    input logic                                   table_lend,
    input logic        [   VC_W-1:0]              table_vc,
    input logic        [INDEX_W-1:0]              table_index,
    input logic        [SLOT_AW-1:0]              table_slot,
    input logic        [SLOT_AW-1:0]              table_old_slot,

    input credit_msg_t               credit_msg,
    input logic                      yield_valid,
    input logic        [   VC_W-1:0] yield_vc,
    input logic        [  SLOTS-1:0] written,
    input logic                      port_failed,
    input logic                      ram_write_en,
    input logic        [SLOT_AW-1:0] ram_write_slot,
    input logic                      ram_read_en,
    input logic        [SLOT_AW-1:0] ram_read_slot,

    input logic               take_valid,
    input logic [SLOT_AW-1:0] take_slot,
    input logic               take_done,
    input logic               return_valid,
    input logic [SLOT_AW-1:0] return_slot,
    input logic               return_done,
    input logic               retire_valid,
    input logic [SLOT_AW-1:0] retire_slot,
    input logic               retire_done,
    input logic               access_valid,
    input logic               access_write,
    input logic [SLOT_AW-1:0] access_slot,
    input logic               access_ready
);

  typedef logic [NVC-1:0][DEPTH_W-1:0] depths_t;

  function automatic depths_t nominal_depths();
    depths_t depths;
    for (int unsigned v = 0; v < NVC; v++) begin
      depths[v] = DEPTH_W'(vc_entries(VC_W'(v), NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL));
    end
    return depths;
  endfunction

  localparam depths_t NOMINAL = nominal_depths();

  // Count failures for the testbench summary
  int unsigned failures;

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

  initial failures = 0;

  // Model the upstream credit counter and advertised depth
  // The sender's credits include a recalled credit on its way back, which
  // leaves the count together with the advertised depth when the pool takes
  // its YIELD.
  logic [NVC-1:0][DEPTH_W:0] sender_q;
  logic [NVC-1:0][DEPTH_W:0] advertised_q;
  logic [NVC-1:0] yield_here;
  logic recall_open_q;
  logic [VC_W-1:0] recall_vc_q;

  always_comb begin
    for (int unsigned v = 0; v < NVC; v++) begin
      yield_here[v] = yield_valid && (yield_vc == VC_W'(v));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned v = 0; v < NVC; v++) begin
        sender_q[v] <= (DEPTH_W + 1)'(NOMINAL[v]);
        advertised_q[v] <= (DEPTH_W + 1)'(NOMINAL[v]);
      end
    end else begin
      for (int unsigned v = 0; v < NVC; v++) begin
        logic here;
        here = credit_msg.vc == VC_W'(v);
        sender_q[v] <= sender_q[v] - (DEPTH_W + 1)'(write_valid[v]) - (DEPTH_W + 1)'(yield_here[v])
            + (DEPTH_W + 1)'(here && (credit_msg.op inside {CREDIT_RETURN, CREDIT_GROW}));
        advertised_q[v] <= advertised_q[v] - (DEPTH_W + 1)'(yield_here[v])
            + (DEPTH_W + 1)'(here && (credit_msg.op == CREDIT_GROW))
            - (DEPTH_W + 1)'(here && (credit_msg.op == CREDIT_SHRINK));
      end
    end
  end

  // Track the open recall
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recall_open_q <= 1'b0;
      recall_vc_q   <= '0;
    end else if (credit_msg.op == CREDIT_RECALL) begin
      recall_open_q <= 1'b1;
      recall_vc_q   <= credit_msg.vc;
    end else if (yield_valid) begin
      recall_open_q <= 1'b0;
    end
  end

  a_recall_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_msg.op == CREDIT_RECALL |-> !recall_open_q && advertised_q[credit_msg.vc] >= 2)
  else begin
    failures++;
    $error("RECALL on VC %0d with a recall open or fewer than two entries", credit_msg.vc);
  end

  a_yield_recalled :
  assert property (@(posedge clk) disable iff (!rst_n)
      yield_valid |-> recall_open_q && yield_vc == recall_vc_q)
  else begin
    failures++;
    $error("YIELD of VC %0d taken without its recall", yield_vc);
  end

  a_no_shrink_while_recalled :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_msg.op == CREDIT_SHRINK && recall_open_q |-> credit_msg.vc != recall_vc_q)
  else begin
    failures++;
    $error("SHRINK on VC %0d while its recall is open", credit_msg.vc);
  end

  a_pool_sends_no_yield :
  assert property (@(posedge clk) disable iff (!rst_n) credit_msg.op != CREDIT_YIELD)
  else begin
    failures++;
    $error("the pool sent a YIELD");
  end

  // Check every VC
  for (genvar v = 0; v < NVC; v++) begin : g_vc
    logic message_here;
    logic freed_in_flight;
    assign message_here = (credit_msg.vc == VC_W'(v));
    assign freed_in_flight = message_here &&
        ((credit_msg.op == CREDIT_RETURN) || (credit_msg.op == CREDIT_SHRINK));

    a_credit_invariant :
    assert property (@(posedge clk) disable iff (!rst_n)
        sender_q[v] + (DEPTH_W + 1)'(count[v]) + (DEPTH_W + 1)'(freed_in_flight) == advertised_q[v])
    else begin
      failures++;
      $error("credit invariant broken on VC %0d", v);
    end

    a_depth_matches :
    assert property (@(posedge clk) disable iff (!rst_n) advertised_q[v] == (DEPTH_W + 1)'(depth[v]))
    else begin
      failures++;
      $error("advertised depth of VC %0d differs from its messages", v);
    end

    a_write_with_credit :
    assert property (@(posedge clk) disable iff (!rst_n) write_valid[v] |-> sender_q[v] != '0)
    else begin
      failures++;
      $error("write to VC %0d without a credit", v);
    end

    a_depth_in_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        depth[v] <= ring_size[v] && ring_size[v] <= NOMINAL[v] && count[v] <= ring_size[v])
    else begin
      failures++;
      $error("depth, ring and count out of order on VC %0d", v);
    end

    a_free_has_flit :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_grant[v] |-> free_pending[v] || read_free_request[v])
    else begin
      failures++;
      $error("free granted to VC %0d, which has no flit to free", v);
    end

    a_room :
    assert property (@(posedge clk) disable iff (!rst_n) vc_room[v] == (count[v] < ring_size[v]))
    else begin
      failures++;
      $error("vc_room of VC %0d disagrees with its count", v);
    end

    a_credit_flag :
    assert property (@(posedge clk) disable iff (!rst_n) vc_credit[v] == (sender_q[v] != '0))
    else begin
      failures++;
      $error("vc_credit of VC %0d disagrees with the sender's credits", v);
    end

    a_release_without_hold :
    assert property (@(posedge clk) disable iff (!rst_n) release_held[v] |-> !hold[v])
    else begin
      failures++;
      $error("release of VC %0d while hold stays set", v);
    end

    a_flags_agree :
    assert property (@(posedge clk) disable iff (!rst_n) !flag_error[v])
    else begin
      failures++;
      $error("full or empty flag mismatch on VC %0d", v);
    end

    a_read_valid_front :
    assert property (@(posedge clk) disable iff (!rst_n) read_valid[v] |-> front_valid[v])
    else begin
      failures++;
      $error("read grant on VC %0d without a front flit", v);
    end

    a_front_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        front_valid[v] |-> front_slot[v] == entry_slot[v][read_index[v]])
    else begin
      failures++;
      $error("front slot of VC %0d is not the read entry's slot", v);
    end

    // Route state may change only when a head is at the front
    // A front hidden behind a held tail still loads the next head.
    a_route_at_head :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && (front_port[v] != $past(
        front_port[v]
    ) || front_switch[v] != $past(
        front_switch[v]
    )) |-> (front_valid[v] || !held_none[v]) && front_kind[v][0])
    else begin
      failures++;
      $error("route state of VC %0d changed without a head at the front", v);
    end

    if (NOMINAL[v] > 0) begin : g_ring
      a_depth_positive :
      assert property (@(posedge clk) disable iff (!rst_n) depth[v] != '0)
      else begin
        failures++;
        $error("VC %0d lost its last slot", v);
      end

      // Keep the table a one-to-one map onto healthy slots
      for (genvar i = 0; i < NOMINAL[v]; i++) begin : g_entry
        a_entry_maps_used_slot :
        assert property (@(posedge clk) disable iff (!rst_n)
            entry_on[v][i] |-> slot_state[entry_slot[v][i]] == SLOT_USED
              && owner_vc[entry_slot[v][i]] == VC_W'(v)
              && owner_index[entry_slot[v][i]] == INDEX_W'(i))
        else begin
          failures++;
          $error("entry %0d of VC %0d maps to a slot it does not own", i, v);
        end
      end
    end else begin : g_no_ring
      a_no_write :
      assert property (@(posedge clk) disable iff (!rst_n) !write_valid[v])
      else begin
        failures++;
        $error("write to VC %0d, which has no slots", v);
      end
    end
  end

  // Check every slot
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_used_slot_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_state[s] == SLOT_USED |-> entry_on[owner_vc[s]][owner_index[s]]
          && entry_slot[owner_vc[s]][owner_index[s]] == SLOT_AW'(s))
    else begin
      failures++;
      $error("used slot %0d is not mapped by its owner entry", s);
    end
  end

  // Free at most one slot per cycle, one message per free
  a_one_free :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(free_grant))
  else begin
    failures++;
    $error("two slots freed in one cycle");
  end

  a_peek_is_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      peek_grant |-> read_grant && read_vc == peek_vc)
  else begin
    failures++;
    $error("peek grant without the read of its VC");
  end

  // Keep the datapath on used slots
  // A write that meets the swap of its entry, or an insert into its VC, goes to
  // the new slot
  a_write_used_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> slot_state[ram_write_slot] == SLOT_USED
        || (ring_op == RING_SWAP && in_vc == ring_vc && ram_write_slot == ring_slot
          && write_index[ring_vc] == ring_op_index)
        || (ring_op == RING_INSERT && in_vc == ring_vc && ram_write_slot == ring_slot))
  else begin
    failures++;
    $error("datapath write to slot %0d, which is not in service", ram_write_slot);
  end

  a_read_used_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_grant |-> slot_state[ram_read_slot] == SLOT_USED)
  else begin
    failures++;
    $error("datapath read of slot %0d, which is not in service", ram_read_slot);
  end

  a_write_not_on_changed_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && ring_applied && (ring_op == RING_SWAP || ring_op == RING_REMOVE)
        |-> ram_write_slot != entry_slot[ring_vc][ring_op_index])
  else begin
    failures++;
    $error("write lands on slot %0d while it is taken out", ram_write_slot);
  end

  // Change only entries that hold no flit
  a_ring_remove_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_op == RING_REMOVE |-> entry_free[ring_vc][ring_op_index] && ring_size[ring_vc] > 1)
  else begin
    failures++;
    $error("ring remove of an entry in use");
  end

  // The write entry holds no flit unless the ring is full
  a_ring_swap_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_op == RING_SWAP |-> entry_free[ring_vc][ring_op_index]
        || (entry_on[ring_vc][ring_op_index] && write_index[ring_vc] == ring_op_index
          && count[ring_vc] != ring_size[ring_vc]))
  else begin
    failures++;
    $error("ring swap of an entry in use");
  end

  a_ring_insert_missing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_op == RING_INSERT |-> !entry_on[ring_vc][ring_index]
        && (int'(ring_index) < int'(NOMINAL[ring_vc])))
  else begin
    failures++;
    $error("ring insert of an entry already in service");
  end

  a_ring_skip_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_op == RING_SKIP |-> pointer_empty[ring_vc] && write_index[ring_vc] == ring_index)
  else begin
    failures++;
    $error("ring skip on a VC that is not parked on the entry");
  end

  // Keep unwritten slots away from control
  // Sideband flops and RAM words are not reset, so a slot that was never
  // written holds unknown values. Only written slots may reach the front or
  // the read port, and every output that steers another unit stays known.
  logic [SLOTS-1:0] written_model_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_model_q <= '0;
    end else if (ram_write_en) begin
      written_model_q[ram_write_slot] <= 1'b1;
    end
  end

  a_written_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> written == $past(
      written_model_q
  ))
  else begin
    failures++;
    $error("written flags of the slots differ from the writes");
  end

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_grant |-> written_model_q[ram_read_slot])
  else begin
    failures++;
    $error("datapath read of slot %0d, which was never written", ram_read_slot);
  end

  for (genvar v = 0; v < NVC; v++) begin : g_front_written
    a_front_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        front_valid[v] |-> written_model_q[front_slot[v]])
    else begin
      failures++;
      $error("front of VC %0d is slot %0d, which was never written", v, front_slot[v]);
    end
  end

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {front_valid, front_kind, front_port, front_prio, front_switch, front_slot, vc_room, held_none}
  ) && !$isunknown(
      {credit_msg, depth, count, ring_size, flag_error, port_failed, slot_state, written}
  ))
  else begin
    failures++;
    $error("control output of the pool unknown");
  end

  // Check inputs
  a_in_vc_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_vc < VC_W'(NVC))
  else begin
    failures++;
    $error("write to VC %0d out of range", in_vc);
  end

  a_read_vc_range :
  assert property (@(posedge clk) disable iff (!rst_n) read_grant |-> read_vc < VC_W'(NVC))
  else begin
    failures++;
    $error("read grant of VC %0d out of range", read_vc);
  end

  a_ring_vc_range :
  assert property (@(posedge clk) disable iff (!rst_n) ring_vc < VC_W'(NVC))
  else begin
    failures++;
    $error("ring request of VC %0d out of range", ring_vc);
  end

  a_access_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) access_valid |-> int'(access_slot) < SLOTS)
  else begin
    failures++;
    $error("raw access of slot %0d outside the pool", access_slot);
  end

  a_take_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid && !take_done |=> (take_valid && $stable(
      take_slot
  )) || take_done)
  else begin
    failures++;
    $error("take request dropped before done");
  end

  a_return_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_valid && !return_done |=> (return_valid && $stable(
      return_slot
  )) || return_done)
  else begin
    failures++;
    $error("return request dropped before done");
  end

  a_retire_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid && !retire_done |=> (retire_valid && $stable(
      retire_slot
  )) || retire_done)
  else begin
    failures++;
    $error("retire request dropped before done");
  end

  // Track open service requests
  // A held request counts as new in its first cycle and in the cycle after its
  // done pulse, because the pool then takes it as another command.
  logic take_open_q;
  logic return_open_q;
  logic retire_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_open_q   <= 1'b0;
      return_open_q <= 1'b0;
      retire_open_q <= 1'b0;
    end else begin
      take_open_q   <= take_valid && !take_done;
      return_open_q <= return_valid && !return_done;
      retire_open_q <= retire_valid && !retire_done;
    end
  end

  // Name a slot in the state its command needs
  a_take_slot_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid && !take_open_q |-> int'(take_slot) < SLOTS
        && slot_state[take_slot] != SLOT_RETIRED)
  else begin
    failures++;
    $error("take of slot %0d, which is retired or outside the pool", take_slot);
  end

  a_return_slot_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_valid && !return_open_q |-> int'(return_slot) < SLOTS
        && slot_state[return_slot] == SLOT_OUT)
  else begin
    failures++;
    $error("return of slot %0d, which is not out of service", return_slot);
  end

  a_retire_slot_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid && !retire_open_q |-> int'(retire_slot) < SLOTS
        && (slot_state[retire_slot] == SLOT_OUT || slot_state[retire_slot] == SLOT_SPARE))
  else begin
    failures++;
    $error("retire of slot %0d, which is neither out of service nor spare", retire_slot);
  end

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_valid && !access_ready |=> access_valid && $stable(
      access_write
  ) && $stable(
      access_slot
  ))
  else begin
    failures++;
    $error("raw access dropped before ready");
  end

  a_access_out_of_service :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_valid && access_ready |-> slot_state[access_slot] != SLOT_USED)
  else begin
    failures++;
    $error("raw access to slot %0d, which is in service", access_slot);
  end

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {take_done, return_done, retire_done}
  ))
  else begin
    failures++;
    $error("two service commands done at once");
  end

endmodule
