// Write request packetizer

module lnc_axi_ni_wr_pack #(
    parameter  int FLIT_W = 256,
    parameter  int ADDR_W = 40,
    localparam int TAG_W  = lnc_pkg::TAG_W,
    localparam int DATA_W = lnc_ni_pkg::DATA_W,
    localparam int STRB_W = lnc_ni_pkg::STRB_W
) (
    input logic clk,
    input logic rst_n,
    input lnc_pkg::coord_t tile,
    input logic mesh_up,

    // Command
    input  logic                           cmd_valid,
    output logic                           cmd_ready,
    input  logic              [ TAG_W-1:0] cmd_tag,
    input  lnc_pkg::coord_t                cmd_dst,
    input  logic                           cmd_local,
    input  logic              [ADDR_W-1:0] cmd_addr,
    input  lnc_ni_pkg::attr_t              cmd_attr,
    input  logic                           cmd_stale,

    // Write data
    input  logic              w_valid,
    output logic              w_ready,
    input  logic [DATA_W-1:0] w_data,
    input  logic [STRB_W-1:0] w_strb,
    input  logic              w_last,

    // Flits
    output logic                             out_valid,
    input  logic                             out_ready,
    output lnc_pkg::flit_kind_e              out_kind,
    output logic                [FLIT_W-1:0] out_data,

    // Last beat taken
    output logic             wdone_valid,
    output logic [TAG_W-1:0] wdone_tag
);

  import lnc_pkg::*;
  import lnc_ni_pkg::*;

  localparam int CHUNKS = chunks_per_flit(FLIT_W);
  localparam int BEATS = beats_per_unit(FLIT_W);
  localparam int HEADER_FLITS = header_flits(FLIT_W);
  localparam int HEADER_INDEX_W = $clog2(HEADER_FLITS + 1);
  localparam int BEAT_INDEX_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  typedef enum logic [1:0] {
    PACK_IDLE,
    PACK_HEADER,
    PACK_DATA,
    PACK_DISCARD
  } pack_state_e;

  pack_state_e state;
  head_t head;
  logic [HEADER_FLITS*FLIT_W-1:0] header;
  logic [HEADER_INDEX_W-1:0] header_index;
  logic [HEADER_INDEX_W-1:0] header_select;
  logic [BEAT_INDEX_W-1:0] beat_index;
  logic [FLIT_W-1:0] unit;
  logic [FLIT_W-1:0] unit_next;
  logic data_phase;
  logic last_pending;
  logic out_free;
  logic send_header;
  logic last_header;
  logic beat_take;
  logic unit_complete;
  logic done;

  // Build the header chunks
  always_comb begin
    head = '0;
    head.dst = cmd_dst;
    head.src = tile;
    head.mclass = 1'b0;
    head.qos = cmd_attr.qos[3];
    head.ptype = PKT_DATA;
    head.ret.write = 1'b1;
    head.ret.tag = cmd_tag;
    head.msg = MSG_WRITE_REQ;
    header = '0;
    header[0+:CHUNK_W] = head;
    header[CHUNK_W+:CHUNK_W] = CHUNK_W'(cmd_addr);
    header[2*CHUNK_W+:CHUNK_W] = cmd_attr;
  end

  assign out_free = !out_valid || out_ready;

  // Send header flits, the first one straight from idle
  assign send_header = cmd_valid && !cmd_stale && out_free &&
                       (((state == PACK_IDLE) && !cmd_local) || (state == PACK_HEADER));
  assign header_select = (state == PACK_IDLE) ? '0 : header_index;
  assign last_header = (header_select == HEADER_INDEX_W'(HEADER_FLITS - 1));

  // Place a beat into the unit
  always_comb begin
    unit_next = unit;
    if (CHUNKS > 1) begin
      unit_next[beat_index*SB_W+:SB_W] = w_strb;
      unit_next[(int'(beat_index)+1)*CHUNK_W+:CHUNK_W] = w_data;
    end else begin
      unit_next = FLIT_W'(w_data);
    end
  end

  // Accept beats
  always_comb begin
    w_ready = 1'b0;
    unit_complete = 1'b0;
    if (state == PACK_DATA) begin
      if (CHUNKS > 1) begin
        unit_complete = (beat_index == BEAT_INDEX_W'(BEATS - 1)) || w_last;
        w_ready = mesh_up && !cmd_stale && (!unit_complete || out_free);
      end else begin
        w_ready = mesh_up && !cmd_stale && !data_phase && out_free;
      end
    end else if (state == PACK_DISCARD) begin
      w_ready = mesh_up;
    end
  end

  assign beat_take = w_valid && w_ready;

  // Finish the command once every beat is placed
  always_comb begin
    done = 1'b0;
    if (state == PACK_DISCARD) begin
      done = beat_take && w_last;
    end else if (state == PACK_DATA) begin
      if (cmd_stale) begin
        done = last_pending;
      end else if (CHUNKS > 1) begin
        done = beat_take && w_last;
      end else begin
        done = data_phase && last_pending && out_free;
      end
    end
  end

  assign cmd_ready   = done;
  assign wdone_valid = done;
  assign wdone_tag   = cmd_tag;

  // Step the packetizer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PACK_IDLE;
      header_index <= '0;
      beat_index <= '0;
      data_phase <= 1'b0;
      last_pending <= 1'b0;
      unit <= '0;
      out_valid <= 1'b0;
      out_kind <= FLIT_BODY;
      out_data <= '0;
    end else begin
      if (out_valid && out_ready) begin
        out_valid <= 1'b0;
      end
      if (send_header) begin
        out_valid <= 1'b1;
        out_kind  <= (header_select == '0) ? FLIT_HEAD : FLIT_BODY;
        for (int f = 0; f < HEADER_FLITS; f++) begin
          if (header_select == HEADER_INDEX_W'(f)) begin
            out_data <= header[f*FLIT_W+:FLIT_W];
          end
        end
        header_index <= header_select + HEADER_INDEX_W'(1);
      end
      case (state)
        PACK_IDLE: begin
          header_index <= send_header ? HEADER_INDEX_W'(1) : '0;
          beat_index <= '0;
          data_phase <= 1'b0;
          last_pending <= 1'b0;
          unit <= '0;
          if (cmd_valid && (cmd_local || cmd_stale)) begin
            state <= PACK_DISCARD;
          end else if (send_header) begin
            state <= last_header ? PACK_DATA : PACK_HEADER;
          end
        end
        PACK_HEADER: begin
          if (cmd_stale) begin
            out_valid <= 1'b0;
            state <= PACK_DISCARD;
          end else if (send_header && last_header) begin
            state <= PACK_DATA;
          end
        end
        PACK_DATA: begin
          if (cmd_stale) begin
            out_valid <= 1'b0;
            state <= last_pending ? PACK_IDLE : PACK_DISCARD;
          end else if (CHUNKS > 1) begin
            if (beat_take) begin
              if (unit_complete) begin
                out_valid <= 1'b1;
                out_kind <= w_last ? FLIT_TAIL : FLIT_BODY;
                out_data <= unit_next;
                unit <= '0;
                beat_index <= '0;
              end else begin
                unit <= unit_next;
                beat_index <= beat_index + BEAT_INDEX_W'(1);
              end
              if (w_last) begin
                state <= PACK_IDLE;
              end
            end
          end else if (beat_take) begin
            out_valid <= 1'b1;
            out_kind <= FLIT_BODY;
            out_data <= FLIT_W'(w_strb);
            unit <= unit_next;
            data_phase <= 1'b1;
            last_pending <= w_last;
          end else if (data_phase && out_free) begin
            out_valid  <= 1'b1;
            out_kind   <= last_pending ? FLIT_TAIL : FLIT_BODY;
            out_data   <= unit;
            data_phase <= 1'b0;
            if (last_pending) begin
              state <= PACK_IDLE;
            end
          end
        end
        PACK_DISCARD: begin
          if (beat_take && w_last) begin
            state <= PACK_IDLE;
          end
        end
        default: begin
          state <= PACK_IDLE;
        end
      endcase

      // Drop the waiting flit while the mesh side is down
      // Its packet is lost with the mesh reset, in every state. A flit kept
      // into the next mesh session would reach an idle source that takes only
      // heads, and it would block the crossing for good.
      if (!mesh_up) begin
        out_valid <= 1'b0;
      end
    end
  end

endmodule
