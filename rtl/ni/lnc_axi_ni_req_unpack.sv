// Target request depacketizer

module lnc_axi_ni_req_unpack #(
    parameter  int FLIT_W  = 256,
    parameter  int ADDR_W  = 40,
    localparam int SLOT_W  = lnc_ni_pkg::TARGET_ID_W,
    localparam int DATA_W  = lnc_ni_pkg::DATA_W,
    localparam int STRB_W  = lnc_ni_pkg::STRB_W,
    localparam int BEATS_W = lnc_ni_pkg::BEAT_COUNT_W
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

    // Write buffer
    output logic [      BEATS_W-1:0] wbuf_reserve_beats,
    input  logic                     wbuf_reserve_ok,
    output logic                     wbuf_wr_en,
    output logic [DATA_W+STRB_W-1:0] wbuf_wr_data,
    output logic                     wbuf_commit,
    output logic                     wbuf_rollback,

    // Commands
    output logic                           cmd_valid,
    input  logic                           cmd_ready,
    output logic                           cmd_write,
    output logic              [SLOT_W-1:0] cmd_slot,
    output logic              [ADDR_W-1:0] cmd_addr,
    output lnc_ni_pkg::attr_t              cmd_attr,
    output lnc_pkg::coord_t                cmd_src,

    // Exclusive write with a reserved ID
    input logic exclusive_paired,

    // Refused requests
    output logic                        refuse_valid,
    input  logic                        refuse_ready,
    output logic           [SLOT_W-1:0] refuse_slot,
    output logic                        refuse_write,
    output lnc_pkg::resp_e              refuse_resp
);

  import lnc_pkg::*;
  import lnc_ni_pkg::*;

  localparam int CHUNKS = chunks_per_flit(FLIT_W);
  localparam int BEATS = beats_per_unit(FLIT_W);
  // Offset of the first beat
  // A 64-bit flit never reads it, and the offset stays within the flit there
  // so that the select is in range at every width.
  localparam int FIRST_BEAT = (CHUNKS > 1) ? CHUNK_W : 0;
  localparam int HEADER_FLITS = header_flits(FLIT_W);
  localparam int HEADER_INDEX_W = (HEADER_FLITS > 1) ? $clog2(HEADER_FLITS) : 1;
  localparam int BEAT_INDEX_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  typedef enum logic [1:0] {
    UNPACK_HEADER,
    UNPACK_RESERVE,
    UNPACK_DATA,
    UNPACK_SKIP
  } unpack_state_e;

  unpack_state_e state;
  logic [HEADER_INDEX_W-1:0] header_index;
  logic [HEADER_CHUNKS*CHUNK_W-1:0] header_q;
  logic [HEADER_CHUNKS*CHUNK_W-1:0] header_next;
  head_t head;
  attr_t attr;
  logic [BEATS_W-1:0] beats_left;
  logic [BEAT_INDEX_W-1:0] beat_index;
  logic sb_phase;
  logic [STRB_W-1:0] strobe_held;
  logic poisoned;
  logic overrun;
  logic take;
  logic last_header;
  logic outputs_ready;
  logic data_pop;
  logic finish;
  logic finish_ok;
  logic finish_write;
  logic unpaired;
  logic accepted;
  logic [BEATS_W-1:0] beats_left_next;

  // Gather header chunks across flits
  always_comb begin
    header_next = header_q;
    for (int c = 0; c < HEADER_CHUNKS; c++) begin
      if ((state == UNPACK_HEADER) && (c / CHUNKS == int'(header_index))) begin
        header_next[c*CHUNK_W+:CHUNK_W] = in_data[(c%CHUNKS)*CHUNK_W+:CHUNK_W];
      end
    end
  end

  assign head = head_t'(header_next[0+:CHUNK_W]);
  assign attr = attr_t'(header_next[2*CHUNK_W+:CHUNK_W]);
  assign last_header = (header_index == HEADER_INDEX_W'(HEADER_FLITS - 1));
  assign outputs_ready = cmd_ready && refuse_ready;
  assign take = in_valid && in_ready;

  // Write beats of a data flit
  always_comb begin
    wbuf_wr_en = 1'b0;
    data_pop   = 1'b0;
    if (CHUNKS > 1) begin
      wbuf_wr_data = {in_data[0+:STRB_W], in_data[FIRST_BEAT+:CHUNK_W]};
      for (int b = 1; b < BEATS; b++) begin
        if (beat_index == BEAT_INDEX_W'(b)) begin
          wbuf_wr_data = {in_data[b*SB_W+:STRB_W], in_data[(b+1)*CHUNK_W+:CHUNK_W]};
        end
      end
      if (state == UNPACK_DATA) begin
        wbuf_wr_en = in_valid && (beats_left != '0);
        data_pop   = (beat_index == BEAT_INDEX_W'(BEATS - 1)) || (beats_left <= BEATS_W'(1));
      end
    end else begin
      wbuf_wr_data = {strobe_held, in_data[CHUNK_W-1:0]};
      if (state == UNPACK_DATA) begin
        wbuf_wr_en = in_valid && sb_phase && (beats_left != '0);
        data_pop   = 1'b1;
      end
    end
    if (is_tail(in_kind) && data_pop && !outputs_ready) begin
      wbuf_wr_en = 1'b0;
      data_pop   = 1'b0;
    end
  end

  assign beats_left_next = beats_left - BEATS_W'(wbuf_wr_en);

  always_comb begin
    case (state)
      UNPACK_HEADER: in_ready = mesh_up && (!last_header || !is_tail(in_kind) || outputs_ready);
      UNPACK_DATA: in_ready = mesh_up && data_pop;
      UNPACK_SKIP: in_ready = mesh_up && (!is_tail(in_kind) || outputs_ready);
      default: in_ready = 1'b0;
    endcase
  end

  // Decide a request at its tail
  always_comb begin
    finish = take && is_tail(in_kind);
    finish_write = head.ret.write;
    finish_ok = 1'b0;
    case (state)
      UNPACK_HEADER: finish_ok = last_header && !head.ret.write && !poisoned && !in_poison;
      UNPACK_DATA: finish_ok = !poisoned && !in_poison && !overrun && (beats_left_next == '0);
      default: finish_ok = 1'b0;
    endcase
  end

  // Fail an exclusive write whose read left no ID
  // The write is answered OKAY, the AXI answer of a failed exclusive write,
  // and is never performed.
  assign unpaired = finish_write && attr.lock && !exclusive_paired;

  // Refuse a request that the mesh side marked stale
  assign accepted = finish_ok && !attr.stale;

  assign cmd_valid = finish && accepted && !unpaired;
  assign cmd_write = finish_write;
  assign cmd_slot = SLOT_W'(head.ttl);
  assign cmd_addr = ADDR_W'(header_next[CHUNK_W+:CHUNK_W]);
  assign cmd_attr = attr;
  assign cmd_src = head.src;
  assign refuse_valid = finish && !(accepted && !unpaired);
  assign refuse_resp = accepted ? RESP_OKAY : RESP_SLVERR;
  assign refuse_slot = SLOT_W'(head.ttl);
  assign refuse_write = finish_write;
  assign wbuf_reserve_beats = BEATS_W'(attr.len) + BEATS_W'(1);
  assign wbuf_commit = cmd_valid && finish_write;
  assign wbuf_rollback = refuse_valid && finish_write;

  // Step through packets
  always_ff @(posedge clk) begin
    if (!rst_n || !mesh_up) begin
      state <= UNPACK_HEADER;
      header_index <= '0;
      header_q <= '0;
      beats_left <= '0;
      beat_index <= '0;
      sb_phase <= 1'b0;
      strobe_held <= '0;
      poisoned <= 1'b0;
      overrun <= 1'b0;
    end else begin
      if (take && in_poison) begin
        poisoned <= 1'b1;
      end
      case (state)
        UNPACK_HEADER: begin
          if (take) begin
            header_q <= header_next;
            header_index <= header_index + HEADER_INDEX_W'(1);
            if (is_tail(in_kind)) begin
              header_index <= '0;
              poisoned <= 1'b0;
            end else if (last_header) begin
              header_index <= '0;
              state <= head.ret.write ? UNPACK_RESERVE : UNPACK_SKIP;
            end
          end
        end
        UNPACK_RESERVE: begin
          beats_left <= wbuf_reserve_beats;
          beat_index <= '0;
          sb_phase <= 1'b0;
          overrun <= 1'b0;
          if (wbuf_reserve_ok) begin
            state <= UNPACK_DATA;
          end
        end
        UNPACK_DATA: begin
          beats_left <= beats_left_next;
          if (in_valid && beats_left == '0 && data_pop) begin
            overrun <= 1'b1;
          end
          // Step the beat only when it is written, because a tail can wait
          // for the command queue with its last beat on the input
          if (CHUNKS > 1) begin
            if (take) begin
              beat_index <= '0;
            end else if (wbuf_wr_en) begin
              beat_index <= beat_index + BEAT_INDEX_W'(1);
            end
          end else if (take) begin
            sb_phase <= !sb_phase;
            strobe_held <= in_data[STRB_W-1:0];
          end
          if (finish) begin
            state <= UNPACK_HEADER;
            poisoned <= 1'b0;
          end
        end
        UNPACK_SKIP: begin
          if (finish) begin
            state <= UNPACK_HEADER;
            poisoned <= 1'b0;
          end
        end
        default: begin
          state <= UNPACK_HEADER;
        end
      endcase
    end
  end

endmodule
