// Initiator response depacketizer

module lnc_axi_ni_resp_unpack #(
    parameter  int FLIT_W = 256,
    parameter  int ROB_AW = 9,
    localparam int TAG_W  = lnc_pkg::TAG_W,
    localparam int DATA_W = lnc_ni_pkg::DATA_W
) (
    input logic clk,
    input logic rst_n,
    input logic mesh_up,

    // Flits
    input  logic                             in_valid,
    output logic                             in_ready,
    input  lnc_pkg::flit_kind_e              in_kind,
    input  logic                             in_poison,
    input  logic                [FLIT_W-1:0] in_data,

    // Completion
    output logic                        cpl_valid,
    output logic           [ TAG_W-1:0] cpl_tag,
    output lnc_pkg::resp_e              cpl_resp,
    output logic                        cpl_error,
    output logic           [ TAG_W-1:0] lookup_tag,
    input  logic           [ROB_AW-1:0] lookup_rob_base,

    // Buffer writes
    output logic              rob_wr_en,
    output logic [ROB_AW-1:0] rob_wr_addr,
    output logic [DATA_W+1:0] rob_wr_data
);

  import lnc_pkg::*;
  import lnc_ni_pkg::*;

  localparam int CHUNKS = chunks_per_flit(FLIT_W);
  localparam int BEATS = beats_per_unit(FLIT_W);
  // Offset of the first beat
  // A 64-bit flit never reads it, and the offset stays within the flit there
  // so that the select is in range at every width.
  localparam int FIRST_BEAT = (CHUNKS > 1) ? CHUNK_W : 0;
  localparam int BEAT_INDEX_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  typedef enum logic [1:0] {
    UNPACK_HEAD,
    UNPACK_DATA,
    UNPACK_SKIP
  } unpack_state_e;

  unpack_state_e state;
  head_t head;
  logic [TAG_W-1:0] tag;
  logic [ROB_AW-1:0] write_addr;
  logic [BEAT_INDEX_W-1:0] beat_index;
  logic sb_phase;
  rbeat_sb_t sideband;
  rbeat_sb_t sideband_held;
  rbeat_sb_t next_sideband;
  logic [DATA_W-1:0] beat_data;
  logic poisoned;
  logic take;
  logic flit_end;
  logic head_done;
  logic head_error;
  resp_e head_resp;

  assign head = head_t'(in_data[HEAD_W-1:0]);
  assign lookup_tag = head.ret.tag;
  assign take = in_valid && in_ready;

  // Pick the current beat of a data flit
  always_comb begin
    if (CHUNKS > 1) begin
      sideband = rbeat_sb_t'(in_data[0+:SB_W]);
      beat_data = in_data[FIRST_BEAT+:CHUNK_W];
      next_sideband = '0;
      for (int b = 0; b < BEATS; b++) begin
        if (beat_index == BEAT_INDEX_W'(b)) begin
          sideband  = rbeat_sb_t'(in_data[b*SB_W+:SB_W]);
          beat_data = in_data[(b+1)*CHUNK_W+:CHUNK_W];
          if (b < BEATS - 1) begin
            next_sideband = rbeat_sb_t'(in_data[(b+1)*SB_W+:SB_W]);
          end
        end
      end
    end else begin
      sideband = sideband_held;
      beat_data = in_data[CHUNK_W-1:0];
      next_sideband = '0;
    end
  end

  // Leave a data flit after its last valid beat
  always_comb begin
    if (CHUNKS > 1) begin
      flit_end = !next_sideband.valid;
    end else begin
      flit_end = 1'b1;
    end
  end

  // Decide a head
  always_comb begin
    head_done  = 1'b1;
    head_error = 1'b1;
    head_resp  = head.resp;
    if (head.ptype == PKT_NOTICE) begin
      head_resp = head.resp;
    end else if (head.ret.write) begin
      head_resp = in_poison ? RESP_SLVERR : head.resp;
    end else if ((head.resp != RESP_OKAY) || in_poison || is_tail(in_kind)) begin
      head_resp = (head.resp != RESP_OKAY) ? head.resp : RESP_SLVERR;
    end else begin
      head_done  = 1'b0;
      head_error = 1'b0;
    end
  end

  assign in_ready = mesh_up && ((state != UNPACK_DATA) || (CHUNKS == 1) || flit_end ||
                                !sideband.valid);

  // Complete tags and write beats
  always_comb begin
    cpl_valid = 1'b0;
    cpl_tag = tag;
    cpl_resp = RESP_OKAY;
    cpl_error = 1'b0;
    rob_wr_en = 1'b0;
    // Drive the buffer from a register, because the address fans out to every macro
    rob_wr_addr = write_addr;
    rob_wr_data = {sideband.resp, beat_data};
    case (state)
      UNPACK_HEAD: begin
        if (take && head_done) begin
          cpl_valid = 1'b1;
          cpl_tag   = head.ret.tag;
          cpl_resp  = head_resp;
          cpl_error = head_error;
        end
      end
      UNPACK_DATA: begin
        rob_wr_en = in_valid && mesh_up && sideband.valid && (CHUNKS > 1 || sb_phase);
        // A tail in place of a sideband flit ends a cut packet
        if (take && is_tail(in_kind)) begin
          cpl_valid = 1'b1;
          cpl_error = poisoned || in_poison || (CHUNKS == 1 && !sb_phase);
          cpl_resp  = cpl_error ? RESP_SLVERR : RESP_OKAY;
        end
      end
      default: begin
        cpl_valid = 1'b0;
      end
    endcase
  end

  // Step through packets
  always_ff @(posedge clk) begin
    if (!rst_n || !mesh_up) begin
      state <= UNPACK_HEAD;
      beat_index <= '0;
      write_addr <= '0;
      sb_phase <= 1'b0;
      poisoned <= 1'b0;
      sideband_held <= '0;
      tag <= '0;
    end else begin
      case (state)
        UNPACK_HEAD: begin
          beat_index <= '0;
          sb_phase   <= 1'b0;
          poisoned   <= 1'b0;
          if (take) begin
            tag        <= head.ret.tag;
            write_addr <= lookup_rob_base;
            if (!head_done) begin
              state <= UNPACK_DATA;
            end else if (!is_tail(in_kind)) begin
              state <= UNPACK_SKIP;
            end
          end
        end
        UNPACK_DATA: begin
          if (rob_wr_en) begin
            write_addr <= write_addr + ROB_AW'(1);
          end
          if (take && in_poison) begin
            poisoned <= 1'b1;
          end
          if (CHUNKS > 1) begin
            if (in_valid && mesh_up) begin
              beat_index <= take ? '0 : beat_index + BEAT_INDEX_W'(1);
            end
            if (take && is_tail(in_kind)) begin
              state <= UNPACK_HEAD;
            end
          end else if (take) begin
            sb_phase <= !sb_phase;
            sideband_held <= rbeat_sb_t'(in_data[SB_W-1:0]);
            if (is_tail(in_kind)) begin
              state <= UNPACK_HEAD;
            end
          end
        end
        UNPACK_SKIP: begin
          if (take && is_tail(in_kind)) begin
            state <= UNPACK_HEAD;
          end
        end
        default: begin
          state <= UNPACK_HEAD;
        end
      endcase
    end
  end

endmodule
