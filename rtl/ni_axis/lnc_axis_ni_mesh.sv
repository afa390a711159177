// Stream NI mesh side

module lnc_axis_ni_mesh #(
    parameter int FLIT_W = 256,
    parameter int MESH_X = 4,
    parameter int MESH_Y = 4,
    parameter int NUM_VC = 2,
    parameter int NUM_RVC = 3,
    parameter int VC_DEPTH = 8,
    parameter int RVC_DEPTH = 4,
    parameter int CHANNELS = 4,
    parameter int SEGMENT_FLITS = 4,
    parameter int CHANNEL_SEGMENTS = 4,
    localparam int LEN_W = lnc_axis_ni_pkg::LEN_W,
    localparam int SEQ_W = lnc_axis_ni_pkg::SEQUENCE_W
) (
    input logic                           clk,
    input logic                           rst_n,
    input lnc_pkg::coord_t                tile,
    input lnc_pkg::mesh_cfg_t             cfg,
    input logic                           tile_dead,
    input logic                           tile_up,
    input logic               [LEN_W-1:0] segment_len,
    input logic               [LEN_W-1:0] credit_limit,
    input logic               [     15:0] recv_timeout,

    // Beats from and to the tile crossings
    input  logic                       send_valid,
    output logic                       send_ready,
    input  lnc_axis_ni_pkg::in_beat_t  send_beat,
    output logic                       recv_valid,
    input  logic                       recv_ready,
    output lnc_axis_ni_pkg::out_beat_t recv_beat,

    // Router local port
    lnc_flit_if.tx   inject,
    lnc_credit_if.rx inject_credit,
    lnc_flit_if.rx   eject,
    lnc_credit_if.tx eject_credit,

    // Events and status
    output lnc_pkg::ni_events_t                           events,
    output logic                [CHANNELS-1:0][LEN_W-1:0] status_credits,
    output logic                [CHANNELS-1:0][SEQ_W-1:0] status_send_seq,
    output logic                [CHANNELS-1:0][SEQ_W-1:0] status_recv_seq,
    output logic                [CHANNELS-1:0]            status_unreachable,
    output logic                [CHANNELS-1:0]            status_gap,
    output logic                [CHANNELS-1:0]            status_sent,
    output logic                [CHANNELS-1:0]            status_notice,
    output logic                [CHANNELS-1:0]            status_skipped,
    output logic                [CHANNELS-1:0]            status_dropped
);

  import lnc_pkg::*;
  import lnc_ni_pkg::is_head;
  import lnc_ni_pkg::is_tail;
  import lnc_ni_pkg::packet_flits_max;
  import lnc_axis_ni_pkg::*;

  localparam int C = chunks_per_flit(FLIT_W);
  // Place of the stream chunk, beside the head or first in the second flit
  localparam int STREAM_CHUNK = (C > 1) ? 1 : 0;
  localparam int UNIT_W = unit_width(FLIT_W);
  localparam int SOURCES = 3;
  localparam logic [SOURCES-1:0] SOURCE_CLASS = 3'b100;
  localparam int DRAIN_W = lnc_ni_pkg::DRAIN_W;
  localparam int FIXED_DRAIN = 4 * (MESH_X + MESH_Y - 2) + packet_flits_max(FLIT_W);

  logic [DRAIN_W-1:0] drain_bound;
  logic [DRAIN_W-1:0] recv_bound;
  logic [DRAIN_W:0] quiet_bound;
  logic [LEN_W-1:0] credits;

  logic unit_valid;
  logic unit_ready;
  logic [UNIT_W-1:0] unit_data;
  logic desc_valid;
  logic desc_ready;
  packet_desc_t desc;
  logic sync_valid;
  logic sync_ready;
  packet_desc_t sync_desc;
  logic credit_out_valid;
  logic credit_out_ready;
  packet_desc_t credit_out_desc;

  logic [SOURCES-1:0] src_valid;
  flit_kind_e [SOURCES-1:0] src_kind;
  logic [SOURCES-1:0][FLIT_W-1:0] src_data;
  logic [SOURCES-1:0] src_take;
  logic [SOURCES-1:0] src_active;

  logic [NUM_CLASSES-1:0] class_valid;
  logic [NUM_CLASSES-1:0] class_ready;
  flit_kind_e [NUM_CLASSES-1:0] class_kind;
  logic [NUM_CLASSES-1:0] class_poison;
  logic [NUM_CLASSES-1:0][FLIT_W-1:0] class_data;

  head_t back_head;
  head_t saved_back_head;
  logic back_second;
  stream_chunk_t back_chunk;
  logic credit_in_valid;
  logic notice_in_valid;
  logic [NI_EVENT_W-1:0] decerr_event;
  logic slverr_event;
  logic [NI_EVENT_W-1:0] timeout_event;

  // Time the drain bound
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_bound <= DRAIN_W'(FIXED_DRAIN);
    end else begin
      drain_bound <= DRAIN_W'(FIXED_DRAIN) +
          DRAIN_W'(cfg.probe_ttl) * (DRAIN_W'(cfg.backoff_limit) + DRAIN_W'(12));
    end
  end

  // Take the stream settings
  // A receive timeout of 0 selects the drain bound.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recv_bound <= DRAIN_W'(FIXED_DRAIN);
      credits <= LEN_W'(CHANNEL_SEGMENTS);
    end else begin
      recv_bound <= (recv_timeout == '0) ? drain_bound : DRAIN_W'(recv_timeout);
      credits <= credit_limit;
    end
  end

  // Time the silence that ends an open message
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_bound <= (DRAIN_W + 1)'(FIXED_DRAIN);
    end else begin
      quiet_bound <= (DRAIN_W + 1)'(recv_bound) + (DRAIN_W + 1)'(cfg.ni_timeout);
    end
  end

  // Sender
  lnc_axis_ni_send #(
      .FLIT_W          (FLIT_W),
      .CHANNELS        (CHANNELS),
      .SEGMENT_FLITS   (SEGMENT_FLITS),
      .CHANNEL_SEGMENTS(CHANNEL_SEGMENTS)
  ) u_send (
      .clk               (clk),
      .rst_n             (rst_n),
      .tile_up           (tile_up),
      .tile_dead         (tile_dead),
      .ni_timeout        (cfg.ni_timeout),
      .drain_bound       (drain_bound),
      .segment_len       (segment_len),
      .credit_limit      (credits),
      .beat_valid        (send_valid),
      .beat_ready        (send_ready),
      .beat              (send_beat),
      .credit_valid      (credit_in_valid),
      .credit_src        (back_head.src),
      .credit_channel    (TID_W'(back_head.ret.tag)),
      .credit_gen        (back_chunk.gen),
      .credit_epoch      (back_head.ret.epoch),
      .credit_total      (back_chunk.seq),
      .notice_valid      (notice_in_valid),
      .notice_channel    (TID_W'(back_head.ret.tag)),
      .notice_epoch      (back_head.ret.epoch),
      .notice_gen        (head_generation(back_head)),
      .notice_slot       ({back_head.ret.write, back_head.ret.tag[TID_W+:2]}),
      .notice_sync       (back_head.msg == MSG_STREAM_SYNC),
      .notice_resp       (back_head.resp),
      .unit_valid        (unit_valid),
      .unit_ready        (unit_ready),
      .unit_data         (unit_data),
      .desc_valid        (desc_valid),
      .desc_ready        (desc_ready),
      .desc              (desc),
      .sync_valid        (sync_valid),
      .sync_ready        (sync_ready),
      .sync_desc         (sync_desc),
      .epoch             (),
      .decerr_event      (decerr_event),
      .slverr_event      (slverr_event),
      .sent_event        (status_sent),
      .notice_event      (status_notice),
      .status_credits    (status_credits),
      .status_seq        (status_send_seq),
      .status_unreachable(status_unreachable)
  );

  // Receiver
  lnc_axis_ni_recv #(
      .FLIT_W          (FLIT_W),
      .CHANNELS        (CHANNELS),
      .SEGMENT_FLITS   (SEGMENT_FLITS),
      .CHANNEL_SEGMENTS(CHANNEL_SEGMENTS)
  ) u_recv (
      .clk          (clk),
      .rst_n        (rst_n),
      .tile_up      (tile_up),
      .timeout      (recv_bound),
      .quiet_timeout(quiet_bound),
      .in_valid     (class_valid[0]),
      .in_ready     (class_ready[0]),
      .in_kind      (class_kind[0]),
      .in_poison    (class_poison[0]),
      .in_data      (class_data[0]),
      .out_valid    (recv_valid),
      .out_ready    (recv_ready),
      .out_beat     (recv_beat),
      .credit_valid (credit_out_valid),
      .credit_ready (credit_out_ready),
      .credit_desc  (credit_out_desc),
      .timeout_event(timeout_event),
      .skip_event   (status_skipped),
      .drop_event   (status_dropped),
      .status_seq   (status_recv_seq),
      .status_gap   (status_gap)
  );

  // Packet builder
  lnc_axis_ni_pack #(
      .FLIT_W(FLIT_W)
  ) u_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .tile        (tile),
      .desc_valid  (desc_valid),
      .desc_ready  (desc_ready),
      .desc        (desc),
      .unit_valid  (unit_valid),
      .unit_ready  (unit_ready),
      .unit_data   (unit_data),
      .sync_valid  (sync_valid),
      .sync_ready  (sync_ready),
      .sync_desc   (sync_desc),
      .credit_valid(credit_out_valid),
      .credit_ready(credit_out_ready),
      .credit_desc (credit_out_desc),
      .src_valid   (src_valid),
      .src_kind    (src_kind),
      .src_data    (src_data),
      .src_take    (src_take)
  );

  // Injection into the local port
  // Segments are whole before their head is sent, so no source ever needs a
  // poisoned tail.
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
      .src_abort    ('0),
      .src_take     (src_take),
      .src_active   (src_active),
      .inject       (inject),
      .inject_credit(inject_credit)
  );

  // Ejection from the local port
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

  // Sink class 1: credits and notices
  assign class_ready[1] = 1'b1;
  assign back_head = head_t'((C == 1 && back_second) ? saved_back_head :
                             class_data[1][CHUNK_W-1:0]);
  assign back_chunk = stream_chunk_t'(class_data[1][STREAM_CHUNK*CHUNK_W+:CHUNK_W]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      back_second <= 1'b0;
      saved_back_head <= '0;
    end else if (class_valid[1]) begin
      if (is_tail(class_kind[1])) begin
        back_second <= 1'b0;
      end else if (is_head(class_kind[1])) begin
        back_second <= (C == 1) && !class_poison[1];
        saved_back_head <= class_data[1][CHUNK_W-1:0];
      end else begin
        back_second <= 1'b0;
      end
    end
  end

  always_comb begin
    credit_in_valid = 1'b0;
    notice_in_valid = 1'b0;
    if (class_valid[1] && !class_poison[1]) begin
      if (C == 1) begin
        credit_in_valid = back_second && is_tail(class_kind[1]) && (back_head.ptype == PKT_DATA) &&
            (back_head.msg == MSG_STREAM_CREDIT);
      end else begin
        credit_in_valid = (class_kind[1] == FLIT_SINGLE) && (back_head.ptype == PKT_DATA) &&
            (back_head.msg == MSG_STREAM_CREDIT);
      end
      notice_in_valid = (class_kind[1] == FLIT_SINGLE) && (back_head.ptype == PKT_NOTICE) &&
          ((back_head.msg == MSG_STREAM_DATA) || (back_head.msg == MSG_STREAM_SYNC));
    end
  end

  // Events
  always_comb begin
    events = '0;
    events.decerr = decerr_event;
    events.slverr = NI_EVENT_W'(slverr_event);
    events.timeout = timeout_event;
  end

endmodule
