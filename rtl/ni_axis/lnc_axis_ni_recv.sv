// Stream receiver

module lnc_axis_ni_recv #(
    parameter int FLIT_W = 256,
    parameter int CHANNELS = 4,
    parameter int SEGMENT_FLITS = 4,
    parameter int CHANNEL_SEGMENTS = 4,
    localparam int SEQ_W = lnc_axis_ni_pkg::SEQUENCE_W,
    localparam int DRAIN_W = lnc_ni_pkg::DRAIN_W
) (
    input logic               clk,
    input logic               rst_n,
    input logic               tile_up,
    input logic [DRAIN_W-1:0] timeout,
    input logic [  DRAIN_W:0] quiet_timeout,

    // Class 0 packets from ejection
    input  logic                             in_valid,
    output logic                             in_ready,
    input  lnc_pkg::flit_kind_e              in_kind,
    input  logic                             in_poison,
    input  logic                [FLIT_W-1:0] in_data,

    // Beats to the tile crossing
    output logic                       out_valid,
    input  logic                       out_ready,
    output lnc_axis_ni_pkg::out_beat_t out_beat,

    // Credit packets to inject
    output logic                          credit_valid,
    input  logic                          credit_ready,
    output lnc_axis_ni_pkg::packet_desc_t credit_desc,

    // Events and status
    output logic [lnc_pkg::NI_EVENT_W-1:0] timeout_event,
    output logic [CHANNELS-1:0]            skip_event,
    output logic [CHANNELS-1:0]            drop_event,
    output logic [CHANNELS-1:0][SEQ_W-1:0] status_seq,
    output logic [CHANNELS-1:0]            status_gap
);

  import lnc_pkg::*;
  import lnc_ni_pkg::is_head;
  import lnc_ni_pkg::is_tail;
  import lnc_axis_ni_pkg::*;

  localparam int C = chunks_per_flit(FLIT_W);
  // Place of the stream chunk, beside the head or first in the second flit
  localparam int STREAM_CHUNK = (C > 1) ? 1 : 0;
  localparam int UNIT_W = unit_width(FLIT_W);
  localparam int CH_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;
  localparam int PLACES = pow2_ceil(CHANNEL_SEGMENTS);
  localparam int SLOT_W = (PLACES > 1) ? $clog2(PLACES) : 1;
  localparam int UNITS = pow2_ceil(SEGMENT_FLITS);
  localparam int DEPTH = CHANNELS * PLACES * UNITS;
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef enum logic [2:0] {
    PARSE_HEAD,
    PARSE_CHUNK,
    PARSE_SIDEBAND,
    PARSE_UNIT,
    PARSE_DROP
  } parse_e;

  // Channel state
  logic [CHANNELS-1:0] key_valid;
  coord_t key_src[CHANNELS];
  logic [EPOCH_W-1:0] key_epoch[CHANNELS];
  logic [GEN_W-1:0] key_gen[CHANNELS];
  logic [SEQ_W-1:0] head_seq[CHANNELS];
  logic [SEQ_W-1:0] known[CHANNELS];
  logic [CHANNELS-1:0] known_last;
  logic [SEQ_W-1:0] total[CHANNELS];
  logic [PLACES-1:0] slot_valid[CHANNELS];
  logic [PLACES-1:0] slot_first[CHANNELS];
  logic [PLACES-1:0] slot_last[CHANNELS];
  logic [LEN_W-1:0] slot_units[CHANNELS][PLACES];
  logic [MSG_SLOT_W-1:0] slot_msg[CHANNELS][PLACES];
  logic [MSG_SLOT_W-1:0] open_slot[CHANNELS];
  logic [CHANNELS-1:0] in_msg;
  logic [CHANNELS-1:0] lost;
  logic [CHANNELS-1:0] discard;
  logic [CHANNELS-1:0] cut;
  logic [CHANNELS-1:0] need_end;
  logic [CHANNELS-1:0] pend_valid;
  logic [SEQ_W-1:0] pend_seq[CHANNELS];
  logic [CHANNELS-1:0] pend_merge;
  logic [DRAIN_W:0] quiet_timer[CHANNELS];
  logic [CHANNELS-1:0] quiet;
  logic [CHANNELS-1:0] heard;
  logic [CHANNELS-1:0] quiet_end;
  coord_t end_src[CHANNELS];
  logic [CHANNELS-1:0] credit_req;
  logic [DRAIN_W-1:0] timer[CHANNELS];
  logic [CHANNELS-1:0] gap;
  logic [CHANNELS-1:0] skip_due;
  logic [CHANNELS-1:0] skip;
  logic [CHANNELS-1:0] close;
  logic [CHANNELS-1:0] head_ready;
  logic [CHANNELS-1:0] candidate;
  logic [CHANNELS-1:0] grant;
  logic [CHANNELS-1:0] credit_grant;

  // Parser
  parse_e parse;
  logic [CHUNK_W-1:0] saved_head;
  logic [CHUNK_W-1:0] saved_sideband;
  head_t hdr_head;
  stream_chunk_t hdr_chunk;
  logic hdr_now;
  logic [CH_W-1:0] hdr_ch;
  logic hdr_ch_ok;
  logic hdr_stream;
  logic hdr_match;
  logic [SEQ_W-1:0] hdr_base;
  logic [SEQ_W-1:0] hdr_rel;
  logic hdr_stall;
  logic hdr_reset;
  logic hdr_data_ok;
  logic hdr_sync;
  logic hdr_drop;
  logic hdr_pend;
  logic [MSG_SLOT_W-1:0] hdr_slot;
  logic [CH_W-1:0] wr_ch;
  logic [SEQ_W-1:0] wr_seq;
  logic wr_first;
  logic wr_last;
  logic [MSG_SLOT_W-1:0] wr_slot;
  logic wr_poison;
  logic [LEN_W-1:0] wr_units;
  logic unit_write;
  logic [UNIT_W-1:0] unit_word;
  logic [ADDR_W-1:0] wr_addr;
  logic seg_done;
  logic seg_whole;
  logic seg_keep;
  logic seg_late;
  logic [CHANNELS-1:0] arrival_drop;
  logic [SEQ_W-1:0] done_rel;
  logic [SEQ_W-1:0] sync_rel;

  // Delivery
  logic deliver_busy;
  logic [CH_W-1:0] dch;
  logic [CH_W-1:0] pick;
  logic [SLOT_W-1:0] pick_slot;
  logic [SLOT_W-1:0] d_slot;
  logic d_last;
  logic d_drop;
  logic rd_en;
  logic [LEN_W-1:0] rd_unit;
  logic [ADDR_W-1:0] rd_addr;
  logic [UNIT_W-1:0] rd_data;
  logic seg_delivered;
  logic start;
  logic start_other;
  logic start_end;
  logic start_drop;

  // RAM address of a unit
  function automatic logic [ADDR_W-1:0] unit_addr(logic [CH_W-1:0] ch, logic [SLOT_W-1:0] slot,
                                                  logic [LEN_W-1:0] unit);
    return ADDR_W'((int'(ch) * PLACES + int'(slot)) * UNITS + int'(unit));
  endfunction

  // Decode the header
  assign hdr_head = head_t'((C == 1) ? saved_head : in_data[CHUNK_W-1:0]);
  assign hdr_chunk = stream_chunk_t'(in_data[STREAM_CHUNK*CHUNK_W+:CHUNK_W]);
  assign hdr_now = in_valid && (((C > 1) && parse == PARSE_HEAD) ||
                                ((C == 1) && parse == PARSE_CHUNK));
  assign hdr_ch = CH_W'(hdr_head.ret.tag[TID_W-1:0]);
  assign hdr_ch_ok = (int'(hdr_head.ret.tag[TID_W-1:0]) < CHANNELS);
  assign hdr_slot = MSG_SLOT_W'({hdr_head.ret.write, hdr_head.ret.tag[TID_W+:MSG_SLOT_W-1]});
  assign hdr_stream = (hdr_head.ptype == PKT_DATA) &&
      ((hdr_head.msg == MSG_STREAM_DATA) || (hdr_head.msg == MSG_STREAM_SYNC));
  assign hdr_match = key_valid[hdr_ch] && (key_src[hdr_ch] == hdr_head.src) &&
      (key_epoch[hdr_ch] == hdr_head.ret.epoch) && (key_gen[hdr_ch] == hdr_chunk.gen);
  assign hdr_base = hdr_match ? head_seq[hdr_ch] : '0;
  assign hdr_rel = hdr_chunk.seq - hdr_base;
  assign hdr_stall = hdr_now && hdr_ch_ok && hdr_stream && !hdr_match && !in_poison &&
      deliver_busy && (dch == hdr_ch);
  assign hdr_reset = hdr_now && hdr_ch_ok && hdr_stream && !hdr_match && !in_poison && !hdr_stall;
  assign hdr_data_ok = hdr_now && hdr_ch_ok && hdr_stream && !in_poison && !hdr_stall &&
      (hdr_head.msg == MSG_STREAM_DATA) && !is_tail(
      in_kind
  ) && (hdr_rel < SEQ_W'(CHANNEL_SEGMENTS)) &&
      !(hdr_match && slot_valid[hdr_ch][SLOT_W'(hdr_chunk.seq)]);
  assign hdr_sync = hdr_now && hdr_ch_ok && hdr_stream && !in_poison && !hdr_stall &&
      (hdr_head.msg == MSG_STREAM_SYNC);

  // Find segments with no place, and the one just past the window
  // Only a segment closed without a credit can be just past the window, so
  // it is taken as a lost segment once the window reaches it.
  assign hdr_drop = hdr_now && hdr_ch_ok && hdr_stream && !in_poison && !hdr_stall &&
      (hdr_head.msg == MSG_STREAM_DATA) && !hdr_data_ok;
  assign hdr_pend = hdr_drop && !is_tail(in_kind) && (hdr_rel == SEQ_W'(CHANNEL_SEGMENTS));

  assign in_ready = !hdr_stall;

  // Walk through packets
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parse <= PARSE_HEAD;
      saved_head <= '0;
      saved_sideband <= '0;
      wr_ch <= '0;
      wr_seq <= '0;
      wr_first <= 1'b0;
      wr_last <= 1'b0;
      wr_slot <= '0;
      wr_poison <= 1'b0;
      wr_units <= '0;
    end else if (in_valid && in_ready) begin
      if (hdr_now) begin
        wr_ch <= hdr_ch;
        wr_seq <= hdr_chunk.seq;
        wr_first <= hdr_chunk.first;
        wr_last <= hdr_chunk.last;
        wr_slot <= hdr_slot;
        wr_poison <= 1'b0;
        wr_units <= '0;
        if (is_tail(in_kind)) begin
          parse <= PARSE_HEAD;
        end else if (hdr_data_ok) begin
          parse <= (C == 1) ? PARSE_SIDEBAND : PARSE_UNIT;
        end else begin
          parse <= PARSE_DROP;
        end
      end else begin
        case (parse)
          PARSE_HEAD: begin
            saved_head <= in_data[CHUNK_W-1:0];
            if (is_tail(in_kind)) begin
              parse <= PARSE_HEAD;
            end else if (in_poison || !is_head(in_kind)) begin
              parse <= PARSE_DROP;
            end else begin
              parse <= PARSE_CHUNK;
            end
          end
          PARSE_SIDEBAND: begin
            saved_sideband <= in_data[CHUNK_W-1:0];
            wr_poison <= wr_poison || in_poison;
            parse <= is_tail(in_kind) ? PARSE_HEAD : PARSE_UNIT;
          end
          PARSE_UNIT: begin
            wr_poison <= wr_poison || in_poison;
            wr_units  <= wr_units + LEN_W'(1);
            if (is_tail(in_kind)) begin
              parse <= PARSE_HEAD;
            end else begin
              parse <= (C == 1) ? PARSE_SIDEBAND : PARSE_UNIT;
            end
          end
          default: begin
            if (is_tail(in_kind)) begin
              parse <= PARSE_HEAD;
            end
          end
        endcase
      end
    end
  end

  // Write units into the buffer
  assign unit_write = in_valid && (parse == PARSE_UNIT) && (int'(wr_units) < SEGMENT_FLITS);
  assign unit_word = (C == 1) ? UNIT_W'({in_data[CHUNK_W-1:0], saved_sideband}) : UNIT_W'(in_data);
  assign wr_addr = unit_addr(wr_ch, SLOT_W'(wr_seq), wr_units);

  lnc_ram_1r1w #(
      .WIDTH(UNIT_W),
      .DEPTH(DEPTH)
  ) u_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (unit_write),
      .wr_addr(wr_addr),
      .wr_data(unit_word),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Finish a segment at its tail
  // A segment whose number is skipped in this cycle is dropped, because its
  // place then stands for the segment CHANNEL_SEGMENTS later.
  assign seg_done = in_valid && (parse == PARSE_UNIT) && is_tail(in_kind);
  assign seg_whole = seg_done && !wr_poison && !in_poison && (int'(wr_units) < SEGMENT_FLITS);
  assign done_rel = wr_seq - head_seq[wr_ch];
  assign seg_keep = seg_whole && (done_rel < SEQ_W'(CHANNEL_SEGMENTS)) &&
      !slot_valid[wr_ch][SLOT_W'(wr_seq)] && !(skip_due[wr_ch] && done_rel == '0);

  // Find segments whose number was skipped before their tail arrived
  assign seg_late = seg_whole && !seg_keep;

  // Place a sync against the channel's head
  // A sync moves the window only under a matching key, whose base is the head,
  // so the key compare is kept off the subtraction.
  assign sync_rel = hdr_chunk.seq - head_seq[hdr_ch];

  // Time missing segments
  always_comb begin
    for (int i = 0; i < CHANNELS; i++) begin
      head_ready[i] = key_valid[i] && slot_valid[i][SLOT_W'(head_seq[i])];
      gap[i] = key_valid[i] && !slot_valid[i][SLOT_W'(head_seq[i])] && (known[i] != head_seq[i]);
      skip_due[i] = gap[i] && (timer[i] >= timeout) && !(deliver_busy && (dch == CH_W'(i)));
      skip[i] = skip_due[i] && !(hdr_reset && hdr_ch == CH_W'(i));
      close[i] = skip[i] && known_last[i] && (head_seq[i] + SEQ_W'(1) == known[i]);
    end
  end

  // Time a channel that has gone quiet in the middle of a message
  // Senders sync while a message is in progress, so silence for NI_TIMEOUT
  // plus the receive timeout means the rest of the message cannot arrive.
  always_comb begin
    for (int i = 0; i < CHANNELS; i++) begin
      heard[i] = hdr_now && hdr_ch_ok && hdr_stream && !in_poison && !hdr_stall &&
          (hdr_ch == CH_W'(i));
      quiet[i] = key_valid[i] && in_msg[i] && !need_end[i] && !head_ready[i] && !gap[i] &&
          !(deliver_busy && (dch == CH_W'(i)));
      quiet_end[i] = quiet[i] && !heard[i] && (quiet_timer[i] >= quiet_timeout);
    end
  end

  // Take a dropped segment into the window as a known gap
  always_comb begin
    for (int i = 0; i < CHANNELS; i++) begin
      pend_merge[i] = pend_valid[i] && (SEQ_W'(pend_seq[i] - head_seq[i]) < SEQ_W'(CHANNEL_SEGMENTS)) &&
          !(seg_keep && wr_ch == CH_W'(i)) && !(hdr_sync && hdr_ch == CH_W'(i)) && !heard[i];
    end
  end

  // Pick the next channel to deliver
  always_comb begin
    for (int i = 0; i < CHANNELS; i++) begin
      candidate[i] = need_end[i] || head_ready[i];
    end
  end

  lnc_rr_arb #(
      .N(CHANNELS)
  ) u_deliver_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (candidate),
      .advance(start),
      .grant  (grant)
  );

  always_comb begin
    pick = '0;
    for (int i = 0; i < CHANNELS; i++) begin
      if (grant[i]) begin
        pick = CH_W'(i);
      end
    end
  end

  assign start = !deliver_busy && (candidate != '0) && !(hdr_reset && hdr_ch == pick);
  assign start_drop = !tile_up || ((discard[pick] || cut[pick]) && !slot_first[pick][pick_slot]);

  // End the open message before a segment of another one
  // Bits 1:0 of the slot tell apart the four slots of messages of several
  // segments. A segment of slot SLOT_COUNTED names no message and is taken as
  // the continuation, but it is the last segment its message sends.
  assign start_other = !slot_first[pick][pick_slot] &&
      (slot_msg[pick][pick_slot] != SLOT_COUNTED) &&
      ((open_slot[pick] == SLOT_COUNTED) ||
       (slot_msg[pick][pick_slot][1:0] != open_slot[pick][1:0]));
  assign start_end = start && (need_end[pick] ||
                               (in_msg[pick] && (slot_first[pick][pick_slot] || start_other)));

  // Deliver the picked segment
  assign pick_slot = SLOT_W'(head_seq[pick]);
  assign rd_addr = unit_addr(dch, d_slot, rd_unit);

  lnc_axis_ni_deliver #(
      .FLIT_W          (FLIT_W),
      .CHANNELS        (CHANNELS),
      .CHANNEL_SEGMENTS(CHANNEL_SEGMENTS)
  ) u_deliver (
      .clk            (clk),
      .rst_n          (rst_n),
      .tile_up        (tile_up),
      .start          (start),
      .start_end      (start_end),
      .start_channel  (pick),
      .start_src      (need_end[pick] ? end_src[pick] : key_src[pick]),
      .start_slot     (pick_slot),
      .start_units    (slot_units[pick][pick_slot]),
      .start_last     (slot_last[pick][pick_slot]),
      .start_lost     (lost[pick] && !slot_first[pick][pick_slot]),
      .start_drop     (start_drop),
      .busy           (deliver_busy),
      .channel        (dch),
      .channel_discard(discard[dch]),
      .delivered      (seg_delivered),
      .delivered_slot (d_slot),
      .delivered_last (d_last),
      .delivered_drop (d_drop),
      .rd_en          (rd_en),
      .rd_unit        (rd_unit),
      .rd_data        (rd_data),
      .out_valid      (out_valid),
      .out_ready      (out_ready),
      .out_beat       (out_beat)
  );

  // Update the channel state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_valid <= '0;
      in_msg <= '0;
      lost <= '0;
      discard <= '0;
      cut <= '0;
      need_end <= '0;
      known_last <= '0;
      credit_req <= '0;
      pend_valid <= '0;
      for (int i = 0; i < CHANNELS; i++) begin
        key_src[i] <= '0;
        key_epoch[i] <= '0;
        key_gen[i] <= '0;
        head_seq[i] <= '0;
        known[i] <= '0;
        total[i] <= '0;
        slot_valid[i] <= '0;
        slot_first[i] <= '0;
        slot_last[i] <= '0;
        end_src[i] <= '0;
        timer[i] <= '0;
        pend_seq[i] <= '0;
        quiet_timer[i] <= '0;
        open_slot[i] <= '0;
        for (int s = 0; s < PLACES; s++) begin
          slot_units[i][s] <= '0;
          slot_msg[i][s]   <= '0;
        end
      end
    end else begin
      // Credit packet sent, before any new request
      if (credit_valid && credit_ready) begin
        for (int i = 0; i < CHANNELS; i++) begin
          if (credit_grant[i]) begin
            credit_req[i] <= 1'b0;
          end
        end
      end

      // Timers and skips
      for (int i = 0; i < CHANNELS; i++) begin
        if (!gap[i] || skip[i]) begin
          timer[i] <= '0;
        end else if (timer[i] < timeout) begin
          timer[i] <= timer[i] + DRAIN_W'(1);
        end
        if (skip[i]) begin
          head_seq[i] <= head_seq[i] + SEQ_W'(1);
          total[i] <= total[i] + SEQ_W'(1);
          credit_req[i] <= 1'b1;
          lost[i] <= 1'b1;
        end

        // End a message whose channel has gone quiet
        // Segments that continue it are dropped until one starts a message.
        if (!quiet[i] || heard[i]) begin
          quiet_timer[i] <= '0;
        end else if (quiet_timer[i] < quiet_timeout) begin
          quiet_timer[i] <= quiet_timer[i] + (DRAIN_W + 1)'(1);
        end
        if (quiet_end[i]) begin
          need_end[i] <= 1'b1;
          end_src[i] <= key_src[i];
          in_msg[i] <= 1'b0;
          lost[i] <= 1'b0;
          cut[i] <= 1'b1;
        end

        // Merge a dropped segment once it is in the window
        // A segment closed without a credit is the last its sender sends of
        // the message, so its skip also ends the message.
        if (pend_merge[i]) begin
          pend_valid[i] <= 1'b0;
          if (SEQ_W'(pend_seq[i] - head_seq[i]) >= SEQ_W'(known[i] - head_seq[i])) begin
            known[i] <= pend_seq[i] + SEQ_W'(1);
            known_last[i] <= 1'b1;
          end
        end

        // End a message whose last segment was skipped
        // The sync that made the segment known tells whether it held TLAST,
        // so the message is ended without waiting for a later one.
        if (close[i]) begin
          lost[i] <= 1'b0;
          if (in_msg[i] && !need_end[i]) begin
            need_end[i] <= 1'b1;
            end_src[i]  <= key_src[i];
            in_msg[i]   <= 1'b0;
          end
        end
      end

      // Partly received messages of a tile in reset
      // A channel that has heard no sender since the mesh reset holds no part
      // of a message, so the crossing's start after that reset marks nothing.
      if (!tile_up) begin
        discard <= discard | key_valid;
      end

      // Delivery
      if (start && start_end) begin
        need_end[pick] <= 1'b0;
        in_msg[pick]   <= 1'b0;
      end
      if (start && !start_end) begin
        open_slot[pick] <= slot_msg[pick][pick_slot];
        if (slot_first[pick][pick_slot]) begin
          lost[pick] <= 1'b0;
          cut[pick]  <= 1'b0;
          if (tile_up) begin
            discard[pick] <= 1'b0;
          end
        end
      end
      if (seg_delivered) begin
        head_seq[dch] <= head_seq[dch] + SEQ_W'(1);
        total[dch] <= total[dch] + SEQ_W'(1);
        slot_valid[dch][d_slot] <= 1'b0;
        credit_req[dch] <= 1'b1;
        in_msg[dch] <= !d_last && !d_drop;
        if (d_last) begin
          lost[dch] <= 1'b0;
        end
      end

      // Segment arrival
      if (seg_keep) begin
        slot_valid[wr_ch][SLOT_W'(wr_seq)] <= 1'b1;
        slot_first[wr_ch][SLOT_W'(wr_seq)] <= wr_first;
        slot_last[wr_ch][SLOT_W'(wr_seq)]  <= wr_last;
        slot_units[wr_ch][SLOT_W'(wr_seq)] <= wr_units + LEN_W'(1);
        slot_msg[wr_ch][SLOT_W'(wr_seq)]   <= wr_slot;
        if (done_rel + SEQ_W'(1) > known[wr_ch] - head_seq[wr_ch]) begin
          known[wr_ch] <= wr_seq + SEQ_W'(1);
          known_last[wr_ch] <= wr_last;
        end
      end

      // Sync
      if (hdr_sync && hdr_match && sync_rel <= SEQ_W'(CHANNEL_SEGMENTS) &&
          sync_rel >= known[hdr_ch] - head_seq[hdr_ch]) begin
        known[hdr_ch] <= hdr_chunk.seq;
        known_last[hdr_ch] <= hdr_chunk.last;
      end
      if (hdr_sync) begin
        credit_req[hdr_ch] <= 1'b1;
      end

      // New sending channel
      if (hdr_reset) begin
        key_valid[hdr_ch] <= 1'b1;
        key_src[hdr_ch] <= hdr_head.src;
        key_epoch[hdr_ch] <= hdr_head.ret.epoch;
        key_gen[hdr_ch] <= hdr_chunk.gen;
        head_seq[hdr_ch] <= '0;
        total[hdr_ch] <= '0;
        slot_valid[hdr_ch] <= '0;
        lost[hdr_ch] <= 1'b0;
        need_end[hdr_ch] <= in_msg[hdr_ch] && !(start && pick == hdr_ch);
        end_src[hdr_ch] <= key_src[hdr_ch];
        in_msg[hdr_ch] <= in_msg[hdr_ch] && !(start && pick == hdr_ch);
        credit_req[hdr_ch] <= hdr_sync;
        known[hdr_ch] <= ((hdr_head.msg == MSG_STREAM_SYNC) &&
                          hdr_chunk.seq <= SEQ_W'(CHANNEL_SEGMENTS)) ? hdr_chunk.seq : '0;
        known_last[hdr_ch] <= (hdr_head.msg == MSG_STREAM_SYNC) && hdr_chunk.last;
        pend_valid[hdr_ch] <= 1'b0;
      end

      // Keep the segment just past the window
      if (hdr_pend) begin
        pend_valid[hdr_ch] <= 1'b1;
        pend_seq[hdr_ch]   <= hdr_chunk.seq;
      end
    end
  end

  // Return credits and count skipped and dropped segments
  assign arrival_drop = (hdr_drop ? CHANNELS'(1) << hdr_ch : '0) |
      (seg_late ? CHANNELS'(1) << wr_ch : '0);

  lnc_axis_ni_recv_report #(
      .CHANNELS(CHANNELS),
      .PLACES  (PLACES)
  ) u_report (
      .clk          (clk),
      .rst_n        (rst_n),
      .key_src      (key_src),
      .key_epoch    (key_epoch),
      .key_gen      (key_gen),
      .total        (total),
      .head_seq     (head_seq),
      .slot_valid   (slot_valid),
      .gap          (gap),
      .credit_req   (credit_req),
      .credit_grant (credit_grant),
      .credit_valid (credit_valid),
      .credit_ready (credit_ready),
      .credit_desc  (credit_desc),
      .skip         (skip),
      .drop_arrival (arrival_drop),
      .drop_delivery((start && !start_end && start_drop) ? CHANNELS'(1) << pick : '0),
      .drop_reset   (hdr_reset ? CHANNELS'(1) << hdr_ch : '0),
      .timeout_event(timeout_event),
      .skip_event   (skip_event),
      .drop_event   (drop_event),
      .status_seq   (status_seq),
      .status_gap   (status_gap)
  );

endmodule
