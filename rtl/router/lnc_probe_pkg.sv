// Circuit setup definitions

package lnc_probe_pkg;
  import lnc_pkg::*;

  // Table sizes at the largest VC count
  localparam int unsigned REC_W = 7;
  localparam int unsigned OVC_W = 6;

  // Circuit tags of every hop VC
  // An input record and an output entry exist for every tag of a recovery VC,
  // and the tag is bit 0 of their index.
  localparam int unsigned CIRCUIT_TAGS = 2;
  localparam int unsigned ACK_COUNT_W = 3;

  // Retry, claim, drain and ABORT timing, in cycles
  localparam int unsigned BACKOFF_W = 16;
  localparam int unsigned BACKOFF_SHIFT_MAX = 2;
  localparam int unsigned CLAIM_SLACK = 512;
  localparam int unsigned DRAIN_CYCLES = 3;
  localparam int unsigned ABORT_DELAY = 4;
  localparam int unsigned COOLDOWN_CYCLES = 4;
  localparam int unsigned WAIT_CYCLES = 64;
  localparam int unsigned WAIT_LIMIT = 4;
  localparam int unsigned WAIT_SLACK = 8;

  // Stage 1 takes at most ARRIVAL_RUN arrival steps in a row while other entries wait
  localparam int unsigned ARRIVAL_RUN = 8;
  localparam int unsigned ARRIVAL_RUN_W = $clog2(ARRIVAL_RUN + 1);
  localparam int unsigned PIPE_STAGES = 4;

  // Longest wait of a record with an arrival for one step, in cycles that advance
  function automatic int unsigned arrival_step_max(int unsigned records);
    return records - 1 + (records - 1) / ARRIVAL_RUN + 1;
  endfunction

  // Longest wait of any other request for its step
  function automatic int unsigned other_step_max(int unsigned entries);
    return entries - 1 + entries * ARRIVAL_RUN;
  endfunction

  // Longest wait of a probe arrival: a step that frees the record, the drain, the probe step
  function automatic int unsigned arrival_wait_max(int unsigned records);
    return 2 * arrival_step_max(records) + DRAIN_CYCLES + 2 * PIPE_STAGES - 1;
  endfunction

  // Packet of a circuit: its switch context and destination
  typedef struct packed {
    logic                        mclass;
    coord_t                      switch_tile;
    logic [SWITCH_CONTEXT_W-1:0] switch_context;
    coord_t                      dst;
  } owner_t;

  // Pipeline events, one per entry and cycle
  typedef enum logic [3:0] {
    EV_NONE,
    EV_ABORT,
    EV_INDEAD,
    EV_DRAIN,
    EV_RELEASE,
    EV_PROBE,
    EV_LAUNCH,
    EV_ACK,
    EV_TERM,
    EV_DEAD,
    EV_ABORT_SEND,
    EV_OVC_RELEASE
  } event_e;

  // KILL kind, carried in circ.info
  typedef enum logic [1:0] {
    KILL_STUCK       = 2'd0,
    KILL_TTL         = 2'd1,
    KILL_DEAD        = 2'd2,
    KILL_UNREACHABLE = 2'd3
  } kill_kind_e;

  // Outcome of a pipeline step for a switch context
  typedef enum logic [2:0] {
    ACT_SENT       = 3'd0,
    ACT_COMMIT     = 3'd1,
    ACT_COMPLETE   = 3'd2,
    ACT_RETRY      = 3'd3,
    ACT_RETRY_BUSY = 3'd4,
    ACT_DECERR     = 3'd5,
    ACT_CUT        = 3'd6,
    ACT_WAIT       = 3'd7
  } action_e;

  // Switch context states
  typedef enum logic [3:0] {
    CTX_IDLE,
    CTX_PEEK,
    CTX_HEAD,
    CTX_LAUNCH,
    CTX_SEARCH,
    CTX_BACKOFF,
    CTX_DECERR,
    CTX_NOTICE,
    CTX_SINK,
    CTX_COOL,
    CTX_WAIT
  } context_state_e;

  // Circuit record of an input recovery VC or a switch context
  typedef struct packed {
    logic                     valid;
    logic                     drain;
    owner_t                   owner;
    logic [LAUNCH_SEQ_W-1:0]  launch_seq;
    logic [K_W-1:0]           k;
    logic [AGE_W-1:0]         age;
    logic                     out_valid;
    logic [OVC_W-1:0]         out;
    logic [3:0]               tried;
    logic [DETOUR_W-1:0]      budget;
    logic [UNCOMMITTED_W-1:0] u;
    logic [TTL_W-1:0]         ttl;
    logic                     busy;
    cause_t                   causes;
    logic                     hold;
    logic                     committed;
    logic                     cpl;
    logic                     killed;
    logic                     indead;
    logic                     out_dead;
  } rec_t;

  // Upstream end of a hop
  typedef struct packed {
    logic                    valid;
    owner_t                  owner;
    logic [LAUNCH_SEQ_W-1:0] launch_seq;
    logic [REC_W-1:0]        src;
    logic                    com;
    logic                    cpl;
    logic                    abort_due;
  } ovc_t;

  // Claim of the recovery VCs of one class at one output
  typedef struct packed {
    logic             valid;
    owner_t           owner;
    logic [AGE_W-1:0] age;
  } claim_t;

  // Table writes, messages and outcomes of one pipeline step
  typedef struct packed {
    logic                 rec_we;
    rec_t                 rec_data;
    logic                 init_rec;
    logic                 mod_we;
    logic [OVC_W-1:0]     mod_index;
    ovc_t                 mod_data;
    logic                 alloc_we;
    logic [OVC_W-1:0]     alloc_index;
    ovc_t                 alloc_data;
    logic                 clear_abort;
    logic                 clear_arrival;
    logic                 consume_ack;
    logic                 clear_term;
    logic                 up_first;
    circ_msg_t            up_first_msg;
    logic                 up_second;
    circ_msg_t            up_second_msg;
    logic [1:0]           up_mesh;
    logic                 forward;
    circ_msg_t            forward_msg;
    logic [1:0]           forward_mesh;
    logic                 probe;
    logic [1:0]           probe_mesh;
    logic [VC_W-1:0]      probe_vc;
    head_t                probe_head;
    logic                 bind_valid;
    port_e                bind_in_port;
    logic [VC_W-1:0]      bind_in_vc;
    port_e                bind_out_port;
    logic [VC_W-1:0]      bind_out_vc;
    logic                 act;
    action_e              act_kind;
    port_e                act_port;
    logic [VC_W-1:0]      act_vc;
    logic                 fill;
    coord_t               fill_dst;
    logic [1:0]           fill_index;
    logic                 fill_cut;
    logic [NUM_PORTS-1:0] claim_set;
    logic [NUM_PORTS-1:0] claim_clear;
    logic                 claim_class;
    claim_t               claim_data;
    logic                 launched;
    logic                 nack;
    logic                 kill;
  } decision_t;

  // Protocol errors seen by a pipeline step
  typedef struct packed {
    logic nack_committed;
    logic nack_u_mismatch;
    logic ack_at_switch;
    logic ack_without_u;
    logic foreign_message;
    logic kill_after_complete;
    logic abort_unexpected;
    logic taken_twice;
  } protocol_error_t;

  // Strict age order: the older packet has the larger rank
  function automatic logic [AGE_W+$bits(owner_t)-1:0] rank_of(logic [AGE_W-1:0] age, owner_t owner);
    return {age, owner};
  endfunction

  // Claim timeout: above the longest interval between two steps of one packet at one port
  // A launch step at the switch router can wait step_wait cycles in the pipeline.
  function automatic logic [BACKOFF_W-1:0] claim_timeout_of(logic [TTL_W-1:0] ttl,
                                                            logic [7:0] backoff_limit,
                                                            logic [BACKOFF_W-1:0] step_wait);
    return BACKOFF_W'({ttl, 3'b000}) + BACKOFF_W'({ttl, 2'b00}) + BACKOFF_W'({backoff_limit, 3'b000})
        + BACKOFF_W'(CLAIM_SLACK) + step_wait;
  endfunction

  // Longest interval between two steps of one packet at one port
  function automatic logic [BACKOFF_W-1:0] port_interval_of(logic [TTL_W-1:0] ttl,
                                                            logic [7:0] backoff_limit);
    return BACKOFF_W'({ttl, 3'b000}) + BACKOFF_W'({ttl, 1'b0}) + BACKOFF_W'({backoff_limit, 2'b00})
        + BACKOFF_W'(WAIT_LIMIT * (WAIT_CYCLES + WAIT_SLACK));
  endfunction

  // Mesh ports that bring a packet closer to its destination
  function automatic logic [3:0] productive_ports(coord_t here, coord_t dst);
    logic [3:0] ports;
    ports = '0;
    ports[mesh_index(PORT_NORTH)] = dst.y < here.y;
    ports[mesh_index(PORT_EAST)] = dst.x > here.x;
    ports[mesh_index(PORT_SOUTH)] = dst.y > here.y;
    ports[mesh_index(PORT_WEST)] = dst.x < here.x;
    return ports;
  endfunction

endpackage
