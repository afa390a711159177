// Slot pool definitions

package lnc_ibuf_pkg;

  import lnc_pkg::*;

  localparam int unsigned INDEX_W = $clog2(DEPTH_MAX);
  localparam int unsigned KIND_W = $bits(flit_kind_e);
  localparam int unsigned KIND_COPIES = 3;
  localparam int unsigned WAIT_W = 4;

  // Slot sideband, kept in flops in three copies
  typedef struct packed {
    logic [AGE_W-1:0] age;
    logic             qos;
    logic             route_switch;
    port_e            port;
    flit_kind_e       kind;
  } side_t;

  localparam int unsigned SIDE_FIELDS_W = $bits(side_t);
  localparam int unsigned SIDE_COPIES = 3;
  localparam int unsigned SIDE_W = SIDE_COPIES * SIDE_FIELDS_W;

  typedef enum logic [1:0] {
    SLOT_SPARE   = 2'd0,
    SLOT_USED    = 2'd1,
    SLOT_OUT     = 2'd2,
    SLOT_RETIRED = 2'd3
  } slot_state_e;

  typedef enum logic [2:0] {
    RING_NONE   = 3'd0,
    RING_SKIP   = 3'd1,
    RING_SWAP   = 3'd2,
    RING_REMOVE = 3'd3,
    RING_INSERT = 3'd4
  } ring_op_e;

  typedef enum logic [1:0] {
    COMMAND_TAKE   = 2'd0,
    COMMAND_RETURN = 2'd1,
    COMMAND_RETIRE = 2'd2
  } command_e;

  // Entries of one VC; recovery VCs of the local port have none
  function automatic int unsigned vc_entries(logic [VC_W-1:0] vc, int unsigned num_vc,
                                             int unsigned num_rvc, int unsigned depth,
                                             int unsigned rdepth, bit local_port);
    logic recovery;
    recovery = vc_is_recovery(vc, num_vc, num_rvc);
    if (recovery && local_port) return 0;
    return recovery ? rdepth : depth;
  endfunction

  // First slot of a VC in the reset map
  function automatic int unsigned vc_first_slot(int unsigned vc, int unsigned num_vc,
                                                int unsigned num_rvc, int unsigned depth,
                                                int unsigned rdepth, bit local_port);
    int unsigned first;
    first = 0;
    for (int unsigned v = 0; v < vc; v++) begin
      first += vc_entries(VC_W'(v), num_vc, num_rvc, depth, rdepth, local_port);
    end
    return first;
  endfunction

  function automatic int unsigned pool_entries(int unsigned num_vc, int unsigned num_rvc,
                                               int unsigned depth, int unsigned rdepth,
                                               bit local_port);
    return
        vc_first_slot(NUM_CLASSES * (num_vc + num_rvc), num_vc, num_rvc, depth, rdepth, local_port);
  endfunction

  function automatic int unsigned pool_slot_count(int unsigned num_vc, int unsigned num_rvc,
                                                  int unsigned depth, int unsigned rdepth,
                                                  bit local_port);
    return pool_entries(num_vc, num_rvc, depth, rdepth, local_port) + SPARE_SLOTS;
  endfunction

  function automatic int unsigned slot_addr_w(int unsigned num_vc, int unsigned num_rvc,
                                              int unsigned depth, int unsigned rdepth,
                                              bit local_port);
    return $clog2(pool_slot_count(num_vc, num_rvc, depth, rdepth, local_port));
  endfunction

  // Slot word: data, poison, check bits, three copies of the flit kind
  function automatic int unsigned slot_check_w(int unsigned flit_w);
    return lnc_secded_pkg::secded_check_w(flit_w + 1);
  endfunction

  function automatic int unsigned slot_word_w(int unsigned flit_w);
    return flit_w + 1 + slot_check_w(flit_w) + KIND_COPIES * KIND_W;
  endfunction

  // Vote the three sideband copies bit by bit
  function automatic side_t side_vote(logic [SIDE_W-1:0] word);
    logic [SIDE_FIELDS_W-1:0] a;
    logic [SIDE_FIELDS_W-1:0] b;
    logic [SIDE_FIELDS_W-1:0] c;
    a = word[0+:SIDE_FIELDS_W];
    b = word[SIDE_FIELDS_W+:SIDE_FIELDS_W];
    c = word[2*SIDE_FIELDS_W+:SIDE_FIELDS_W];
    return side_t'((a & b) | (a & c) | (b & c));
  endfunction

  // Priority class of a waiting head
  // Bit 1 is the QoS level, raised for a low-QoS head whose age saturated.
  function automatic logic [1:0] prio_class(logic qos, logic [AGE_W-1:0] age);
    return {qos || (age == '1), age[AGE_W-1]};
  endfunction

endpackage
