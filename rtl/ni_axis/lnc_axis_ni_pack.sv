// Stream packet builder

module lnc_axis_ni_pack #(
    parameter  int FLIT_W  = 256,
    localparam int UNIT_W  = lnc_axis_ni_pkg::unit_width(FLIT_W),
    localparam int SOURCES = 3
) (
    input logic            clk,
    input logic            rst_n,
    input lnc_pkg::coord_t tile,

    // Segments, syncs and credits
    input  logic                                       desc_valid,
    output logic                                       desc_ready,
    input  lnc_axis_ni_pkg::packet_desc_t              desc,
    input  logic                                       unit_valid,
    output logic                                       unit_ready,
    input  logic                          [UNIT_W-1:0] unit_data,
    input  logic                                       sync_valid,
    output logic                                       sync_ready,
    input  lnc_axis_ni_pkg::packet_desc_t              sync_desc,
    input  logic                                       credit_valid,
    output logic                                       credit_ready,
    input  lnc_axis_ni_pkg::packet_desc_t              credit_desc,

    // Flits to the injection arbiter
    output logic                [SOURCES-1:0]             src_valid,
    output lnc_pkg::flit_kind_e [SOURCES-1:0]             src_kind,
    output logic                [SOURCES-1:0][FLIT_W-1:0] src_data,
    input  logic                [SOURCES-1:0]             src_take
);

  import lnc_pkg::*;
  import lnc_axis_ni_pkg::*;

  localparam int C = chunks_per_flit(FLIT_W);
  localparam int SOURCE_DATA = 0;
  localparam int SOURCE_SYNC = 1;
  localparam int SOURCE_CREDIT = 2;

  typedef enum logic [1:0] {
    PART_HEAD,
    PART_CHUNK,
    PART_SIDEBAND,
    PART_BEAT
  } part_e;

  part_e data_part;
  logic data_valid;
  flit_kind_e data_kind;
  logic [FLIT_W-1:0] data_flit;
  logic data_unit_part;
  logic [1:0] short_out_valid;
  flit_kind_e short_kind[2];
  logic [FLIT_W-1:0] short_flit[2];
  logic [LEN_W-1:0] units_sent;
  logic last_unit;
  logic [1:0] short_valid;
  logic [1:0] short_second;
  packet_desc_t short_desc[2];
  msg_e short_msg[2];

  // Build the two header chunks of a packet
  function automatic logic [2*CHUNK_W-1:0] header(packet_desc_t packet, msg_e msg, coord_t here);
    head_t head;
    stream_chunk_t chunk;
    head = '0;
    head.dst = packet.dst;
    head.src = here;
    head.mclass = (msg == MSG_STREAM_CREDIT);
    head.ptype = PKT_DATA;
    head.msg = msg;
    head.ret.write = packet.slot[2];
    head.ret.tag = TAG_W'({packet.slot[1:0], packet.channel});
    head.ret.epoch = packet.epoch;
    head.resp = RESP_OKAY;
    head.la_port = xy_port(here, packet.dst);
    head = with_generation(head, packet.gen);
    chunk = '0;
    chunk.seq = packet.seq;
    chunk.gen = packet.gen;
    chunk.first = packet.first;
    chunk.last = packet.last;
    return {CHUNK_W'(chunk), CHUNK_W'(head)};
  endfunction

  // Segment source
  assign last_unit = (units_sent + LEN_W'(1) >= desc.unit_count);

  always_comb begin
    logic [2*CHUNK_W-1:0] both;
    both = header(desc, MSG_STREAM_DATA, tile);
    data_valid = desc_valid;
    data_kind = FLIT_BODY;
    data_flit = '0;
    data_unit_part = 1'b0;
    if (C == 1) begin
      case (data_part)
        PART_HEAD: begin
          data_kind = FLIT_HEAD;
          data_flit = FLIT_W'(both[CHUNK_W-1:0]);
        end
        PART_CHUNK: begin
          data_flit = FLIT_W'(both[2*CHUNK_W-1:CHUNK_W]);
        end
        PART_SIDEBAND: begin
          data_valid = desc_valid && unit_valid;
          data_flit  = FLIT_W'(unit_data[CHUNK_W-1:0]);
        end
        default: begin
          data_valid = desc_valid && unit_valid;
          data_kind = last_unit ? FLIT_TAIL : FLIT_BODY;
          data_flit = FLIT_W'(unit_data[UNIT_W-1:CHUNK_W]);
          data_unit_part = 1'b1;
        end
      endcase
    end else begin
      if (data_part == PART_HEAD) begin
        data_kind = FLIT_HEAD;
        data_flit = FLIT_W'(both);
      end else begin
        data_valid = desc_valid && unit_valid;
        data_kind = last_unit ? FLIT_TAIL : FLIT_BODY;
        data_flit = FLIT_W'(unit_data);
        data_unit_part = 1'b1;
      end
    end
  end

  assign unit_ready = src_take[SOURCE_DATA] && data_unit_part;
  assign desc_ready = src_take[SOURCE_DATA] && data_unit_part && last_unit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_part  <= PART_HEAD;
      units_sent <= '0;
    end else if (src_take[SOURCE_DATA]) begin
      case (data_part)
        PART_HEAD: begin
          data_part <= (C == 1) ? PART_CHUNK : PART_BEAT;
        end
        PART_CHUNK: begin
          data_part <= PART_SIDEBAND;
        end
        PART_SIDEBAND: begin
          data_part <= PART_BEAT;
        end
        default: begin
          if (last_unit) begin
            data_part  <= PART_HEAD;
            units_sent <= '0;
          end else begin
            data_part  <= (C == 1) ? PART_SIDEBAND : PART_BEAT;
            units_sent <= units_sent + LEN_W'(1);
          end
        end
      endcase
    end
  end

  // Header-only sources, sync and credit
  assign short_msg[0] = MSG_STREAM_SYNC;
  assign short_msg[1] = MSG_STREAM_CREDIT;
  assign sync_ready   = !short_valid[0];
  assign credit_ready = !short_valid[1];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      logic [2*CHUNK_W-1:0] both;
      both = header(short_desc[s], short_msg[s], tile);
      short_out_valid[s] = short_valid[s];
      if (C == 1) begin
        short_kind[s] = short_second[s] ? FLIT_TAIL : FLIT_HEAD;
        short_flit[s] = short_second[s] ? FLIT_W'(both[2*CHUNK_W-1:CHUNK_W]) :
            FLIT_W'(both[CHUNK_W-1:0]);
      end else begin
        short_kind[s] = FLIT_SINGLE;
        short_flit[s] = FLIT_W'(both);
      end
    end
  end

  // Offer the three sources
  always_comb begin
    src_valid[SOURCE_DATA] = data_valid;
    src_kind[SOURCE_DATA] = data_kind;
    src_data[SOURCE_DATA] = data_flit;
    src_valid[SOURCE_SYNC] = short_out_valid[0];
    src_kind[SOURCE_SYNC] = short_kind[0];
    src_data[SOURCE_SYNC] = short_flit[0];
    src_valid[SOURCE_CREDIT] = short_out_valid[1];
    src_kind[SOURCE_CREDIT] = short_kind[1];
    src_data[SOURCE_CREDIT] = short_flit[1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      short_valid   <= '0;
      short_second  <= '0;
      short_desc[0] <= '0;
      short_desc[1] <= '0;
    end else begin
      if (sync_valid && sync_ready) begin
        short_valid[0] <= 1'b1;
        short_desc[0]  <= sync_desc;
      end
      if (credit_valid && credit_ready) begin
        short_valid[1] <= 1'b1;
        short_desc[1]  <= credit_desc;
      end
      for (int s = 0; s < 2; s++) begin
        if (src_take[SOURCE_SYNC+s]) begin
          if (C == 1 && !short_second[s]) begin
            short_second[s] <= 1'b1;
          end else begin
            short_second[s] <= 1'b0;
            short_valid[s]  <= 1'b0;
          end
        end
      end
    end
  end

endmodule
