// Leticia-NoC shared definitions

package lnc_pkg;

  // Mesh size
  localparam int unsigned COORD_W = 4;
  localparam int unsigned MESH_DIM_MIN = 2;
  localparam int unsigned MESH_DIM_MAX = 16;
  localparam int unsigned MESH_X_DEFAULT = 4;
  localparam int unsigned MESH_Y_DEFAULT = 4;

  // Flit width
  localparam int unsigned FLIT_W_MIN = 64;
  localparam int unsigned FLIT_W_MAX = 512;
  localparam int unsigned FLIT_W_DEFAULT = 256;
  localparam int unsigned HEAD_W = 64;

  // Virtual channels per class
  localparam int unsigned VC_COUNT_MIN = 1;
  localparam int unsigned VC_COUNT_MAX = 3;
  localparam int unsigned NUM_VC_DEFAULT = 2;
  localparam int unsigned NUM_RVC_DEFAULT = 3;
  localparam int unsigned DEPTH_MIN = 4;
  localparam int unsigned DEPTH_MAX = 16;
  localparam int unsigned VC_DEPTH_DEFAULT = 8;
  localparam int unsigned RVC_DEPTH_DEFAULT = 4;
  localparam int unsigned SPARE_SLOTS = 2;
  localparam int unsigned NUM_CLASSES = 2;
  localparam int unsigned VC_W = 4;
  localparam int unsigned DEPTH_W = 5;

  // Router ports
  localparam int unsigned NUM_PORTS = 5;
  localparam int unsigned NUM_MESH_PORTS = 4;
  localparam int unsigned PORT_W = 3;

  typedef enum logic [PORT_W-1:0] {
    PORT_LOCAL = 3'd0,
    PORT_NORTH = 3'd1,
    PORT_EAST  = 3'd2,
    PORT_SOUTH = 3'd3,
    PORT_WEST  = 3'd4
  } port_e;

  // Tile coordinates
  typedef struct packed {
    logic [COORD_W-1:0] y;
    logic [COORD_W-1:0] x;
  } coord_t;

  // Sets of tiles, bit {y, x} for tile (x, y)
  localparam int unsigned TILE_SET_W = 1 << (2 * COORD_W);

  typedef logic [TILE_SET_W-1:0] tile_set_t;

  // Flit sideband
  typedef enum logic [1:0] {
    FLIT_BODY   = 2'b00,
    FLIT_HEAD   = 2'b01,
    FLIT_TAIL   = 2'b10,
    FLIT_SINGLE = 2'b11
  } flit_kind_e;

  typedef struct packed {
    flit_kind_e      kind;
    logic [VC_W-1:0] vc;
    logic            poison;
  } flit_sb_t;

  // Head flit fields
  localparam int unsigned TAG_W = 6;
  localparam int unsigned EPOCH_W = 4;
  localparam int unsigned AGE_W = 4;
  localparam int unsigned TTL_W = 8;
  localparam int unsigned DETOUR_W = 4;
  localparam int unsigned UNCOMMITTED_W = 3;
  localparam int unsigned MSG_W = 3;
  localparam int unsigned ATTEMPT_W = 3;

  // A head gains one age step per hop and per 2**AGE_WAIT_W cycles waited
  localparam int unsigned AGE_WAIT_W = 4;

  typedef enum logic [1:0] {
    PKT_DATA   = 2'd0,
    PKT_PROBE  = 2'd1,
    PKT_NOTICE = 2'd2
  } pkt_type_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } resp_e;

  typedef enum logic [MSG_W-1:0] {
    MSG_READ_REQ      = 3'd0,
    MSG_WRITE_REQ     = 3'd1,
    MSG_READ_RESP     = 3'd2,
    MSG_WRITE_RESP    = 3'd3,
    MSG_STREAM_DATA   = 3'd4,
    MSG_STREAM_CREDIT = 3'd5,
    MSG_STREAM_SYNC   = 3'd6
  } msg_e;

  typedef struct packed {
    logic               write;
    logic [TAG_W-1:0]   tag;
    logic [EPOCH_W-1:0] epoch;
  } ret_handle_t;

  // Mesh time in slices of 2**SLICE_W cycles
  // A testbench can define LNC_SLICE_W to shorten the slices of every router
  // and NI alike.
`ifdef LNC_SLICE_W
  localparam int unsigned SLICE_W = `LNC_SLICE_W;
