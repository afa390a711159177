// Stream NI formats

package lnc_axis_ni_pkg;
  import lnc_pkg::*;

  // Stream side
  localparam int unsigned DATA_W = 64;
  localparam int unsigned KEEP_W = DATA_W / 8;
  localparam int unsigned TID_W = 4;

  // Sequence numbers, totals and generations
  localparam int unsigned SEQUENCE_W = 8;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned LEN_W = 5;

  // Payload chunks
  localparam int unsigned CHUNK_W = 64;
  localparam int unsigned BEATS_LSB = 56;

  // Idle cycles before an open segment is sent
  localparam int unsigned FLUSH_IDLE = 16;

  // Sync periods a channel waits for an answer before it gives up its route
  localparam int unsigned LOST_SYNC_SHIFT = 4;

  // Message slots named by a segment and its error notice
  // Slots 0 to MSG_SLOTS-1 name a message of several segments, so that
  // notices of its segments count it once.
  localparam int unsigned MSG_SLOT_W = 3;
  localparam int unsigned MSG_SLOTS = 4;
  localparam logic [MSG_SLOT_W-1:0] SLOT_SINGLE = 3'd4;
  localparam logic [MSG_SLOT_W-1:0] SLOT_COUNTED = 3'd5;

  // Stream chunk, chunk 1 of every stream packet
  typedef struct packed {
    logic [49:0]           reserved;
    logic                  last;
    logic                  first;
    logic [GEN_W-1:0]      gen;
    logic [SEQUENCE_W-1:0] seq;
  } stream_chunk_t;

  // Beat from the tile side
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    coord_t            dest;
    logic [TID_W-1:0]  id;
  } in_beat_t;

  // Beat to the tile side
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              user;
    coord_t            dest;
    logic [TID_W-1:0]  id;
  } out_beat_t;

  // Packet to build at injection
  typedef struct packed {
    coord_t                dst;
    logic [TID_W-1:0]      channel;
    logic [EPOCH_W-1:0]    epoch;
    logic [GEN_W-1:0]      gen;
    logic [SEQUENCE_W-1:0] seq;
    logic                  first;
    logic                  last;
    logic [MSG_SLOT_W-1:0] slot;
    logic [LEN_W-1:0]      unit_count;
  } packet_desc_t;

  // Carry the channel's generation in the stamp bits of the head
  // Stream packets need no stamp, and a router copies the stamp of the failed
  // packet into its notice, so the notice names the generation.
  function automatic head_t with_generation(head_t head, logic [GEN_W-1:0] gen);
    return with_stamp(head, stamp_t'(gen));
  endfunction

  function automatic logic [GEN_W-1:0] head_generation(head_t head);
    return GEN_W'(head_stamp(head));
  endfunction

  // Flit layout for a given width
  function automatic int unsigned chunks_per_flit(int unsigned flit_w);
    return flit_w / CHUNK_W;
  endfunction

  function automatic int unsigned beats_per_unit(int unsigned flit_w);
    return (flit_w / CHUNK_W > 1) ? flit_w / CHUNK_W - 1 : 1;
  endfunction

  function automatic int unsigned unit_width(int unsigned flit_w);
    return CHUNK_W * (beats_per_unit(flit_w) + 1);
  endfunction

  // Smallest power of two at or above a count
  function automatic int unsigned pow2_ceil(int unsigned count);
    return (count > 1) ? (1 << $clog2(count)) : 1;
  endfunction

endpackage
