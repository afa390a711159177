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

    // Segment finished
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
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef enum logic [1:0] {
    DELIVER_IDLE,
    DELIVER_RUN,
    DELIVER_END
  } deliver_e;

  deliver_e deliver;
  logic [LEN_W-1:0] d_units;
  logic [LEN_W-1:0] d_issued;
  logic d_lost;
  lnc_pkg::coord_t d_src;
  logic rd_pending;
  logic rd_last_pending;
  logic q_in_valid;
  logic q_in_ready;
  logic q_valid;
  logic q_ready;
  logic [UNIT_W:0] q_data;
  logic [QUEUE_COUNT_W-1:0] q_count;
  logic [BEAT_W-1:0] beat_index;
  logic [BEAT_W-1:0] unit_beats;
  logic beat_fire;
  logic unit_done;
  logic end_fire;

  assign busy = (deliver != DELIVER_IDLE);

  // Read the segment's units
  assign rd_en = (deliver == DELIVER_RUN) && (d_issued < d_units) &&
      (int'(q_count) + int'(rd_pending) < QUEUE_DEPTH - 1);
  assign rd_unit = d_issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_pending <= 1'b0;
      rd_last_pending <= 1'b0;
    end else begin
      rd_pending <= rd_en;
      rd_last_pending <= rd_en && (d_issued + LEN_W'(1) == d_units);
    end
  end

  assign q_in_valid = rd_pending;

  lnc_axi_ni_fifo #(
      .WIDTH   (UNIT_W + 1),
      .DEPTH   (QUEUE_DEPTH),
      .RESERVED(1'b1)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (q_in_valid),
      .in_ready (q_in_ready),
      .in_data  ({rd_last_pending, rd_data}),
      .out_valid(q_valid),
      .out_ready(q_ready),
      .out_data (q_data),
      .count    (q_count)
  );

  // Serialize beats
  always_comb begin
    logic [7:0] count;
    count = q_data[BEATS_LSB+:8];
    if (count == '0) begin
      unit_beats = BEAT_W'(1);
    end else if (count > 8'(G)) begin
      unit_beats = BEAT_W'(G);
    end else begin
      unit_beats = BEAT_W'(count);
    end
  end

  always_comb begin
    out_beat  = '0;
    out_valid = 1'b0;
    beat_fire = 1'b0;
    end_fire  = 1'b0;
    if (deliver == DELIVER_END) begin
      out_beat.last = 1'b1;
      out_beat.user = 1'b1;
      out_beat.dest = d_src;
      out_beat.id = TID_W'(channel);
      out_valid = tile_up && !channel_discard;
      end_fire = !out_valid || out_ready;
    end else if (deliver == DELIVER_RUN && q_valid) begin
      out_beat.data = q_data[CHUNK_W*(int'(beat_index)+1)+:DATA_W];
      out_beat.keep = q_data[KEEP_W*int'(beat_index)+:KEEP_W];
      out_beat.last = q_data[UNIT_W] && (beat_index + BEAT_W'(1) == unit_beats) && delivered_last;
      out_beat.user = out_beat.last && d_lost;
      out_beat.dest = d_src;
      out_beat.id = TID_W'(channel);
      out_valid = tile_up && !delivered_drop;
      beat_fire = !out_valid || out_ready;
    end
  end

  assign unit_done = beat_fire && (beat_index + BEAT_W'(1) == unit_beats);
  assign q_ready   = unit_done;
  assign delivered = unit_done && q_data[UNIT_W];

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
      beat_index <= '0;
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
              beat_index <= '0;
            end
          end
        end
        DELIVER_END: begin
          if (end_fire) begin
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
          if (unit_done) begin
            beat_index <= '0;
          end else if (beat_fire) begin
            beat_index <= beat_index + BEAT_W'(1);
          end
          if (delivered) begin
            deliver <= DELIVER_IDLE;
          end
        end
      endcase
    end
  end

endmodule
