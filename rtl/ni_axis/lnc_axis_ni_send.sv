// Stream sender

module lnc_axis_ni_send #(
    parameter int FLIT_W = 256,
    parameter int CHANNELS = 4,
    parameter int SEGMENT_FLITS = 4,
    parameter int CHANNEL_SEGMENTS = 4,
    localparam int UNIT_W = lnc_axis_ni_pkg::unit_width(FLIT_W),
    localparam int LEN_W = lnc_axis_ni_pkg::LEN_W,
    localparam int SEQ_W = lnc_axis_ni_pkg::SEQUENCE_W,
    localparam int GEN_W = lnc_axis_ni_pkg::GEN_W,
    localparam int SLOT_W = lnc_axis_ni_pkg::MSG_SLOT_W,
    localparam int TID_W = lnc_axis_ni_pkg::TID_W,
    localparam int DRAIN_W = lnc_ni_pkg::DRAIN_W,
    localparam int EPOCH_W = lnc_pkg::EPOCH_W
) (
    input logic               clk,
    input logic               rst_n,
    input logic               tile_up,
    input logic               tile_dead,
    input logic [       15:0] ni_timeout,
    input logic [DRAIN_W-1:0] drain_bound,
    input logic [  LEN_W-1:0] segment_len,
    input logic [  LEN_W-1:0] credit_limit,

    // Beats from the tile crossing
    input  logic                      beat_valid,
    output logic                      beat_ready,
    input  lnc_axis_ni_pkg::in_beat_t beat,

    // Credit packets and error notices
    input logic                          credit_valid,
    input lnc_pkg::coord_t               credit_src,
    input logic            [  TID_W-1:0] credit_channel,
    input logic            [  GEN_W-1:0] credit_gen,
    input logic            [EPOCH_W-1:0] credit_epoch,
    input logic            [  SEQ_W-1:0] credit_total,
    input logic                          notice_valid,
    input logic            [  TID_W-1:0] notice_channel,
    input logic            [EPOCH_W-1:0] notice_epoch,
    input logic            [  GEN_W-1:0] notice_gen,
    input logic            [ SLOT_W-1:0] notice_slot,
    input logic                          notice_sync,
    input lnc_pkg::resp_e                notice_resp,

    // Segments and syncs to inject
    output logic                                       unit_valid,
    input  logic                                       unit_ready,
    output logic                          [UNIT_W-1:0] unit_data,
    output logic                                       desc_valid,
    input  logic                                       desc_ready,
    output lnc_axis_ni_pkg::packet_desc_t              desc,
    output logic                                       sync_valid,
    input  logic                                       sync_ready,
    output lnc_axis_ni_pkg::packet_desc_t              sync_desc,

    // Events and status
    output logic [ EPOCH_W-1:0]            epoch,
    output logic [lnc_pkg::NI_EVENT_W-1:0] decerr_event,
    output logic                           slverr_event,
    output logic [CHANNELS-1:0]            sent_event,
    output logic [CHANNELS-1:0]            notice_event,
    output logic [CHANNELS-1:0][LEN_W-1:0] status_credits,
    output logic [CHANNELS-1:0][SEQ_W-1:0] status_seq,
    output logic [CHANNELS-1:0]            status_unreachable
);

  import lnc_pkg::*;
  import lnc_axis_ni_pkg::*;

  localparam int UNIT_DEPTH = 2 * SEGMENT_FLITS;
  localparam int UNIT_COUNT_W = $clog2(UNIT_DEPTH + 1);
  localparam int DESC_DEPTH = 2;
  localparam int DESC_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int CH_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int IDLE_W = $clog2(FLUSH_IDLE + 1);
  localparam int DECERR_ADD_W = $clog2(CHANNELS + 3);
  localparam int SLOT_INDEX_W = $clog2(MSG_SLOTS);

  if (DECERR_ADD_W > NI_EVENT_W) begin : g_decerr_width_error
    $error("CHANNELS is too large for the NI's event count");
  end

  // Channel table
  coord_t dest[CHANNELS];
  logic [CHANNELS-1:0] dest_valid;
  logic [GEN_W-1:0] gen[CHANNELS];
  logic [SEQ_W-1:0] seq[CHANNELS];
  logic [SEQ_W-1:0] acked[CHANNELS];
  logic [CHANNELS-1:0] in_msg;
  logic [CHANNELS-1:0] drop_msg;
  logic [CHANNELS-1:0] unreachable;
  logic [CHANNELS-1:0] probed;
  logic [CHANNELS-1:0] probe_start;
  logic [CHANNELS-1:0] closed_last;
  logic [CHANNELS-1:0] route_lost;
  logic [CHANNELS-1:0] settled;

  // Message slots
  logic [SLOT_INDEX_W-1:0] slot_next[CHANNELS];
  logic [SLOT_INDEX_W-1:0] open_slot_index;
  logic [MSG_SLOTS-1:0] slot_used[CHANNELS];
  logic [MSG_SLOTS-1:0] slot_counted[CHANNELS];
  logic [SEQ_W-1:0] slot_start[CHANNELS][MSG_SLOTS];
  logic [GEN_W-1:0] slot_gen[CHANNELS][MSG_SLOTS];
  logic [CHANNELS-1:0] slot_current;
  logic [CHANNELS-1:0] slot_free;

  // Open segment
  logic open;
  logic [CH_W-1:0] open_ch;
  logic [SEQ_W-1:0] open_seq;
  logic open_first;
  logic [EPOCH_W-1:0] open_epoch;
  logic [LEN_W-1:0] open_len;
  logic [LEN_W-1:0] open_units;
  logic [IDLE_W-1:0] idle;

  // Tile reset
  logic tile_up_q;
  logic restarting;
  logic [DRAIN_W-1:0] restart_count;

  // Decisions on the front beat
  logic id_ok;
  logic [CH_W-1:0] c;
  logic msg_start;
  logic [LEN_W-1:0] limit;
  logic [CHANNELS-1:0] channel_credit;
  logic has_credit;
  logic open_credit;
  logic close_ok_last;
  logic close_ok;
  logic would_end;
  logic dest_change;
  logic take_drop;
  logic take_seg;
  logic act_open;
  logic act_close;
  logic act_switch;
  logic act_retry;
  logic count_drop;
  logic flush;
  logic seg_end;
  logic unit_push;
  logic unit_full;
  logic [UNIT_COUNT_W-1:0] unit_count;
  logic [DESC_COUNT_W-1:0] desc_count;
  logic desc_in_ready;
  logic desc_push;
  packet_desc_t desc_in;
  logic notice_ok;
  logic notice_current;
  logic credit_ok;
  logic credit_take;
  logic [CH_W-1:0] notice_ch;
  logic [CH_W-1:0] credit_ch;
  logic [CH_W-1:0] sync_ch;
  logic notice_counts;
  logic notice_decerr;
  logic [CH_W-1:0] close_ch;
  logic close_marked;
  logic slot_assign;
  logic [CHANNELS-1:0] msg_open_next;
  logic [CHANNELS-1:0] mark;
  logic [CHANNELS-1:0] mark_drop;
  logic [CHANNELS-1:0] mark_count;
  logic count_drop_q;
  logic notice_counts_q;
  logic [CHANNELS-1:0] mark_count_q;
  logic [DECERR_ADD_W-1:0] decerr_add;

  // Read the front beat
  assign id_ok = (int'(beat.id) < CHANNELS);
  assign c = CH_W'(beat.id);
  assign msg_start = !in_msg[c];
  // Keep the credit count within the receive buffer
  assign limit = (credit_limit == '0 || int'(credit_limit) > CHANNEL_SEGMENTS) ?
      LEN_W'(CHANNEL_SEGMENTS) : credit_limit;

  // Judge the credit of every channel before the beat's channel is known
  // The front beat's ID comes late from the crossing, so it only picks a
  // result that registers alone decide.
  always_comb begin
    for (int i = 0; i < CHANNELS; i++) begin
      channel_credit[i] = (SEQ_W'(seq[i] - acked[i]) < SEQ_W'(limit));
    end
  end

  assign has_credit = channel_credit[c];
  assign would_end = beat.last || (unit_full &&
      (open ? open_units : '0) + LEN_W'(1) >= (open ? open_len : segment_len));

  // Check the credit of the open segment at its close
  // A segment is opened and filled before its credit returns, so the credit
  // loop does not include the fill time. A segment of an unreachable channel,
  // or one left open by a tile reset, is closed without a credit, because its
  // credits may never return.
  assign open_credit = (SEQ_W'(seq[open_ch] - acked[open_ch]) <= SEQ_W'(limit));
  assign close_ok_last = open_credit || unreachable[open_ch] || restarting;
  assign close_ok = close_ok_last && (!open_first || slot_free[open_ch] || unreachable[open_ch] ||
                                      restarting);
  assign dest_change = (beat.dest != dest[c]);

  // Choose one action per cycle
  always_comb begin
    take_drop = 1'b0;
    take_seg = 1'b0;
    act_open = 1'b0;
    act_close = 1'b0;
    act_switch = 1'b0;
    act_retry = 1'b0;
    count_drop = 1'b0;
    flush = open && (idle >= IDLE_W'(FLUSH_IDLE)) && close_ok;
    if (beat_valid && !restarting) begin
      if (tile_dead || !id_ok) begin
        take_drop  = 1'b1;
        count_drop = beat.last;
      end else if (drop_msg[c]) begin
        take_drop = 1'b1;
      end else if (open && (open_ch != c || msg_start)) begin
        act_close = close_ok;
      end else if (unreachable[c] && msg_start) begin
        // Drop at full rate while marked
        if (dest_change) begin
          act_retry = 1'b1;
        end else begin
          take_drop  = 1'b1;
          count_drop = 1'b1;
        end
      end else if (open) begin
        take_seg = (beat.last ? close_ok_last : close_ok) || !would_end;
      end else if (msg_start && (!dest_valid[c] || beat.dest != dest[c])) begin
        act_switch = settled[c];
      end else if (((has_credit && (beat.last || !msg_start || slot_free[c])) || !would_end) &&
                   (int'(unit_count) + int'(segment_len) <= UNIT_DEPTH) &&
                   (int'(desc_count) < DESC_DEPTH)) begin
        act_open = 1'b1;
        take_seg = 1'b1;
      end
    end
    if (flush && !take_seg && !act_close) begin
      act_close = 1'b1;
    end
  end

  assign beat_ready = take_drop || take_seg;

  // Fill units and queue them
  assign seg_end = take_seg && would_end;

  lnc_axis_ni_send_unit #(
      .FLIT_W       (FLIT_W),
      .SEGMENT_FLITS(SEGMENT_FLITS)
  ) u_unit (
      .clk        (clk),
      .rst_n      (rst_n),
      .take       (take_seg),
      .data       (beat.data),
      .keep       (beat.keep),
      .last       (beat.last),
      .segment_end(seg_end),
      .close      (act_close),
      .full       (unit_full),
      .push       (unit_push),
      .unit_valid (unit_valid),
      .unit_ready (unit_ready),
      .unit_data  (unit_data),
      .unit_count (unit_count)
  );

  // Close the segment
  assign desc_push = seg_end || act_close;
  assign close_ch = open ? open_ch : c;
  assign close_marked = unreachable[close_ch] || restarting;

  // Take the open message's slot at the slot index width
  // Wider arithmetic would turn slot 0 minus one into 7 instead of 3.
  assign open_slot_index = slot_next[close_ch] - SLOT_INDEX_W'(1);

  always_comb begin
    desc_in = '0;
    desc_in.dst = dest[open?open_ch : c];
    desc_in.channel = TID_W'(open ? open_ch : c);
    desc_in.epoch = open ? open_epoch : epoch;
    desc_in.gen = gen[open?open_ch : c];
    desc_in.seq = open ? open_seq : seq[c];
    desc_in.first = open ? open_first : msg_start;
    desc_in.last = take_seg && beat.last;
    desc_in.unit_count = (open ? open_units : '0) + LEN_W'(unit_push);

    // Name the message for the count of its notices
    if (close_marked) begin
      desc_in.slot = SLOT_COUNTED;
    end else if (desc_in.first && desc_in.last) begin
      desc_in.slot = SLOT_SINGLE;
    end else if (desc_in.first) begin
      desc_in.slot = SLOT_W'(slot_next[close_ch]);
    end else begin
      desc_in.slot = SLOT_W'(open_slot_index);
    end
  end

  assign slot_assign = desc_push && desc_in.first && !desc_in.last && !close_marked;

  // Reuse a slot only when its last message has no segment out
  // Slots are taken in turn, so the message of the next slot started after
  // every segment of the old one.
  always_comb begin
    for (int i = 0; i < CHANNELS; i++) begin
      logic [SLOT_INDEX_W-1:0] after;
      after = slot_next[i] + SLOT_INDEX_W'(1);
      slot_free[i] = !slot_used[i][slot_next[i]] ||
          (SEQ_W'(acked[i] - slot_start[i][after]) <= SEQ_W'(seq[i] - slot_start[i][after]));
    end
  end

  lnc_axi_ni_fifo #(
      .WIDTH($bits(packet_desc_t)),
      .DEPTH   (DESC_DEPTH),
      .RESERVED(1'b1)
  ) u_descs (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (desc_push),
      .in_ready (desc_in_ready),
      .in_data  (desc_in),
      .out_valid(desc_valid),
      .out_ready(desc_ready),
      .out_data (desc),
      .count    (desc_count)
  );

  // Track the open segment
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      open_ch <= '0;
      open_seq <= '0;
      open_first <= 1'b0;
      open_epoch <= '0;
      open_len <= '0;
      open_units <= '0;
      idle <= '0;
    end else begin
      if (take_seg) begin
        idle <= '0;
      end else if (open && idle < IDLE_W'(FLUSH_IDLE)) begin
        idle <= idle + IDLE_W'(1);
      end
      if (act_open) begin
        open <= 1'b1;
        open_ch <= c;
        open_seq <= seq[c];
        open_first <= msg_start;
        open_epoch <= epoch;
        open_len <= segment_len;
        open_units <= LEN_W'(unit_push);
      end else if (unit_push) begin
        open_units <= open_units + LEN_W'(1);
      end
      if (desc_push) begin
        open <= 1'b0;
        idle <= '0;
      end
    end
  end

  // Take notices and credit packets
  assign notice_ch = CH_W'(notice_channel);
  assign credit_ch = CH_W'(credit_channel);
  assign notice_ok = notice_valid && (int'(notice_channel) < CHANNELS) && (notice_epoch == epoch) &&
      !restarting;
  assign credit_ok = credit_valid && (int'(credit_channel) < CHANNELS) &&
      (credit_epoch == epoch) && (credit_gen == gen[credit_ch]) &&
      (credit_src == dest[credit_ch]) && dest_valid[credit_ch] &&
      ((credit_total - acked[credit_ch]) <= (seq[credit_ch] - acked[credit_ch]));

  // Judge a notice against the channel's generation
  // A notice of an older generation names a segment or sync sent before the
  // channel moved on, so it only counts its message and never marks the
  // channel. A notice in the cycle of a move is of the generation left.
  assign notice_current = notice_ok && (notice_gen == gen[notice_ch]) &&
      !((act_switch || act_retry) && notice_ch == c);

  // Take a credit unless the channel restarts in this cycle
  // A credit of the generation a probe started answers the probe, so the
  // route is back.
  assign credit_take = credit_ok && !((act_switch || act_retry) && credit_ch == c) &&
      !(probe_start[credit_ch] && !probed[credit_ch]);

  // Restart after a tile reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_up_q <= 1'b0;
      restarting <= 1'b0;
      restart_count <= '0;
      epoch <= '0;
    end else begin
      tile_up_q <= tile_up;
      if (tile_up_q && !tile_up) begin
        epoch <= epoch + EPOCH_W'(1);
        restarting <= 1'b1;
        restart_count <= drain_bound;
      end else if (restarting) begin
        if (restart_count == '0) begin
          restarting <= 1'b0;
        end else begin
          restart_count <= restart_count - DRAIN_W'(1);
        end
      end
    end
  end

  // Send syncs, time their answers and probe marked channels
  always_comb begin
    for (int i = 0; i < CHANNELS; i++) begin
      settled[i] = (seq[i] == acked[i]);
    end
  end

  lnc_axis_ni_send_sync #(
      .CHANNELS(CHANNELS)
  ) u_sync (
      .clk          (clk),
      .rst_n        (rst_n),
      .ni_timeout   (ni_timeout),
      .drain_bound  (drain_bound),
      .restarting   (restarting),
      .restart_done (restarting && restart_count == '0),
      .settled      (settled),
      .in_msg       (in_msg),
      .segment_open (open ? CHANNELS'(1) << open_ch : '0),
      .opened       (act_open ? CHANNELS'(1) << c : '0),
      .renewed      ((act_switch || act_retry) ? CHANNELS'(1) << c : '0),
      .retried      (act_retry ? CHANNELS'(1) << c : '0),
      .credit_seen  (credit_ok ? CHANNELS'(1) << credit_ch : '0),
      .credit_taken (credit_take ? CHANNELS'(1) << credit_ch : '0),
      .notice_seen  (notice_ok ? CHANNELS'(1) << notice_ch : '0),
      .notice_decerr(notice_decerr ? CHANNELS'(1) << notice_ch : '0),
      .sync_valid   (sync_valid),
      .sync_ready   (sync_ready),
      .sync_channel (sync_ch),
      .unreachable  (unreachable),
      .route_lost   (route_lost),
      .probe_start  (probe_start),
      .probed       (probed)
  );

  always_comb begin
    sync_desc = '0;
    sync_desc.dst = dest[sync_ch];
    sync_desc.channel = TID_W'(sync_ch);
    sync_desc.epoch = epoch;
    sync_desc.gen = gen[sync_ch];
    sync_desc.seq = seq[sync_ch] - SEQ_W'(open && (open_ch == sync_ch));
    sync_desc.last = closed_last[sync_ch];
  end

  // Update the channel table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dest_valid <= '0;
      closed_last <= '1;
      in_msg <= '0;
      drop_msg <= '0;
      slot_current <= '0;
      for (int i = 0; i < CHANNELS; i++) begin
        slot_next[i] <= '0;
        slot_used[i] <= '0;
        slot_counted[i] <= '0;
        for (int k = 0; k < MSG_SLOTS; k++) begin
          slot_start[i][k] <= '0;
          slot_gen[i][k]   <= '0;
        end
        dest[i] <= '0;
        gen[i] <= '0;
        seq[i] <= '0;
        acked[i] <= '0;
      end
    end else if (restarting && restart_count == '0) begin
      closed_last <= '1;
      in_msg <= '0;
      drop_msg <= '0;
      slot_current <= '0;
      for (int i = 0; i < CHANNELS; i++) begin
        slot_used[i] <= '0;
        seq[i] <= '0;
        acked[i] <= '0;
      end
    end else begin
      // Beat actions
      if (take_seg) begin
        in_msg[c] <= !beat.last;
        if (beat.last) begin
          slot_current[c] <= 1'b0;
        end
      end
      if (take_drop && id_ok && !tile_dead) begin
        drop_msg[c] <= !beat.last;
      end
      if (act_open) begin
        seq[c] <= seq[c] + SEQ_W'(1);
      end
      if (desc_push) begin
        closed_last[CH_W'(desc_in.channel)] <= desc_in.last;
      end
      if (slot_assign) begin
        slot_next[close_ch] <= slot_next[close_ch] + SLOT_INDEX_W'(1);
        slot_used[close_ch][slot_next[close_ch]] <= 1'b1;
        slot_start[close_ch][slot_next[close_ch]] <= desc_in.seq;
        slot_gen[close_ch][slot_next[close_ch]] <= desc_in.gen;
        slot_current[close_ch] <= 1'b1;
      end
      if (act_switch || act_retry) begin
        closed_last[c] <= 1'b1;
        dest[c] <= beat.dest;
        dest_valid[c] <= 1'b1;
        gen[c] <= gen[c] + GEN_W'(1);
        seq[c] <= '0;
        acked[c] <= '0;
        slot_used[c] <= '0;
        slot_current[c] <= 1'b0;
      end

      // Credits and notices
      if (credit_take) begin
        acked[credit_ch] <= credit_total;
      end
      if (notice_counts && notice_slot < SLOT_W'(MSG_SLOTS)) begin
        slot_counted[notice_ch][SLOT_INDEX_W'(notice_slot)] <= 1'b1;
      end

      // Drop the rest of a message in progress at a mark
      for (int i = 0; i < CHANNELS; i++) begin
        if (mark_drop[i]) begin
          drop_msg[i] <= 1'b1;
          in_msg[i] <= 1'b0;
          slot_current[i] <= 1'b0;
          if (slot_current[i]) begin
            slot_counted[i][slot_next[i]-SLOT_INDEX_W'(1)] <= 1'b1;
          end
        end
      end
      if (slot_assign) begin
        slot_counted[close_ch][slot_next[close_ch]] <= mark_drop[close_ch];
      end

      // Start a new generation with full credits at the first probe
      for (int i = 0; i < CHANNELS; i++) begin
        if (probe_start[i] && !probed[i]) begin
          gen[i] <= gen[i] + GEN_W'(1);
          seq[i] <= '0;
          acked[i] <= '0;
          closed_last[i] <= 1'b1;
          slot_used[i] <= '0;
        end
      end
    end
  end

  // Count DECERR once per message
  // A notice of a message's only segment counts. A message of several
  // segments holds a slot, and the first notice naming the slot and its
  // generation counts it. A mark that drops the rest of a message in progress
  // counts that message at once, unless a notice has named its slot, and the
  // segments it still sends name no slot.
  assign notice_decerr = notice_current && (notice_resp == RESP_DECERR);
  assign notice_counts = notice_ok && (notice_resp == RESP_DECERR) && !notice_sync &&
      ((notice_slot == SLOT_SINGLE) ||
       ((notice_slot < SLOT_W'(MSG_SLOTS)) &&
        (slot_gen[notice_ch][SLOT_INDEX_W'(notice_slot)] == notice_gen) &&
        !slot_counted[notice_ch][SLOT_INDEX_W'(notice_slot)]));

  always_comb begin
    for (int i = 0; i < CHANNELS; i++) begin
      logic [SLOT_INDEX_W-1:0] current;
      current = slot_next[i] - SLOT_INDEX_W'(1);
      msg_open_next[i] = (take_seg && c == CH_W'(i)) ? !beat.last : in_msg[i];
      mark[i] = (notice_decerr && notice_ch == CH_W'(i)) || route_lost[i];
      mark_drop[i] = mark[i] && msg_open_next[i];
      mark_count[i] = mark_drop[i] && (!slot_current[i] ||
          (!slot_counted[i][current] &&
           !(notice_decerr && !notice_sync && notice_slot == SLOT_W'(current))));
    end
  end

  // Pass the counted messages to the counter two cycles later
  // The beat decision reaches the marks late in the cycle, so the marks are
  // registered before their count, and the count is registered again. The
  // counter takes the whole count of a cycle, up to CHANNELS + 2, so no count
  // waits.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_drop_q <= 1'b0;
      notice_counts_q <= 1'b0;
      mark_count_q <= '0;
    end else begin
      count_drop_q <= count_drop;
      notice_counts_q <= notice_counts;
      mark_count_q <= mark_count;
    end
  end

  assign decerr_add = DECERR_ADD_W'(count_drop_q) + DECERR_ADD_W'(notice_counts_q) +
      DECERR_ADD_W'($countones(
      mark_count_q
  ));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decerr_event <= '0;
      slverr_event <= 1'b0;
    end else begin
      decerr_event <= NI_EVENT_W'(decerr_add);
      slverr_event <= notice_ok && (notice_resp == RESP_SLVERR);
    end
  end

  // Flag channel events for the counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_event   <= '0;
      notice_event <= '0;
    end else begin
      for (int i = 0; i < CHANNELS; i++) begin
        sent_event[i]   <= desc_valid && desc_ready && (desc.channel == TID_W'(i));
        notice_event[i] <= notice_ok && (notice_ch == CH_W'(i));
      end
    end
  end

  // Report channel state
  always_comb begin
    for (int i = 0; i < CHANNELS; i++) begin
      status_credits[i] = (SEQ_W'(seq[i] - acked[i]) >= SEQ_W'(limit)) ? '0 :
          limit - LEN_W'(seq[i] - acked[i]);
      status_seq[i] = seq[i];
      status_unreachable[i] = unreachable[i];
    end
  end

endmodule
