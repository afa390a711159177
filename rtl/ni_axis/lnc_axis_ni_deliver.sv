// Stream segment delivery

module lnc_axis_ni_deliver #(
    parameter int FLIT_W = 256,
    parameter int CHANNELS = 4,
    parameter int CHANNEL_SEGMENTS = 4,
    localparam int CH_W = (CHANNELS > 1) ? $clog2(CHANNELS) : 1,
    localparam int PLACES = lnc_axis_ni_pkg::pow2_ceil(CHANNEL_SEGMENTS),
    localparam int SLOT_W = (PLACES > 1) ? $clog2(PLACES) : 1,
    localparam int LEN_W = lnc_axis_ni_pkg::LEN_W,
    localparam int UNIT_W = lnc_axis_ni_pkg::unit_width(FLIT_W)
) (
    input logic clk,
    input logic rst_n,
    input logic tile_up,

    // Segment to deliver
    input  logic                         start,
    input  logic                         start_end,
    input  logic            [  CH_W-1:0] start_channel,
    input  lnc_pkg::coord_t              start_src,
    input  logic            [SLOT_W-1:0] start_slot,
    input  logic            [ LEN_W-1:0] start_units,
    input  logic                         start_last,
    input  logic                         start_lost,
    input  logic                         start_drop,
    output logic                         busy,
    output logic            [  CH_W-1:0] channel,
    input  logic                         channel_discard,

    // Segment read out of the buffer
    output logic              delivered,
    output logic [SLOT_W-1:0] delivered_slot,
    output logic              delivered_last,
    output logic              delivered_drop,

    // Buffer reads
    output logic              rd_en,
    output logic [ LEN_W-1:0] rd_unit,
    input  logic [UNIT_W-1:0] rd_data,

    // Beats to the tile crossing
    output logic                       out_valid,
    input  logic                       out_ready,
    output lnc_axis_ni_pkg::out_beat_t out_beat
);

  import lnc_axis_ni_pkg::*;

  localparam int G = beats_per_unit(FLIT_W);
  localparam int BEAT_W = $clog2(G + 1);
  localparam int BEAT_SPAN = 1 << BEAT_W;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef enum logic [1:0] {
    DELIVER_IDLE,
    DELIVER_RUN,
    DELIVER_END
  } deliver_e;

  // Unit on its way to the tile crossing
  typedef struct packed {
    logic              added;
    logic              unit_last;
    logic              msg_last;
    logic              lost;
    logic              drop;
    logic [CH_W-1:0]   channel;
    lnc_pkg::coord_t   src;
    logic [UNIT_W-1:0] data;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  deliver_e deliver;
  logic [LEN_W-1:0] d_units;
  logic [LEN_W-1:0] d_issued;
  logic d_lost;
  lnc_pkg::coord_t d_src;
  logic room;
  logic rd_pending;
  entry_t rd_entry;
  entry_t end_entry;
  logic end_push;
  logic q_in_valid;
  logic q_in_ready;
  entry_t q_in;
  logic q_valid;
  logic q_ready;
  logic [ENTRY_W-1:0] q_data;
  entry_t head;
  logic [QUEUE_COUNT_W-1:0] q_count;
  logic [QUEUE_COUNT_W-1:0] stale;
  logic q_push;
  logic q_pop;
  logic [BEAT_W-1:0] beat_index;
  logic [BEAT_W-1:0] unit_beats;
  logic beat_fire;
  logic unit_done;
  logic [BEAT_SPAN-1:0][lnc_axis_ni_pkg::DATA_W-1:0] beat_data;
  logic [BEAT_SPAN-1:0][lnc_axis_ni_pkg::KEEP_W-1:0] beat_keep;

  assign busy = (deliver != DELIVER_IDLE);

  // Read the segment's units
  // The reader runs ahead of the beats, so the next segment is picked and read
  // while the queue still holds beats of this one.
  assign room = (int'(q_count) + int'(rd_pending) < QUEUE_DEPTH);
  assign rd_en = (deliver == DELIVER_RUN) && (d_issued < d_units) && room;
  assign rd_unit = d_issued;
  assign delivered = rd_en && (d_issued + LEN_W'(1) == d_units);
  assign end_push = (deliver == DELIVER_END) && room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_pending <= 1'b0;
      rd_entry   <= '0;
    end else begin
      rd_pending <= rd_en;
      if (rd_en) begin
        rd_entry.added <= 1'b0;
        rd_entry.unit_last <= (d_issued + LEN_W'(1) == d_units);
        rd_entry.msg_last <= delivered_last;
        rd_entry.lost <= d_lost;
        rd_entry.drop <= delivered_drop || !tile_up;
        rd_entry.channel <= channel;
        rd_entry.src <= d_src;
      end
    end
  end

  // Added end beat
  always_comb begin
    end_entry = '0;
    end_entry.added = 1'b1;
    end_entry.unit_last = 1'b1;
    end_entry.msg_last = 1'b1;
    end_entry.lost = 1'b1;
    end_entry.drop = !tile_up || channel_discard;
    end_entry.channel = channel;
    end_entry.src = d_src;
  end

  always_comb begin
    q_in = end_entry;
    if (rd_pending) begin
      q_in = rd_entry;
      q_in.data = rd_data;
    end
  end

  assign q_in_valid = rd_pending || end_push;

  lnc_axi_ni_fifo #(
      .WIDTH   (ENTRY_W),
      .DEPTH   (QUEUE_DEPTH),
      .RESERVED(1'b1)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (q_in_valid),
      .in_ready (q_in_ready),
      .in_data  (q_in),
      .out_valid(q_valid),
      .out_ready(q_ready),
      .out_data (q_data),
      .count    (q_count)
  );

  assign head   = entry_t'(q_data);
  assign q_push = q_in_valid && q_in_ready;
  assign q_pop  = q_valid && q_ready;

  // Drop what the queue held when the tile side went down
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale <= '0;
    end else if (!tile_up) begin
      stale <= q_count + QUEUE_COUNT_W'(q_push) - QUEUE_COUNT_W'(q_pop);
    end else if (q_pop && stale != '0) begin
      stale <= stale - QUEUE_COUNT_W'(1);
    end
  end

  // Serialize beats
  always_comb begin
    logic [7:0] count;
    count = head.data[BEATS_LSB+:8];
    if (head.added || count == '0) begin
      unit_beats = BEAT_W'(1);
    end else if (count > 8'(G)) begin
      unit_beats = BEAT_W'(G);
    end else begin
      unit_beats = BEAT_W'(count);
    end
  end

  // Split the head unit into beats
  // Beat numbers past the unit read as zero, so no select passes its end.
  for (genvar g = 0; g < BEAT_SPAN; g++) begin : g_beat
    if (g < G) begin : g_present
      assign beat_data[g] = head.data[CHUNK_W*(g+1)+:DATA_W];
      assign beat_keep[g] = head.data[KEEP_W*g+:KEEP_W];
    end else begin : g_absent
      assign beat_data[g] = '0;
      assign beat_keep[g] = '0;
    end
  end

  always_comb begin
    out_beat  = '0;
    out_valid = 1'b0;
    beat_fire = 1'b0;
    if (q_valid) begin
      out_beat.dest = head.src;
      out_beat.id   = TID_W'(head.channel);
      if (head.added) begin
        out_beat.last = 1'b1;
        out_beat.user = 1'b1;
      end else begin
        out_beat.data = beat_data[beat_index];
        out_beat.keep = beat_keep[beat_index];
        out_beat.last = head.unit_last && head.msg_last && (beat_index + BEAT_W'(1) == unit_beats);
        out_beat.user = out_beat.last && head.lost;
      end
      out_valid = tile_up && !head.drop && (stale == '0);
      beat_fire = !out_valid || out_ready;
    end
  end

  assign unit_done = beat_fire && (beat_index + BEAT_W'(1) == unit_beats);
  assign q_ready   = unit_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= '0;
    end else if (unit_done) begin
      beat_index <= '0;
    end else if (beat_fire) begin
      beat_index <= beat_index + BEAT_W'(1);
    end
  end

  // Step through the segment
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deliver <= DELIVER_IDLE;
      channel <= '0;
      delivered_slot <= '0;
      d_units <= '0;
      d_issued <= '0;
      delivered_last <= 1'b0;
      d_lost <= 1'b0;
      delivered_drop <= 1'b0;
      d_src <= '0;
    end else begin
      case (deliver)
        DELIVER_IDLE: begin
          if (start) begin
            channel <= start_channel;
            d_src   <= start_src;
            if (start_end) begin
              deliver <= DELIVER_END;
            end else begin
              deliver <= DELIVER_RUN;
              delivered_slot <= start_slot;
              d_units <= start_units;
              d_issued <= '0;
              delivered_last <= start_last;
              d_lost <= start_lost;
              delivered_drop <= start_drop;
            end
          end
        end
        DELIVER_END: begin
          if (end_push) begin
            deliver <= DELIVER_IDLE;
          end
        end
        default: begin
          if (!tile_up) begin
            delivered_drop <= 1'b1;
          end
          if (rd_en) begin
            d_issued <= d_issued + LEN_W'(1);
          end
          if (delivered) begin
            deliver <= DELIVER_IDLE;
          end
        end
      endcase
    end
  end

endmodule
