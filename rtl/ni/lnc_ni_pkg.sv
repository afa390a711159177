// AXI NI payload formats

package lnc_ni_pkg;
  import lnc_pkg::*;

  // AXI side
  localparam int unsigned DATA_W = 64;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned ID_W = 8;
  localparam int unsigned TARGET_ID_W = 6;
  localparam int unsigned LEN_W = 8;
  localparam int unsigned BEATS_MAX = 256;
  localparam int unsigned BEAT_COUNT_W = 9;

  // Tags, target slots and time
  localparam int unsigned NUM_TAGS = 1 << TAG_W;
  localparam int unsigned NUM_SLOTS = 1 << TARGET_ID_W;
  localparam int unsigned TIME_W = 17;
  localparam int unsigned DRAIN_W = 18;

  // Epochs of the initiator's tags, one slice of lnc_pkg::SLICE_W each
  localparam int unsigned EPOCH_WINDOW = 8;

  // Payload chunks
  localparam int unsigned CHUNK_W = 64;
  localparam int unsigned HEADER_CHUNKS = 3;
  localparam int unsigned SB_W = 8;

  // Timeout count carried by requests
  localparam int unsigned FENCE_W = 16;

  // Request attributes, chunk 2 of a request
  typedef struct packed {
    logic [12:0]        reserved;
    logic               advance;
    logic               stale;
    logic [FENCE_W-1:0] fence;
    logic [ID_W-1:0]    id;
    logic [LEN_W-1:0]   len;
    logic [2:0]         size;
    logic [1:0]         burst;
    logic               lock;
    logic [3:0]         cache;
    logic [2:0]         prot;
    logic [3:0]         qos;
  } attr_t;

  // Read beat sideband byte
  typedef struct packed {
    logic       valid;
    logic [4:0] reserved;
    resp_e      resp;
  } rbeat_sb_t;

  // Flit layout for a given width
  function automatic int unsigned chunks_per_flit(int unsigned flit_w);
    return flit_w / CHUNK_W;
  endfunction

  function automatic int unsigned beats_per_unit(int unsigned flit_w);
    return (flit_w / CHUNK_W > 1) ? flit_w / CHUNK_W - 1 : 1;
  endfunction

  function automatic int unsigned flits_per_unit(int unsigned flit_w);
    return (flit_w / CHUNK_W > 1) ? 1 : 2;
  endfunction

  function automatic int unsigned header_flits(int unsigned flit_w);
    return (HEADER_CHUNKS + flit_w / CHUNK_W - 1) / (flit_w / CHUNK_W);
  endfunction

  // Longest packet, a write of BEATS_MAX beats
  function automatic int unsigned packet_flits_max(int unsigned flit_w);
    return header_flits(flit_w) + flits_per_unit(flit_w) *
        ((BEATS_MAX + beats_per_unit(flit_w) - 1) / beats_per_unit(flit_w));
  endfunction

  // Head flit kinds
  function automatic logic is_head(flit_kind_e kind);
    return kind[0];
  endfunction

  function automatic logic is_tail(flit_kind_e kind);
    return kind[1];
  endfunction

  function automatic flit_kind_e flit_kind(logic head, logic tail);
    return flit_kind_e'({tail, head});
  endfunction

  // Tile number of a coordinate
  function automatic int unsigned tile_index(coord_t tile, int unsigned mesh_x);
    return int'(tile.y) * mesh_x + int'(tile.x);
  endfunction


  // Delivery of one packet class from ejection
  typedef enum logic [1:0] {
    DELIVER_IDLE,
    DELIVER_FORWARD,
    DELIVER_DROP
  } deliver_state_e;

  // Step the delivery of one packet class
  // A packet is forwarded when its head is delivered and dropped to its tail
  // when the head is refused or the tile goes into reset.
  function automatic deliver_state_e deliver_next(deliver_state_e state, logic head_taken,
                                                  logic taken, logic valid, logic tail,
                                                  logic forward, logic tile_up);
    deliver_state_e next;
    next = state;
    case (state)
      DELIVER_IDLE: begin
        if (head_taken && !tail) begin
          next = forward ? DELIVER_FORWARD : DELIVER_DROP;
        end
      end
      DELIVER_FORWARD: begin
        if (taken) begin
          if (tail) begin
            next = DELIVER_IDLE;
          end else if (!tile_up) begin
            next = DELIVER_DROP;
          end
        end else if (!tile_up) begin
          next = DELIVER_DROP;
        end
      end
      default: begin
        if (valid && tail) begin
          next = DELIVER_IDLE;
        end
      end
    endcase
    return next;
  endfunction

  // Head of a response the NI answers with
  function automatic head_t answer_head(coord_t dst, coord_t src, logic qos, stamp_t stamp,
                                        ret_handle_t ret, msg_e msg, resp_e resp);
    head_t head;
    head = with_stamp(head_t'('0), stamp);
    head.dst = dst;
    head.src = src;
    head.mclass = 1'b1;
    head.qos = qos;
    head.la_port = xy_port(src, dst);
    head.ptype = PKT_DATA;
    head.ret = ret;
    head.msg = msg;
    head.resp = resp;
    return head;
  endfunction

endpackage
