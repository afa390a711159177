// Input buffer slot pool

module lnc_ibuf
  import lnc_pkg::*;
  import lnc_ibuf_pkg::*;
#(
    parameter int unsigned FLIT_W = FLIT_W_DEFAULT,
    parameter int unsigned NUM_VC = NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = NUM_RVC_DEFAULT,
    parameter int unsigned VC_DEPTH = VC_DEPTH_DEFAULT,
    parameter int unsigned RVC_DEPTH = RVC_DEPTH_DEFAULT,
    parameter bit LOCAL = 1'b0,
    parameter bit RECALL = !LOCAL
) (
    input logic clk,
    input logic rst_n,

          lnc_flit_if.rx in,
    input port_e         in_route_port,
    input logic          in_route_switch,

    lnc_ivc_if.input_unit      ivc,
    lnc_probe_in_if.input_unit circuit,

    // Reads kept for their link's verdict, none where no allocator drives them
    input logic [NUM_CLASSES*(NUM_VC+NUM_RVC)-1:0] read_keep = '0,
    input logic [NUM_CLASSES*(NUM_VC+NUM_RVC)-1:0] keep_settle = '0,
    input logic [NUM_CLASSES*(NUM_VC+NUM_RVC)-1:0] keep_recall = '0,

    lnc_flit_if.tx             out,
    lnc_credit_if.tx           credit,
    lnc_credit_if.rx           answer,
    lnc_bist_if.pool           bist,

    output logic [NUM_CLASSES*(NUM_VC+NUM_RVC)-1:0] vc_room,
    output logic [NUM_CLASSES*(NUM_VC+NUM_RVC)-1:0] vc_credit,

    output logic event_corrected,
    output logic event_poisoned,
    output logic port_failed
);

  localparam int unsigned NVC = NUM_CLASSES * (NUM_VC + NUM_RVC);
  localparam int unsigned SLOTS = pool_slot_count(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL);
  localparam int unsigned SLOT_AW = slot_addr_w(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL);
  localparam int unsigned CHECK_W = slot_check_w(FLIT_W);
  localparam int unsigned PROTECTED_W = FLIT_W + 1;
  localparam int unsigned WORD_W = slot_word_w(FLIT_W);
  localparam int unsigned SLOT_SPAN = 1 << SLOT_AW;

  typedef struct packed {
    logic [KIND_COPIES-1:0][KIND_W-1:0] kind;
    logic [CHECK_W-1:0] check;
    logic poison;
    logic [FLIT_W-1:0] data;
  } slot_word_t;

  typedef struct packed {
    ring_op_e op;
    logic [INDEX_W-1:0] index;
    logic [SLOT_AW-1:0] slot;
    logic applied;
  } ring_reply_t;

  typedef struct packed {
    logic full;
    logic empty;
    logic [DEPTH_W-1:0] count;
    logic [DEPTH_W-1:0] ring_size;
    logic [DEPTH_W-1:0] advertised;
  } flag_check_t;

  // VC state
  logic [NVC-1:0] write_valid;
  logic [NVC-1:0] read_free_request;
  logic [NVC-1:0] free_pending;
  logic [NVC-1:0] free_grant;
  logic [NVC-1:0][SLOT_AW-1:0] write_slot;
  logic [NVC-1:0] read_valid;
  logic [NVC-1:0][SLOT_AW-1:0] front_slot;
  ring_op_e [NVC-1:0] vc_ring_request;
  ring_op_e [NVC-1:0] vc_ring_op;
  logic [NVC-1:0][INDEX_W-1:0] vc_ring_op_index;
  logic [NVC-1:0][SLOT_AW-1:0] vc_ring_op_slot;
  logic [NVC-1:0][DEPTH_MAX-1:0] entry_on;
  logic [NVC-1:0][DEPTH_MAX-1:0] entry_free;
  logic [NVC-1:0][DEPTH_MAX-1:0][SLOT_AW-1:0] entry_slot;
  logic [NVC-1:0][INDEX_W-1:0] read_index;
  logic [NVC-1:0][INDEX_W-1:0] write_index;
  logic [NVC-1:0] pointer_empty;
  logic [NVC-1:0] pointer_full;
  logic [NVC-1:0][DEPTH_W-1:0] count;
  logic [NVC-1:0][DEPTH_W-1:0] ring_size;
  logic [NVC-1:0][DEPTH_W-1:0] depth;
  logic [NVC-1:0] flag_error;

  // Pool state
  ring_op_e ring_request;
  ring_op_e ring_op;
  logic [VC_W-1:0] ring_vc;
  logic [INDEX_W-1:0] ring_index;
  logic [SLOT_AW-1:0] ring_slot;
  logic [INDEX_W-1:0] ring_op_index;
  logic [SLOT_AW-1:0] ring_op_slot;
  logic [NVC-1:0] vc_ring_applied;
  logic ring_applied;
  slot_state_e [SLOTS-1:0] slot_state;
  logic [SLOTS-1:0][VC_W-1:0] owner_vc;
  logic [SLOTS-1:0][INDEX_W-1:0] owner_index;
  logic table_swap;
  logic table_lend;
  logic [VC_W-1:0] table_vc;
  logic [INDEX_W-1:0] table_index;
  logic [SLOT_AW-1:0] table_slot;
  logic [SLOT_AW-1:0] table_old_slot;
  logic slots_exhausted;
  credit_msg_t credit_msg;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic yield_valid;
  logic [VC_W-1:0] yield_vc;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot sideband
  // The sideband is written one cycle after its flit, from registers, and a
  // read of that slot in the cycle between takes the registered word.
  logic [SIDE_W-1:0] side_q[SLOTS];
  side_t write_side;
  logic side_write_en;
  logic [SIDE_W-1:0] side_write_data;
  logic side_pending_q;
  logic [SLOT_AW-1:0] side_slot_q;
  logic [SIDE_W-1:0] side_data_q;
  logic access_side_pending;
  logic [SIDE_W-1:0] side_rdata_q;
  logic [SLOTS-1:0] written_q;
  logic rdata_written_q;

  // Write path
  head_t in_head;
  logic [CHECK_W-1:0] write_check;
  slot_word_t write_word;
  logic access_write_go;

  // RAM ports
  logic ram_write_en;
  logic [SLOT_AW-1:0] ram_write_slot;
  logic [WORD_W-1:0] ram_write_data;
  logic ram_read_en;
  logic [SLOT_AW-1:0] ram_read_slot;
  logic [WORD_W-1:0] ram_read_data;
  logic access_read_go;

  // Read path
  logic read_q;
  logic [VC_W-1:0] read_vc_q;
  logic [NVC-1:0][SLOT_AW-1:0] front_slot_q;
  logic access_read_q;
  slot_word_t read_word;
  logic [FLIT_W:0] corrected;
  logic single_error;
  logic double_error;
  logic failed_q;

  // Arrays selected by a VC or slot number, padded to the number's full range
  ring_reply_t [VC_SET_W-1:0] ring_reply;
  flag_check_t [VC_SET_W-1:0] flag_check;
  logic [VC_SET_W-1:0][SLOT_AW-1:0] write_slot_padded;
  logic [VC_SET_W-1:0][SLOT_AW-1:0] front_slot_padded;
  logic [VC_SET_W-1:0][SLOT_AW-1:0] front_slot_q_padded;
  logic [SIDE_W-1:0] side_padded[SLOT_SPAN];
  logic [SLOT_SPAN-1:0] written_padded;

  // Decode writes and read grants
  assign in_head = head_t'(in.data[HEAD_W-1:0]);

  always_comb begin
    for (int unsigned v = 0; v < NVC; v++) begin
      write_valid[v] = in.valid && (in.sb.vc == VC_W'(v));
      read_valid[v] = ivc.read_valid && (ivc.read_vc == VC_W'(v)) && !circuit.peek_grant;
      vc_ring_request[v] = (ring_vc == VC_W'(v)) ? ring_request : RING_NONE;
    end
  end

  // Place one ring per VC
  for (genvar v = 0; v < NVC; v++) begin : g_vc
    localparam int unsigned ENTRIES = vc_entries(
        VC_W'(v), NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL
    );
    localparam int unsigned FIRST_SLOT = vc_first_slot(
        v, NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL
    );

    localparam bit NORMAL = !vc_is_recovery(VC_W'(v), NUM_VC, NUM_RVC);

    // Keep reads of normal VCs only
    // Recovery VCs carry circuits, whose switch router keeps its own copies.
    if (!NORMAL) begin : g_no_keep
      logic unused_keep;

      assign unused_keep = read_keep[v] || keep_settle[v] || keep_recall[v];
    end

    if (ENTRIES > 0) begin : g_ring
      logic [SLOT_AW-1:0] ring_front_slot;
      side_t ring_front_side;
      logic keep;
      logic settle;
      logic recall;

      assign keep   = NORMAL && read_keep[v];
      assign settle = NORMAL && keep_settle[v];
      assign recall = NORMAL && keep_recall[v];

      // Vote the sideband of the next front
      assign ring_front_side = (side_pending_q && (side_slot_q == ring_front_slot)) ? side_vote(
          side_data_q
      ) : side_vote(
          side_padded[ring_front_slot]
      );

      lnc_ibuf_vc #(
          .ENTRIES   (ENTRIES),
          .SLOT_AW   (SLOT_AW),
          .FIRST_SLOT(FIRST_SLOT)
      ) u_vc (
          .clk              (clk),
          .rst_n            (rst_n),
          .write_valid      (write_valid[v]),
          .write_kind       (in.sb.kind),
          .write_port       (in_route_port),
          .write_switch     (in_route_switch),
          .write_qos        (in_head.qos),
          .write_age        (in_head.age),
          .write_slot       (write_slot[v]),
          .read_valid       (read_valid[v]),
          .hold             (circuit.hold[v]),
          .release_held     (circuit.release_held[v]),
          .rewind           (circuit.rewind[v]),
          .keep             (keep),
          .settle           (settle),
          .recall           (recall),
          .held_none        (circuit.held_none[v]),
          .room             (vc_room[v]),
          .read_free_request(read_free_request[v]),
          .free_pending     (free_pending[v]),
          .free_grant       (free_grant[v]),
          .front_valid      (ivc.front_valid[v]),
          .front_kind       (ivc.front_kind[v]),
          .front_port       (ivc.front_port[v]),
          .front_prio       (ivc.front_prio[v]),
          .front_switch     (ivc.front_switch[v]),
          .front_slot       (front_slot[v]),
          .ring_front_slot  (ring_front_slot),
          .ring_front_side  (ring_front_side),
          .ring_request     (vc_ring_request[v]),
          .ring_index       (ring_index),
          .ring_slot        (ring_slot),
          .ring_op          (vc_ring_op[v]),
          .ring_op_index    (vc_ring_op_index[v]),
          .ring_op_slot     (vc_ring_op_slot[v]),
          .ring_applied     (vc_ring_applied[v]),
          .entry_on         (entry_on[v]),
          .entry_free       (entry_free[v]),
          .entry_slot       (entry_slot[v]),
          .read_index       (read_index[v]),
          .write_index      (write_index[v]),
          .pointer_empty    (pointer_empty[v]),
          .pointer_full     (pointer_full[v]),
          .count            (count[v]),
          .ring_size        (ring_size[v]),
          .flag_error       (flag_error[v])
      );
    end else begin : g_no_ring
      assign write_slot[v] = '0;
      assign circuit.held_none[v] = 1'b1;
      assign vc_room[v] = 1'b0;
      assign read_free_request[v] = 1'b0;
      assign free_pending[v] = 1'b0;
      logic unused_free_grant;

      // A VC without slots is never granted a free
      assign unused_free_grant = free_grant[v];
      assign vc_ring_op[v] = RING_NONE;
      assign vc_ring_op_index[v] = '0;
      assign vc_ring_op_slot[v] = '0;
      assign vc_ring_applied[v] = 1'b1;
      assign ivc.front_valid[v] = 1'b0;
      assign ivc.front_kind[v] = FLIT_BODY;
      assign ivc.front_port[v] = PORT_LOCAL;
      assign ivc.front_prio[v] = '0;
      assign ivc.front_switch[v] = 1'b0;
      assign front_slot[v] = '0;
      assign entry_on[v] = '0;
      assign entry_free[v] = '0;
      assign entry_slot[v] = '0;
      assign read_index[v] = '0;
      assign write_index[v] = '0;
      assign pointer_empty[v] = 1'b1;
      assign pointer_full[v] = 1'b1;
      assign count[v] = '0;
      assign ring_size[v] = '0;
      assign flag_error[v] = 1'b0;
    end
  end

  // Serve the test engine and return credits
  lnc_ibuf_pool #(
      .NUM_VC   (NUM_VC),
      .NUM_RVC  (NUM_RVC),
      .VC_DEPTH (VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH),
      .LOCAL    (LOCAL),
      .RECALL   (RECALL)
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
      .answer_msg       (answer.msg),
      .yield_valid      (yield_valid),
      .yield_vc         (yield_vc),
      .take_valid       (bist.take_valid),
      .take_slot        (bist.take_slot),
      .take_done        (bist.take_done),
      .take_cancel      (bist.take_cancel),
      .take_skipped     (bist.take_skipped),
      .return_valid     (bist.return_valid),
      .return_slot      (bist.return_slot),
      .return_done      (bist.return_done),
      .retire_valid     (bist.retire_valid),
      .retire_slot      (bist.retire_slot),
      .retire_done      (bist.retire_done),
      .spares_free      (bist.spares_free),
      .retired          (bist.retired),
      .slots_exhausted  (slots_exhausted),
      .fail_port        (bist.fail_port),
      .slot_state       (slot_state),
      .owner_vc         (owner_vc),
      .owner_index      (owner_index),
      .table_swap       (table_swap),
      .table_lend       (table_lend),
      .table_vc         (table_vc),
      .table_index      (table_index),
      .table_slot       (table_slot),
      .table_old_slot   (table_old_slot)
  );

  // Pad the per-VC arrays that a VC number selects
  // Numbers past the last VC read zeros, so no select passes an array's end.
  always_comb begin
    ring_reply = '0;
    flag_check = '0;
    write_slot_padded = '0;
    front_slot_padded = '0;
    front_slot_q_padded = '0;
    for (int unsigned v = 0; v < NVC; v++) begin
      ring_reply[v].op = vc_ring_op[v];
      ring_reply[v].index = vc_ring_op_index[v];
      ring_reply[v].slot = vc_ring_op_slot[v];
      ring_reply[v].applied = vc_ring_applied[v];
      flag_check[v].full = pointer_full[v];
      flag_check[v].empty = pointer_empty[v];
      flag_check[v].count = count[v];
      flag_check[v].ring_size = ring_size[v];
      flag_check[v].advertised = depth[v];
      write_slot_padded[v] = write_slot[v];
      front_slot_padded[v] = front_slot[v];
      front_slot_q_padded[v] = front_slot_q[v];
    end
  end

  // Pad the per-slot arrays that a slot number selects
  always_comb begin
    side_padded = '{default: '0};
    for (int unsigned s = 0; s < SLOTS; s++) begin
      side_padded[s] = side_q[s];
    end
  end

  assign written_padded = SLOT_SPAN'(written_q);

  assign ring_op = ring_reply[ring_vc].op;
  assign ring_op_index = ring_reply[ring_vc].index;
  assign ring_op_slot = ring_reply[ring_vc].slot;
  assign ring_applied = ring_reply[ring_vc].applied;
  assign credit.msg = credit_msg;

  // Mark VCs with a free entry whose credit has left
  // A poisoned tail written after the link died stands in for a flit of the
  // sender, so it takes an entry only once its credit has left the message
  // register. The credit of an entry freed in this cycle is still in the
  // register and would otherwise be given twice.
  for (genvar v = 0; v < NVC; v++) begin : g_credit
    logic freed;

    assign freed = (credit_msg.vc == VC_W'(v))
        && ((credit_msg.op == CREDIT_RETURN) || (credit_msg.op == CREDIT_SHRINK));
    assign vc_credit[v] = ({1'b0, count[v]} + (DEPTH_W + 1)'(freed)) < {1'b0, depth[v]};
  end

  // Encode the written flit
  lnc_secded_enc #(
      .DATA_W(PROTECTED_W)
  ) u_encode (
      .data ({in.sb.poison, in.data}),
      .check(write_check)
  );

  always_comb begin
    write_word.kind   = {KIND_COPIES{in.sb.kind}};
    write_word.check  = write_check;
    write_word.poison = in.sb.poison;
    write_word.data   = in.data;
  end

  // Share the RAM ports with raw test access
  // Test access takes a port only in a cycle the datapath leaves it idle.
  assign bist.access_ready = bist.access_write ? !in.valid : !ivc.read_valid;
  assign access_write_go = bist.access_valid && bist.access_write && !in.valid;
  assign access_read_go = bist.access_valid && !bist.access_write && !ivc.read_valid;

  assign ram_write_en = in.valid || access_write_go;
  assign ram_write_slot = in.valid ? write_slot_padded[in.sb.vc] : bist.access_slot;
  assign ram_write_data = in.valid ? WORD_W'(write_word) : bist.access_wdata;
  assign ram_read_en = ivc.read_valid || access_read_go;
  assign ram_read_slot = ivc.read_valid ? front_slot_padded[ivc.read_vc] : bist.access_slot;

  lnc_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(SLOTS)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ram_write_en),
      .wr_addr(ram_write_slot),
      .wr_data(ram_write_data),
      .rd_en  (ram_read_en),
      .rd_addr(ram_read_slot),
      .rd_data(ram_read_data)
  );

  // Store the sideband of every slot in three copies
  always_comb begin
    write_side.kind = in.sb.kind;
    write_side.port = in_route_port;
    write_side.route_switch = in_route_switch;
    write_side.qos = in_head.qos;
    write_side.age = in_head.age;
  end

  assign side_write_en   = in.valid || access_write_go;
  assign side_write_data = in.valid ? {SIDE_COPIES{write_side}} : bist.access_side_wdata;

  // Register the sideband write
  // The late valid then drives one enable, not one per sideband flop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_pending_q <= 1'b0;
    end else begin
      side_pending_q <= side_write_en;
    end
  end

  always_ff @(posedge clk) begin
    side_slot_q <= ram_write_slot;
    side_data_q <= side_write_data;
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (side_pending_q && (side_slot_q == SLOT_AW'(s))) begin
        side_q[s] <= side_data_q;
      end
    end
  end

  // Mark slots that have been written since reset
  // A slot never written holds unknown contents, which the test engine
  // replaces rather than restores.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (side_pending_q) begin
      written_q[side_slot_q] <= 1'b1;
    end
  end

  // Read the raw sideband with the RAM word
  // The engine holds a read until it is accepted, so the word is captured
  // without waiting for the late read grant.
  assign access_side_pending = side_pending_q && (side_slot_q == bist.access_slot);

  always_ff @(posedge clk) begin
    if (bist.access_valid && !bist.access_write) begin
      side_rdata_q <= access_side_pending ? side_data_q : side_padded[bist.access_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdata_written_q <= 1'b0;
    end else if (bist.access_valid && !bist.access_write) begin
      rdata_written_q <= access_side_pending || written_padded[bist.access_slot];
    end
  end

  // Register the read for the data stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      read_vc_q <= '0;
      access_read_q <= 1'b0;
    end else begin
      read_q <= ivc.read_valid;
      read_vc_q <= ivc.read_vc;
      access_read_q <= access_read_go;
    end
  end

  // Keep every VC's front slot for one cycle
  // The slot of a corrected read is looked up after the read, so the late grant
  // does not reach these registers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_slot_q <= '0;
    end else begin
      front_slot_q <= front_slot;
    end
  end

  // Correct the read word
  assign read_word = slot_word_t'(ram_read_data);

  lnc_secded_dec #(
      .DATA_W(PROTECTED_W)
  ) u_decode (
      .data_in     ({read_word.poison, read_word.data}),
      .check_in    (read_word.check),
      .data_out    (corrected),
      .single_error(single_error),
      .double_error(double_error)
  );

  // Vote the flit kind
  always_comb begin
    for (int unsigned b = 0; b < KIND_W; b++) begin
      out.sb.kind[b] = (read_word.kind[0][b] & read_word.kind[1][b]) |
          (read_word.kind[0][b] & read_word.kind[2][b]) |
          (read_word.kind[1][b] & read_word.kind[2][b]);
    end
  end

  assign out.valid = read_q;
  assign out.data = corrected[FLIT_W-1:0];
  assign out.sb.vc = read_vc_q;
  assign out.sb.poison = corrected[FLIT_W] || double_error;

  assign event_corrected = read_q && single_error;
  assign event_poisoned = read_q && double_error;

  // Report raw reads and corrected slots
  assign bist.rdata_valid = access_read_q;
  assign bist.rdata = ram_read_data;
  assign bist.side_rdata = side_rdata_q;
  assign bist.rdata_written = rdata_written_q;
  assign bist.corrected_valid = event_corrected;
  assign bist.corrected_slot = front_slot_q_padded[read_vc_q];

  // Report the flag check of one VC
  assign bist.check_full = flag_check[bist.check_vc].full;
  assign bist.check_empty = flag_check[bist.check_vc].empty;
  assign bist.check_count = flag_check[bist.check_vc].count;
  assign bist.check_depth = flag_check[bist.check_vc].ring_size;
  assign bist.check_advertised = flag_check[bist.check_vc].advertised;
  assign bist.depths = depth;

  // Hold a port failure
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed_q <= 1'b0;
    end else if ((|flag_error) || slots_exhausted) begin
      failed_q <= 1'b1;
    end
  end

  assign port_failed = failed_q;
  assign bist.port_failed = failed_q;

endmodule