`else
  localparam int unsigned SLICE_W = 16;
`endif
  localparam int unsigned STAMP_W = 16;

  // A stamp is fresh while the slice count is at most STAMP_LIFE - 1 past it
  localparam int unsigned STAMP_LIFE = 4;

  typedef logic [STAMP_W-1:0] stamp_t;
  typedef stamp_t [STAMP_LIFE-1:0] stamp_window_t;

  // Bits 63:0 of a head flit
  // Memory build packets carry their stamp in ttl, detour, uncommitted and
  // hold (see head_stamp). The other probe fields are zero in data packets.
  typedef struct packed {
    logic [TTL_W-1:0]         ttl;
    logic [DETOUR_W-1:0]      detour;
    logic [UNCOMMITTED_W-1:0] uncommitted;
    logic                     hold;
    resp_e                    resp;
    logic                     fault_ahead;
    logic                     busy;
    logic [ATTEMPT_W-1:0]     attempt;
    msg_e                     msg;
    ret_handle_t              ret;
    pkt_type_e                ptype;
    port_e                    la_port;
    logic [AGE_W-1:0]         age;
    logic                     qos;
    logic                     mclass;
    coord_t                   src;
    coord_t                   dst;
  } head_t;

  // Probe launch tag
  localparam int unsigned SWITCH_CONTEXT_W = 6;
  localparam int unsigned LAUNCH_SEQ_W = 11;
  localparam int unsigned K_W = 3;

  // Bits 63:0 of a probe; ptype, la_port, age, mclass and dst sit where head_t has them
  typedef struct packed {
    logic [TTL_W-1:0]            ttl;
    logic [DETOUR_W-1:0]         detour;
    logic [UNCOMMITTED_W-1:0]    uncommitted;
    logic                        hold;
    logic [K_W-1:0]              k;
    logic                        busy;
    logic [SWITCH_CONTEXT_W-1:0] switch_context;
    logic [LAUNCH_SEQ_W-1:0]     launch_seq;
    pkt_type_e                   ptype;
    port_e                       la_port;
    logic [AGE_W-1:0]            age;
    logic                        tag;
    logic                        mclass;
    coord_t                      switch_tile;
    coord_t                      dst;
  } probe_head_t;

  // Link control messages
  localparam int unsigned SEQ_W = 4;
  localparam int unsigned REPLAY_DEPTH = 8;
  localparam int unsigned CRC_W = 16;
  localparam int unsigned CIRC_INFO_W = 8;

  typedef enum logic [2:0] {
    CREDIT_NONE   = 3'd0,
    CREDIT_RETURN = 3'd1,
    CREDIT_SHRINK = 3'd2,
    CREDIT_GROW   = 3'd3,
    CREDIT_RECALL = 3'd4,
    CREDIT_YIELD  = 3'd5
  } credit_op_e;

  typedef struct packed {
    credit_op_e      op;
    logic [VC_W-1:0] vc;
  } credit_msg_t;

  typedef enum logic [2:0] {
    CIRC_NONE     = 3'd0,
    CIRC_ACK      = 3'd1,
    CIRC_COMPLETE = 3'd2,
    CIRC_NACK     = 3'd3,
    CIRC_KILL     = 3'd4,
    CIRC_ABORT    = 3'd5,
    CIRC_FSTATE   = 3'd6
  } circ_op_e;

  typedef struct packed {
    logic ttl;
    logic busy;
    logic budget;
    logic dead;
  } cause_t;

  typedef struct packed {
    circ_op_e               op;
    logic [VC_W-1:0]        vc;
    logic                   tag;
    cause_t                 cause;
    logic                   cut;
    logic [CIRC_INFO_W-1:0] info;
  } circ_msg_t;

  // Fault record of one router
  typedef struct packed {
    logic                      router_dead;
    logic [NUM_MESH_PORTS-1:0] link_dead;
  } fstate_t;

  // CIRC_FSTATE message, the record of any router in the fields after op
  localparam int unsigned FSTATE_PAD_W = $bits(circ_msg_t) - $bits(circ_op_e) - $bits(coord_t)
      - $bits(fstate_t);

  typedef struct packed {
    circ_op_e                op;
    coord_t                  router;
    fstate_t                 state;
    logic [FSTATE_PAD_W-1:0] reserved;
  } fstate_msg_t;

  // Link word without payload and CRC
  typedef struct packed {
    logic             has_flit;
    flit_sb_t         sb;
    credit_msg_t      credit;
    circ_msg_t        circ;
    logic [SEQ_W-1:0] seq;
    logic             ack_valid;
    logic [SEQ_W-1:0] ack;
    logic             replay_req;
    logic             heartbeat;
  } link_ctl_t;

  localparam int unsigned LINK_CTL_W = $bits(link_ctl_t);

  // Fault map seen by one router
  typedef struct packed {
    logic [NUM_MESH_PORTS-1:0]                     own_dead;
    logic [NUM_MESH_PORTS-1:0]                     neighbor_router_dead;
    logic [NUM_MESH_PORTS-1:0][NUM_MESH_PORTS-1:0] neighbor_dead;
  } fault_map_t;

  // Run-time configuration of the mesh side
  typedef struct packed {
    logic [TTL_W-1:0]    probe_ttl;
    logic [DETOUR_W-1:0] detour_limit;
    logic [2:0]          k_distance;
    logic [7:0]          backoff_limit;
    logic [15:0]         bist_period;
    logic [7:0]          bist_retention;
    logic                bist_enable;
    logic [7:0]          heartbeat_timeout;
    logic [7:0]          replay_timeout;
    logic [7:0]          error_threshold;
    logic [15:0]         error_window;
    logic [15:0]         ni_timeout;
  } mesh_cfg_t;

  localparam mesh_cfg_t MESH_CFG_RESET = '{
      probe_ttl: 8'd128,
      detour_limit: 4'd6,
      k_distance: 3'd2,
      backoff_limit: 8'd64,
      bist_period: 16'd1024,
      bist_retention: 8'd16,
      bist_enable: 1'b0,
      heartbeat_timeout: 8'd64,
      replay_timeout: 8'd24,
      error_threshold: 8'd16,
      error_window: 16'd4096,
      ni_timeout: 16'd4096
  };

  // Probe events of one router
  // Notices and drops are counts, because several ports can send a notice or
  // drop a packet in one cycle.
  localparam int unsigned EVENT_COUNT_W = 3;

  typedef struct packed {
    logic                     launched;
    logic                     nack;
    logic                     kill;
    logic [EVENT_COUNT_W-1:0] decerr_notice;
    logic [EVENT_COUNT_W-1:0] class1_dropped;
  } probe_events_t;

  // Router event pulses for counters and interrupts
  typedef struct packed {
    probe_events_t             probe;
    logic [NUM_MESH_PORTS-1:0] crc_error;
    logic [NUM_MESH_PORTS-1:0] replay;
    logic [NUM_MESH_PORTS-1:0] link_died;
    logic [NUM_PORTS-1:0]      corrected;
    logic [NUM_PORTS-1:0]      poisoned;
    logic [NUM_PORTS-1:0]      port_failed;
    logic [NUM_PORTS-1:0]      slot_retired;
  } router_events_t;

  // NI events for counters and interrupts
  // The error and timeout events are counts, because the AXI NI can complete
  // up to four error transactions in a mesh cycle and the stream NI can count
  // up to STREAM_CHANNELS + 2 messages, or STREAM_CHANNELS skipped segments,
  // in one.
  localparam int unsigned NI_EVENT_W = 5;

  typedef struct packed {
    logic [NI_EVENT_W-1:0] decerr;
    logic [NI_EVENT_W-1:0] slverr;
    logic [NI_EVENT_W-1:0] timeout;
    logic                  late_response;
  } ni_events_t;

  // Mesh port index of a router port (north 0, east 1, south 2, west 3)
  function automatic logic [1:0] mesh_index(port_e port);
    return 2'(port - PORT_NORTH);
  endfunction

  function automatic port_e mesh_port(logic [1:0] index);
    return port_e'(PORT_W'(index) + PORT_NORTH);
  endfunction

  function automatic port_e opposite_port(port_e port);
    case (port)
      PORT_NORTH: return PORT_SOUTH;
      PORT_SOUTH: return PORT_NORTH;
      PORT_EAST: return PORT_WEST;
      PORT_WEST: return PORT_EAST;
      default: return PORT_LOCAL;
    endcase
  endfunction

  // Neighbor coordinate; north is y - 1
  function automatic coord_t neighbor(coord_t here, port_e port);
    coord_t there;
    there = here;
    case (port)
      PORT_NORTH: there.y = here.y - 1'b1;
      PORT_SOUTH: there.y = here.y + 1'b1;
      PORT_EAST: there.x = here.x + 1'b1;
      PORT_WEST: there.x = here.x - 1'b1;
      default: there = here;
    endcase
    return there;
  endfunction

  // XY output port at router here for destination dst
  function automatic port_e xy_port(coord_t here, coord_t dst);
    if (dst.x > here.x) return PORT_EAST;
    if (dst.x < here.x) return PORT_WEST;
    if (dst.y > here.y) return PORT_SOUTH;
    if (dst.y < here.y) return PORT_NORTH;
    return PORT_LOCAL;
  endfunction

  // VC numbering: class c holds normal VCs then recovery VCs
  function automatic int unsigned vcs_per_class(int unsigned num_vc, int unsigned num_rvc);
    return num_vc + num_rvc;
  endfunction

  function automatic logic [VC_W-1:0] normal_vc(logic mclass, int unsigned index,
                                                int unsigned num_vc, int unsigned num_rvc);
    return VC_W'(int'(mclass) * (num_vc + num_rvc) + index);
  endfunction

  function automatic logic [VC_W-1:0] recovery_vc(logic mclass, int unsigned index,
                                                  int unsigned num_vc, int unsigned num_rvc);
    return VC_W'(int'(mclass) * (num_vc + num_rvc) + num_vc + index);
  endfunction

  function automatic logic vc_class(logic [VC_W-1:0] vc, int unsigned num_vc, int unsigned num_rvc);
    return vc >= VC_W'(num_vc + num_rvc);
  endfunction

  function automatic logic vc_is_recovery(logic [VC_W-1:0] vc, int unsigned num_vc,
                                          int unsigned num_rvc);
    logic [VC_W-1:0] offset;
    offset = vc_class(vc, num_vc, num_rvc) ? vc - VC_W'(num_vc + num_rvc) : vc;
    return offset >= VC_W'(num_vc);
  endfunction

  function automatic int unsigned vc_depth(logic [VC_W-1:0] vc, int unsigned num_vc,
                                           int unsigned num_rvc, int unsigned depth,
                                           int unsigned rdepth);
    return vc_is_recovery(vc, num_vc, num_rvc) ? rdepth : depth;
  endfunction

  // Sets of VCs, one bit per VC number
  localparam int unsigned VC_SET_W = 1 << VC_W;

  typedef logic [VC_SET_W-1:0] vc_set_t;

  // Pick lowest set bit of a VC set
  function automatic vc_set_t lowest_vc_bit(vc_set_t vcs);
    return vcs & (~vcs + 1'b1);
  endfunction

  // Number of the VC in a one-hot set
  function automatic logic [VC_W-1:0] vc_number(vc_set_t one_hot);
    logic [VC_W-1:0] number;
    number = '0;
    for (int v = 0; v < VC_SET_W; v++) begin
      number |= one_hot[v] ? VC_W'(v) : '0;
    end
    return number;
  endfunction

  // Lowest VC of a set, zero for an empty set
  function automatic logic [VC_W-1:0] lowest_vc(vc_set_t vcs);
    return vc_number(lowest_vc_bit(vcs));
  endfunction

  // Add an age step count to a head's age, saturating
  function automatic logic [AGE_W-1:0] age_add(logic [AGE_W-1:0] age, logic [AGE_W-1:0] steps);
    logic [AGE_W:0] sum;
    sum = {1'b0, age} + {1'b0, steps};
    return sum[AGE_W] ? '1 : sum[AGE_W-1:0];
  endfunction

  // Slots in one mesh input port pool, spares included
  function automatic int unsigned pool_slots(int unsigned num_vc, int unsigned num_rvc,
                                             int unsigned depth, int unsigned rdepth);
    return NUM_CLASSES * (num_vc * depth + num_rvc * rdepth) + SPARE_SLOTS;
  endfunction

  // Memory build messages, the ones that carry a stamp
  function automatic logic is_axi_msg(msg_e msg);
    return !msg[MSG_W-1];
  endfunction

  // Stamp of a memory build head, bits 63:48
  function automatic stamp_t head_stamp(head_t head);
    return {head.ttl, head.detour, head.uncommitted, head.hold};
  endfunction

  function automatic head_t with_stamp(head_t head, stamp_t stamp);
    head_t result;
    result = head;
    {result.ttl, result.detour, result.uncommitted, result.hold} = stamp;
    return result;
  endfunction

  // Whether a stamp lies in the window of the last STAMP_LIFE slices
  // The window holds the slice numbers themselves, so the check is a set of
  // equality compares and no subtraction.
  function automatic logic stamp_fresh(stamp_t stamp, stamp_window_t window);
    logic fresh;
    fresh = 1'b0;
    for (int i = 0; i < STAMP_LIFE; i++) begin
      fresh |= (stamp == window[i]);
    end
    return fresh;
  endfunction

  // Link word: control, payload, CRC over both
  function automatic int unsigned link_word_w(int unsigned flit_w);
    return LINK_CTL_W + flit_w + CRC_W;
  endfunction

endpackage
