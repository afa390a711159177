// Read request packetizer

module lnc_axi_ni_rd_pack #(
    parameter  int FLIT_W = 256,
    parameter  int ADDR_W = 40,
    localparam int TAG_W  = lnc_pkg::TAG_W
) (
    input logic clk,
    input logic rst_n,
    input lnc_pkg::coord_t tile,

    // Command
    input  logic                           cmd_valid,
    output logic                           cmd_ready,
    input  logic              [ TAG_W-1:0] cmd_tag,
    input  lnc_pkg::coord_t                cmd_dst,
    input  logic              [ADDR_W-1:0] cmd_addr,
    input  lnc_ni_pkg::attr_t              cmd_attr,
    input  logic                           cmd_stale,

    // Flits
    output logic                             out_valid,
    input  logic                             out_ready,
    output lnc_pkg::flit_kind_e              out_kind,
    output logic                [FLIT_W-1:0] out_data
);

  import lnc_pkg::*;
  import lnc_ni_pkg::*;

  localparam int FLITS = header_flits(FLIT_W);
  localparam int COUNT_W = (FLITS > 1) ? $clog2(FLITS) : 1;

  head_t head;
  logic [FLITS*FLIT_W-1:0] header;
  logic [COUNT_W-1:0] flit_index;
  logic last_flit;

  // Build the header chunks
  always_comb begin
    head = '0;
    head.dst = cmd_dst;
    head.src = tile;
    head.mclass = 1'b0;
    head.qos = cmd_attr.qos[3];
    head.ptype = PKT_DATA;
    head.ret.write = 1'b0;
    head.ret.tag = cmd_tag;
    head.msg = MSG_READ_REQ;
    header = '0;
    header[0+:CHUNK_W] = head;
    header[CHUNK_W+:CHUNK_W] = CHUNK_W'(cmd_addr);
    header[2*CHUNK_W+:CHUNK_W] = cmd_attr;
  end

  // Send one header flit per cycle
  assign last_flit = (flit_index == COUNT_W'(FLITS - 1));
  assign out_valid = cmd_valid && !cmd_stale;
  assign out_kind = flit_kind(flit_index == '0, last_flit);
  always_comb begin
    out_data = header[0+:FLIT_W];
    for (int f = 1; f < FLITS; f++) begin
      if (flit_index == COUNT_W'(f)) begin
        out_data = header[f*FLIT_W+:FLIT_W];
      end
    end
  end
  assign cmd_ready = cmd_stale || (out_ready && last_flit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flit_index <= '0;
    end else if (cmd_valid && cmd_ready) begin
      flit_index <= '0;
    end else if (out_valid && out_ready) begin
      flit_index <= flit_index + COUNT_W'(1);
    end
  end

endmodule
