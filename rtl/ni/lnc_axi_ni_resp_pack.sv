// Target response packetizer

module lnc_axi_ni_resp_pack #(
    parameter  int FLIT_W   = 256,
    parameter  int RBUF_AW  = 9,
    parameter  int REGION_W = 6,
    localparam int SLOT_W   = lnc_ni_pkg::TARGET_ID_W,
    localparam int DATA_W   = lnc_ni_pkg::DATA_W,
    localparam int BEATS_W  = lnc_ni_pkg::BEAT_COUNT_W
) (
    input logic clk,
    input logic rst_n,
    input logic mesh_up,

    // Write responses
    input  logic                        b_valid,
    output logic                        b_ready,
    input  logic           [SLOT_W-1:0] b_slot,
    input  lnc_pkg::resp_e              b_resp,

    // Refused requests
    input  logic                        refuse_valid,
    output logic                        refuse_ready,
    input  logic           [SLOT_W-1:0] refuse_slot,
    input  logic                        refuse_write,
    input  lnc_pkg::resp_e              refuse_resp,

    // Complete reads
    input  logic              rdone_valid,
    output logic              rdone_ready,
    input  logic [SLOT_W-1:0] rdone_slot,

    // Slot state
    output logic [  SLOT_W-1:0] info_slot,
    input  logic [ RBUF_AW-1:0] info_base,
    input  logic [REGION_W-1:0] info_region,
    input  logic [ BEATS_W-1:0] info_beats,
    input  logic                info_orphan,
    output logic                done_valid,
    output logic [  SLOT_W-1:0] done_slot,

    // Read buffer
    output logic                rbuf_rd_en,
    output logic [ RBUF_AW-1:0] rbuf_rd_addr,
    input  logic [  DATA_W+1:0] rbuf_rd_data,
    output logic                rbuf_free_valid,
    output logic [REGION_W-1:0] rbuf_free_region,

    // Flits
    output logic                             out_valid,
    input  logic                             out_ready,
    output lnc_pkg::flit_kind_e              out_kind,
    output logic                [FLIT_W-1:0] out_data
);

  import lnc_pkg::*;
  import lnc_ni_pkg::*;

  localparam int CHUNKS = chunks_per_flit(FLIT_W);
  localparam int BEATS = beats_per_unit(FLIT_W);
  localparam int BEAT_INDEX_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int SOURCES = 3;
  localparam int SOURCE_REFUSE = 0;
  localparam int SOURCE_B = 1;
  localparam int SOURCE_READ = 2;
  localparam int BEAT_DEPTH = 3;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    resp_e             resp;
    logic              last;
  } beat_t;

  logic reading;
  logic [SLOT_W-1:0] slot;
  logic [RBUF_AW-1:0] read_addr;
  logic [REGION_W-1:0] region;
  logic [BEATS_W-1:0] beats;
  logic [BEATS_W-1:0] issued;
  logic issue;
  logic issue_last;
  logic stage_valid;
  logic stage_last;
  beat_t beat_in;
  beat_t beat;
  logic beat_valid;
  logic beat_pop;
  logic [1:0] beat_count;
  logic [BEAT_INDEX_W-1:0] beat_index;
  logic [FLIT_W-1:0] unit;
  logic [FLIT_W-1:0] unit_next;
  logic sb_phase;
  logic out_free;
  logic [SOURCES-1:0] request;
  logic [SOURCES-1:0] grant;
  logic start;
  head_t head;
  logic finish_read;

  assign out_free = !out_valid || out_ready;

  // Pick a source between packets
  assign request = {rdone_valid, b_valid, refuse_valid};
  assign start = mesh_up && !reading && out_free && (request != '0);

  lnc_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (mesh_up && !reading ? request : '0),
      .advance(start),
      .grant  (grant)
  );

  assign refuse_ready = start && grant[SOURCE_REFUSE];
  assign b_ready = start && grant[SOURCE_B];
  assign rdone_ready = start && grant[SOURCE_READ];
  assign info_slot = rdone_slot;

  // Build the head
  always_comb begin
    head = '0;
    head.mclass = 1'b1;
    head.ptype = PKT_DATA;
    if (grant[SOURCE_REFUSE]) begin
      head.ttl = TTL_W'(refuse_slot);
      head.ret.write = refuse_write;
      head.msg = refuse_write ? MSG_WRITE_RESP : MSG_READ_RESP;
      head.resp = refuse_resp;
    end else if (grant[SOURCE_B]) begin
      head.ttl = TTL_W'(b_slot);
      head.ret.write = 1'b1;
      head.msg = MSG_WRITE_RESP;
      head.resp = b_resp;
    end else begin
      head.ttl = TTL_W'(rdone_slot);
      head.ret.write = 1'b0;
      head.msg = MSG_READ_RESP;
      head.resp = RESP_OKAY;
    end
  end

  // Read beats while the beat queue has room
  assign issue = reading && (issued != beats) && (beat_count + 2'(stage_valid) < 2'(BEAT_DEPTH));
  assign issue_last = issue && (issued == beats - BEATS_W'(1));
  assign rbuf_rd_en = issue;
  // Drive the buffer from a register, because the address fans out to every macro
  assign rbuf_rd_addr = read_addr;
  assign beat_in = '{
          data: rbuf_rd_data[DATA_W-1:0],
          resp: resp_e'(rbuf_rd_data[DATA_W+:2]),
          last: stage_last
      };

  lnc_axi_ni_fifo #(
      .WIDTH($bits(beat_t)),
      .RESERVED(1'b1),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (!mesh_up),
      .in_valid (stage_valid),
      .in_ready (),
      .in_data  (beat_in),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat),
      .count    (beat_count)
  );

  // Place a beat with its response byte
  always_comb begin
    unit_next = unit;
    if (CHUNKS > 1) begin
      unit_next[beat_index*SB_W+:SB_W] = rbeat_sb_t'{
          valid: 1'b1,
          reserved: '0,
          resp: beat.resp
      };
      unit_next[(int'(beat_index)+1)*CHUNK_W+:CHUNK_W] = beat.data;
    end else begin
      unit_next = FLIT_W'(beat.data);
    end
  end

  always_comb begin
    if (CHUNKS > 1) begin
      beat_pop = reading && beat_valid &&
                 (out_free || ((beat_index != BEAT_INDEX_W'(BEATS - 1)) && !beat.last));
    end else begin
      beat_pop = reading && beat_valid && sb_phase && out_free;
    end
  end

  assign finish_read = beat_pop && beat.last;
  assign done_valid = (rdone_ready && info_orphan) || (reading && (finish_read || !mesh_up));
  assign done_slot = rdone_ready ? rdone_slot : slot;
  assign rbuf_free_valid = done_valid;
  assign rbuf_free_region = rdone_ready ? info_region : region;

  // Step the packetizer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading <= 1'b0;
      issued <= '0;
      read_addr <= '0;
      stage_valid <= 1'b0;
      stage_last <= 1'b0;
      beat_index <= '0;
      sb_phase <= 1'b0;
      unit <= '0;
      out_valid <= 1'b0;
      out_kind <= FLIT_SINGLE;
      out_data <= '0;
    end else if (!mesh_up) begin
      reading <= 1'b0;
      stage_valid <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      stage_valid <= issue;
      stage_last  <= issue_last;
      if (out_valid && out_ready) begin
        out_valid <= 1'b0;
      end
      if (start) begin
        if (!(grant[SOURCE_READ] && info_orphan)) begin
          out_valid <= 1'b1;
          out_kind  <= grant[SOURCE_READ] ? FLIT_HEAD : FLIT_SINGLE;
          out_data  <= FLIT_W'(head);
        end
        if (grant[SOURCE_READ] && !info_orphan) begin
          reading <= 1'b1;
          slot <= rdone_slot;
          read_addr <= info_base;
          region <= info_region;
          beats <= info_beats;
          issued <= '0;
          beat_index <= '0;
          sb_phase <= 1'b0;
          unit <= '0;
        end
      end
      if (issue) begin
        issued <= issued + BEATS_W'(1);
        read_addr <= read_addr + RBUF_AW'(1);
      end
      if (CHUNKS > 1) begin
        if (beat_pop) begin
          if ((beat_index == BEAT_INDEX_W'(BEATS - 1)) || beat.last) begin
            out_valid <= 1'b1;
            out_kind <= beat.last ? FLIT_TAIL : FLIT_BODY;
            out_data <= unit_next;
            unit <= '0;
            beat_index <= '0;
          end else begin
            unit <= unit_next;
            beat_index <= beat_index + BEAT_INDEX_W'(1);
          end
        end
      end else if (reading && beat_valid && out_free) begin
        if (!sb_phase) begin
          out_valid <= 1'b1;
          out_kind  <= FLIT_BODY;
          out_data  <= FLIT_W'(rbeat_sb_t'{valid: 1'b1, reserved: '0, resp: beat.resp});
          sb_phase  <= 1'b1;
        end else begin
          out_valid <= 1'b1;
          out_kind  <= beat.last ? FLIT_TAIL : FLIT_BODY;
          out_data  <= unit_next;
          sb_phase  <= 1'b0;
        end
      end
      if (finish_read) begin
        reading <= 1'b0;
      end
    end
  end

endmodule
