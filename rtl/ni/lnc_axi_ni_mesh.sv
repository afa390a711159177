// AXI NI mesh side

module lnc_axi_ni_mesh #(
    parameter int FLIT_W = 256,
    parameter int MESH_X = 4,
    parameter int MESH_Y = 4,
    parameter int NUM_VC = 2,
    parameter int NUM_RVC = 3,
    parameter int VC_DEPTH = 8,
    parameter int RVC_DEPTH = 4,
    localparam int NUM_SLOTS = lnc_ni_pkg::NUM_SLOTS,
    localparam int NUM_TAGS = lnc_ni_pkg::NUM_TAGS
) (
    input logic                               clk,
    input logic                               rst_n,
    input lnc_pkg::coord_t                    tile,
    input lnc_pkg::mesh_cfg_t                 cfg,
    input logic                               tile_up,
    input logic               [NUM_SLOTS-1:0] tile_busy,

    // Read and write requests from the initiator
    input  logic                             rdq_valid,
    output logic                             rdq_ready,
    input  lnc_pkg::flit_kind_e              rdq_kind,
    input  logic                [FLIT_W-1:0] rdq_data,
    input  logic                             wrq_valid,
    output logic                             wrq_ready,
    input  lnc_pkg::flit_kind_e              wrq_kind,
    input  logic                [FLIT_W-1:0] wrq_data,

    // Responses from the target
    input  logic                             rsp_valid,
    output logic                             rsp_ready,
    input  lnc_pkg::flit_kind_e              rsp_kind,
    input  logic                [FLIT_W-1:0] rsp_data,

    // Requests to the target
    output logic                             tgt_valid,
    input  logic                             tgt_ready,
    output lnc_pkg::flit_kind_e              tgt_kind,
    output logic                             tgt_poison,
    output logic                [FLIT_W-1:0] tgt_data,

    // Responses to the initiator
    output logic                             ini_valid,
    input  logic                             ini_ready,
    output lnc_pkg::flit_kind_e              ini_kind,
    output logic                             ini_poison,
    output logic                [FLIT_W-1:0] ini_data,

    // Router local port
    lnc_flit_if.tx   inject,
    lnc_credit_if.rx inject_credit,
    lnc_flit_if.rx   eject,
    lnc_credit_if.tx eject_credit,

    output logic [NUM_TAGS-1:0] tag_unusable,
    output logic                timeout_event,
    output logic                late_event
);

  import lnc_pkg::*;
  import lnc_ni_pkg::*;

  localparam int SOURCES = 4;
  localparam int SOURCE_READ = 0;
  localparam int SOURCE_WRITE = 1;
  localparam int SOURCE_TARGET = 2;
  localparam int SOURCE_REFUSAL = 3;
  localparam logic [SOURCES-1:0] SOURCE_CLASS = 4'b1100;
  localparam int NT = MESH_X * MESH_Y;
  localparam int SLOT_W = TARGET_ID_W;

  typedef struct packed {
    coord_t      dst;
    ret_handle_t ret;
    logic        qos;
    stamp_t      stamp;
  } refusal_t;

  stamp_window_t stamp_window;

  logic [SOURCES-1:0] src_valid;
  flit_kind_e [SOURCES-1:0] src_kind;
  logic [SOURCES-1:0][FLIT_W-1:0] src_data;
  logic [SOURCES-1:0] src_abort;
  logic [SOURCES-1:0] src_take;
  logic [SOURCES-1:0] src_active;

  logic [TAG_W-1:0] rdq_tag;
  logic [TAG_W-1:0] wrq_tag;
  coord_t rdq_dst;
  coord_t wrq_dst;
  head_t rsp_head;
  head_t rsp_patched;
  logic [NT-1:0] held;
  logic sweeping;
  logic [EPOCH_W-1:0] rd_generation;
  logic rd_usable;
  logic [EPOCH_W-1:0] wr_generation;
  logic wr_usable;
  logic [FENCE_W-1:0] fence;
  logic rsp_dropping;
  logic rsp_drop_head;
  logic [SLOT_W-1:0] rsp_slot;
  logic lookup_valid;
  coord_t lookup_src;
  ret_handle_t lookup_ret;
  logic lookup_qos;
  logic looked_up;
  logic looked_valid;
  coord_t looked_src;
  ret_handle_t looked_ret;
  logic looked_qos;
  logic looked_expired;
  stamp_t lookup_stamp;
  stamp_t looked_stamp;
  logic lookup_expired;
  logic request_fresh;
  logic response_fresh;

  refusal_t refusal_in;
  refusal_t refusal;
  logic refusal_push;
  logic refusal_push_ready;
  logic refusal_valid;
  logic walk_valid;
  logic walk_ready;
  coord_t walk_src;
  ret_handle_t walk_ret;
  logic walk_qos;
  stamp_t walk_stamp;
  logic walk_expired;
  head_t refusal_head;

  logic [NUM_CLASSES-1:0] class_valid;
  logic [NUM_CLASSES-1:0] class_ready;
  flit_kind_e [NUM_CLASSES-1:0] class_kind;
  logic [NUM_CLASSES-1:0] class_poison;
  logic [NUM_CLASSES-1:0][FLIT_W-1:0] class_data;

  deliver_state_e request_state;
  deliver_state_e response_state;
  head_t request_head;
  head_t request_patched;
  head_t response_head;
  logic response_is_head;
  logic alloc_ok;
  logic [SLOT_W-1:0] alloc_slot;
  logic alloc_fire;
  logic refuse_now;
  logic check_match;
  logic accept;
  logic discard;
  logic [FLIT_W-1:0] request_flit;
  logic [FLIT_W-1:0] request_judged;
  logic notice_valid;
  logic notice_ready;
  logic [TAG_W-1:0] notice_tag;
  logic notice_write;
  head_t notice_head;
  logic send_notice;

  // Replace the head of a flit
  function automatic logic [FLIT_W-1:0] with_head(logic [FLIT_W-1:0] data, head_t head);
    logic [FLIT_W-1:0] result;
    result = data;
    result[HEAD_W-1:0] = head;
    return result;
  endfunction

  // Stamp request heads with their epoch, slice and first output port
  lnc_axi_ni_stamp #(
      .FLIT_W(FLIT_W),
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_read_stamp (
      .clk       (clk),
      .rst_n     (rst_n),
      .tile      (tile),
      .tile_up   (tile_up),
      .stamp     (stamp_window[0]),
      .generation(rd_generation),
      .usable    (rd_usable),
      .sweeping  (sweeping),
      .held      (held),
      .fence     (fence),
      .in_valid  (rdq_valid),
      .in_ready  (rdq_ready),
      .in_kind   (rdq_kind),
      .in_data   (rdq_data),
      .in_tag    (rdq_tag),
      .in_dst    (rdq_dst),
      .out_valid (src_valid[SOURCE_READ]),
      .out_take  (src_take[SOURCE_READ]),
      .out_data  (src_data[SOURCE_READ])
  );

  lnc_axi_ni_stamp #(
      .FLIT_W(FLIT_W),
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_write_stamp (
      .clk       (clk),
      .rst_n     (rst_n),
      .tile      (tile),
      .tile_up   (tile_up),
      .stamp     (stamp_window[0]),
      .generation(wr_generation),
      .usable    (wr_usable),
      .sweeping  (sweeping),
      .held      (held),
      .fence     (fence),
      .in_valid  (wrq_valid),
      .in_ready  (wrq_ready),
      .in_kind   (wrq_kind),
      .in_data   (wrq_data),
      .in_tag    (wrq_tag),
      .in_dst    (wrq_dst),
      .out_valid (src_valid[SOURCE_WRITE]),
      .out_take  (src_take[SOURCE_WRITE]),
      .out_data  (src_data[SOURCE_WRITE])
  );

  assign src_kind[SOURCE_READ] = rdq_kind;
  assign src_kind[SOURCE_WRITE] = wrq_kind;

  // Track tags of requests entering the network
  lnc_axi_ni_tracker #(
      .FLIT_W(FLIT_W),
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .tile_up(tile_up),
      .cfg(cfg),
      .stamp_window(stamp_window),
      .rd_tag(rdq_tag),
      .rd_generation(rd_generation),
      .rd_usable(rd_usable),
      .wr_tag(wrq_tag),
      .wr_generation(wr_generation),
      .wr_usable(wr_usable),
      .unusable(tag_unusable),
      .register_valid((src_take[SOURCE_READ] && is_head(rdq_kind)) ||
                      (src_take[SOURCE_WRITE] && is_head(wrq_kind))),
      .register_tag(src_take[SOURCE_READ] ? rdq_tag : wrq_tag),
      .register_write(!src_take[SOURCE_READ]),
      .register_dst(src_take[SOURCE_READ] ? rdq_dst : wrq_dst),
      .check_tag_valid(response_state == DELIVER_IDLE && class_valid[1] && response_is_head),
      .check_tag(response_head.ret.tag),
      .check_write(response_head.ret.write),
      .check_epoch(response_head.ret.epoch),
      .check_match(check_match),
      .accept(accept),
      .discard(discard),
      .held(held),
      .sweeping(sweeping),
      .fence(fence),
      .notice_valid(notice_valid),
      .notice_ready(notice_ready),
      .notice_tag(notice_tag),
      .notice_write(notice_write),
      .timeout_event(timeout_event)
  );

  // Rebuild target responses from the slot table
  assign rsp_head = head_t'(rsp_data[HEAD_W-1:0]);
  assign rsp_slot = SLOT_W'(rsp_head.ttl);

  // Look up a response head a cycle before it competes for injection
  // The slot table read and the age check would otherwise sit in front of
  // the injection arbiter. The slot of a waiting head can change only through
  // the walk after a tile reset, which repeats the lookup.
  always_ff @(posedge clk) begin
    if (!rst_n || !tile_up || walk_valid || (rsp_valid && rsp_ready)) begin
      looked_up <= 1'b0;
    end else if (rsp_valid && is_head(rsp_kind)) begin
      looked_up <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!looked_up) begin
      looked_valid   <= lookup_valid;
      looked_src     <= lookup_src;
      looked_ret     <= lookup_ret;
      looked_qos     <= lookup_qos;
      looked_stamp   <= lookup_stamp;
      looked_expired <= lookup_expired;
    end
  end

  assign rsp_patched = answer_head(
      looked_src, tile, looked_qos, looked_stamp, looked_ret, rsp_head.msg, rsp_head.resp
  );

  // Drop a response whose request is gone or whose stamp has expired
  // A response after the initiator's timeout is still sent while its stamp is
  // fresh, so that the initiator learns that the abandoned use of its tag has
  // ended. Once the stamp has expired, the initiator would discard it.
  assign rsp_drop_head = rsp_valid && is_head(rsp_kind) && looked_up && !rsp_dropping && tile_up &&
      !src_active[SOURCE_TARGET] && (!looked_valid || looked_expired);
  assign src_valid[SOURCE_TARGET] = rsp_valid && !rsp_dropping && !rsp_drop_head &&
      (!is_head(rsp_kind) || looked_up);
  assign src_kind[SOURCE_TARGET] = rsp_kind;
  assign src_data[SOURCE_TARGET] = is_head(rsp_kind) ? with_head(rsp_data, rsp_patched) : rsp_data;
  assign rsp_ready = src_take[SOURCE_TARGET] || rsp_drop_head || (rsp_dropping && rsp_valid);

  always_ff @(posedge clk) begin
    if (!rst_n || !tile_up) begin
      rsp_dropping <= 1'b0;
    end else if (rsp_drop_head && !is_tail(rsp_kind)) begin
      rsp_dropping <= 1'b1;
    end else if (rsp_dropping && rsp_valid && is_tail(rsp_kind)) begin
      rsp_dropping <= 1'b0;
    end
  end

  lnc_axi_ni_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .tile_up(tile_up),
      .tile_busy(tile_busy),
      .alloc_ok(alloc_ok),
      .alloc_slot(alloc_slot),
      .alloc_fire(alloc_fire),
      .alloc_src(request_head.src),
      .alloc_ret(request_head.ret),
      .alloc_qos(request_head.qos),
      .alloc_stamp(head_stamp(request_head)),
      .stamp_window(stamp_window),
      .lookup_slot(rsp_slot),
      .lookup_valid(lookup_valid),
      .lookup_src(lookup_src),
      .lookup_ret(lookup_ret),
      .lookup_qos(lookup_qos),
      .lookup_stamp(lookup_stamp),
      .lookup_expired(lookup_expired),
      .free_fire((src_take[SOURCE_TARGET] || rsp_drop_head) && is_head(rsp_kind) && looked_valid),
      .walk_valid(walk_valid),
      .walk_ready(walk_ready),
      .walk_src(walk_src),
      .walk_ret(walk_ret),
      .walk_qos(walk_qos),
      .walk_stamp(walk_stamp),
      .walk_expired(walk_expired)
  );

  // Answer refused requests with SLVERR
  // The walk frees a slot whose stamp has expired without an answer.
  assign refusal_push = refuse_now || (walk_valid && !walk_expired);
  assign walk_ready = !refuse_now && (refusal_push_ready || walk_expired);
  assign refusal_in = refuse_now ? '{
          dst: request_head.src,
          ret: request_head.ret,
          qos: request_head.qos,
          stamp: head_stamp(request_head)
      } : '{dst: walk_src, ret: walk_ret, qos: walk_qos, stamp: walk_stamp};

  lnc_axi_ni_fifo #(
      .WIDTH($bits(refusal_t)),
      .DEPTH(4)
  ) u_refusal_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (refusal_push),
      .in_ready (refusal_push_ready),
      .in_data  (refusal_in),
      .out_valid(refusal_valid),
      .out_ready(src_take[SOURCE_REFUSAL]),
      .out_data (refusal),
      .count    ()
  );

  assign refusal_head = answer_head(
      refusal.dst,
      tile,
      refusal.qos,
      refusal.stamp,
      refusal.ret,
      refusal.ret.write ? MSG_WRITE_RESP : MSG_READ_RESP,
      RESP_SLVERR
  );

  assign src_valid[SOURCE_REFUSAL] = refusal_valid;
  assign src_kind[SOURCE_REFUSAL] = FLIT_SINGLE;
  assign src_data[SOURCE_REFUSAL] = FLIT_W'(refusal_head);

  // End packets cut by a tile reset with a poisoned tail
  assign src_abort = {1'b0, {3{!tile_up}}};

  lnc_axi_ni_inject #(
      .FLIT_W      (FLIT_W),
      .NUM_VC      (NUM_VC),
      .NUM_RVC     (NUM_RVC),
      .VC_DEPTH    (VC_DEPTH),
      .SOURCES     (SOURCES),
      .SOURCE_CLASS(SOURCE_CLASS)
  ) u_inject (
      .clk          (clk),
      .rst_n        (rst_n),
      .src_valid    (src_valid),
      .src_kind     (src_kind),
      .src_data     (src_data),
      .src_abort    (src_abort),
      .src_take     (src_take),
      .src_active   (src_active),
      .inject       (inject),
      .inject_credit(inject_credit)
  );

  lnc_axi_ni_eject #(
      .FLIT_W   (FLIT_W),
      .NUM_VC   (NUM_VC),
      .NUM_RVC  (NUM_RVC),
      .VC_DEPTH (VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH)
  ) u_eject (
      .clk         (clk),
      .rst_n       (rst_n),
      .eject       (eject),
      .eject_credit(eject_credit),
      .out_valid   (class_valid),
      .out_ready   (class_ready),
      .out_kind    (class_kind),
      .out_poison  (class_poison),
      .out_data    (class_data)
  );

  // Deliver requests to the target, or refuse them while the tile is in reset
  assign request_head = head_t'(class_data[0][HEAD_W-1:0]);

  // Pass the slot number to the target in the ttl field
  always_comb begin
    request_patched = request_head;
    request_patched.ttl = TTL_W'(alloc_slot);
    request_patched.detour = '0;
    request_patched.uncommitted = '0;
    request_patched.hold = 1'b0;
  end

  // Check the stamps of arriving heads
  assign request_fresh = stamp_fresh(head_stamp(request_head), stamp_window);
  assign response_fresh = stamp_fresh(head_stamp(response_head), stamp_window);

  // Judge the timeout count of every request against its source's last
  assign request_flit = (request_state == DELIVER_IDLE) ? with_head(
      class_data[0], request_patched
  ) : class_data[0];

  lnc_axi_ni_fence #(
      .FLIT_W(FLIT_W),
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_fence (
      .clk      (clk),
      .rst_n    (rst_n),
      .first    (request_state == DELIVER_IDLE),
      .first_src(request_head.src),
      .deliver  (tgt_valid),
      .flit_in  (request_flit),
      .flit_out (request_judged)
  );

  always_comb begin
    tgt_valid = 1'b0;
    tgt_kind = class_kind[0];
    tgt_poison = class_poison[0];
    tgt_data = request_judged;
    class_ready[0] = 1'b0;
    alloc_fire = 1'b0;
    refuse_now = 1'b0;
    case (request_state)
      DELIVER_IDLE: begin
        if (class_valid[0]) begin
          if (class_poison[0] || (request_head.ptype != PKT_DATA) || !request_fresh) begin
            class_ready[0] = 1'b1;
          end else if (tile_up) begin
            tgt_valid = alloc_ok && tgt_ready;
            class_ready[0] = tgt_valid;
            alloc_fire = tgt_valid;
          end else begin
            refuse_now = refusal_push_ready;
            class_ready[0] = refuse_now;
          end
        end
      end
      DELIVER_FORWARD: begin
        tgt_valid = class_valid[0] && tile_up && tgt_ready;
        class_ready[0] = tgt_valid || (class_valid[0] && !tile_up);
      end
      default: begin
        class_ready[0] = class_valid[0];
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_state <= DELIVER_IDLE;
    end else begin
      request_state <= deliver_next(
          request_state,
          class_valid[0] && class_ready[0],
          class_valid[0] && class_ready[0],
          class_valid[0],
          is_tail(class_kind[0]),
          alloc_fire,
          tile_up
      );
    end
  end

  // Deliver responses that match an open tag, and timeout notices
  assign response_head = head_t'(class_data[1][HEAD_W-1:0]);
  assign response_is_head = is_head(class_kind[1]);

  always_comb begin
    notice_head = '0;
    notice_head.dst = tile;
    notice_head.src = tile;
    notice_head.mclass = 1'b1;
    notice_head.ptype = PKT_NOTICE;
    notice_head.ret.write = notice_write;
    notice_head.ret.tag = notice_tag;
    notice_head.msg = notice_write ? MSG_WRITE_RESP : MSG_READ_RESP;
    notice_head.resp = RESP_SLVERR;
  end

  assign send_notice  = (response_state == DELIVER_IDLE) && notice_valid;
  assign notice_ready = send_notice && (!tile_up || ini_ready);

  always_comb begin
    ini_valid = 1'b0;
    ini_kind = class_kind[1];
    ini_poison = class_poison[1];
    ini_data = class_data[1];
    class_ready[1] = 1'b0;
    accept = 1'b0;
    discard = 1'b0;
    late_event = 1'b0;
    case (response_state)
      DELIVER_IDLE: begin
        if (send_notice) begin
          ini_valid  = tile_up && ini_ready;
          ini_kind   = FLIT_SINGLE;
          ini_poison = 1'b0;
          ini_data   = FLIT_W'(notice_head);
        end else if (class_valid[1]) begin
          if (tile_up && !class_poison[1] && check_match && response_fresh &&
              (response_head.ptype != PKT_PROBE)) begin
            ini_valid = ini_ready;
            accept = ini_ready;
            class_ready[1] = ini_ready;
          end else begin
            class_ready[1] = 1'b1;
            discard = !class_poison[1] && response_fresh && (response_head.ptype != PKT_PROBE);
            late_event = tile_up;
          end
        end
      end
      DELIVER_FORWARD: begin
        ini_valid = class_valid[1] && tile_up && ini_ready;
        class_ready[1] = ini_valid || (class_valid[1] && !tile_up);
      end
      default: begin
        class_ready[1] = class_valid[1];
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_state <= DELIVER_IDLE;
    end else begin
      response_state <= deliver_next(
          response_state,
          !send_notice && class_valid[1] && class_ready[1],
          class_valid[1] && class_ready[1],
          class_valid[1],
          is_tail(class_kind[1]),
          accept,
          tile_up
      );
    end
  end

endmodule
