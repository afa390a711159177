// Request stamp

module lnc_axi_ni_stamp #(
    parameter int FLIT_W = 256,
    parameter int MESH_X = 4,
    parameter int MESH_Y = 4,
    localparam int NT = MESH_X * MESH_Y,
    localparam int EPOCH_W = lnc_pkg::EPOCH_W,
    localparam int FENCE_W = lnc_ni_pkg::FENCE_W,
    localparam int TAG_W = lnc_pkg::TAG_W
) (
    input logic                          clk,
    input logic                          rst_n,
    input lnc_pkg::coord_t               tile,
    input logic                          tile_up,
    input lnc_pkg::stamp_t               stamp,
    input logic            [EPOCH_W-1:0] generation,
    input logic                          usable,
    input logic                          sweeping,
    input logic            [     NT-1:0] held,
    input logic            [FENCE_W-1:0] fence,

    // Request from the initiator
    input  logic                             in_valid,
    output logic                             in_ready,
    input  lnc_pkg::flit_kind_e              in_kind,
    input  logic                [FLIT_W-1:0] in_data,
    output logic                [ TAG_W-1:0] in_tag,
    output lnc_pkg::coord_t                  in_dst,

    // Stamped request toward injection
    output logic              out_valid,
    input  logic              out_take,
    output logic [FLIT_W-1:0] out_data
);

  import lnc_pkg::*;
  import lnc_ni_pkg::*;

  localparam int CHUNKS = chunks_per_flit(FLIT_W);
  localparam int ATTR_FLIT = 2 / CHUNKS;
  localparam int ATTR_CHUNK = 2 % CHUNKS;
  localparam int INDEX_W = 2;

  head_t in_head;
  head_t patched;
  logic [FLIT_W-1:0] headed;
  logic [INDEX_W-1:0] count;
  logic [INDEX_W-1:0] index;
  logic [FENCE_W-1:0] fence_q;
  logic [FENCE_W-1:0] request_fence;
  logic blocked;

  // Look up the hold of a destination
  function automatic logic is_held(logic [NT-1:0] hold, coord_t where);
    logic result;
    result = 1'b0;
    for (int t = 0; t < NT; t++) begin
      if (tile_index(where, MESH_X) == t) begin
        result = hold[t];
      end
    end
    return result;
  endfunction

  // Replace the attribute chunk of a request flit
  function automatic logic [FLIT_W-1:0] with_attr(logic [FLIT_W-1:0] data, attr_t attr);
    logic [FLIT_W-1:0] result;
    result = data;
    result[ATTR_CHUNK*CHUNK_W+:CHUNK_W] = attr;
    return result;
  endfunction

  // Stamp the timeout count into the attribute chunk
  function automatic logic [FLIT_W-1:0] with_fence(
      logic [FLIT_W-1:0] data, logic [INDEX_W-1:0] flit_index, logic [FENCE_W-1:0] fence_count);
    attr_t attr;
    attr = attr_t'(data[ATTR_CHUNK*CHUNK_W+:CHUNK_W]);
    attr.fence = fence_count;
    return (flit_index == INDEX_W'(ATTR_FLIT)) ? with_attr(data, attr) : data;
  endfunction

  // Stamp the head with its epoch, slice and first output port
  assign in_head = head_t'(in_data[HEAD_W-1:0]);
  assign in_tag  = in_head.ret.tag;
  assign in_dst  = in_head.dst;

  always_comb begin
    patched = with_stamp(in_head, stamp);
    patched.ret.epoch = generation;
    patched.la_port = xy_port(tile, in_head.dst);
    headed = in_data;
    headed[HEAD_W-1:0] = patched;
  end

  // Number the flits and keep the count taken at the head
  assign index = is_head(in_kind) ? '0 : count;
  assign request_fence = is_head(in_kind) ? fence : fence_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (out_take && (index != '1)) begin
      count <= index + INDEX_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (out_take && is_head(in_kind)) begin
      fence_q <= fence;
    end
  end

  // Hold heads to destinations that may still see old packets
  // A head also waits while its tag is marked or its whole window is abandoned.
  assign blocked = is_head(
      in_kind
  ) && (sweeping || is_held(
      held, in_head.dst
  ) || !tile_up || !usable);

  assign out_valid = in_valid && !blocked;
  assign out_data = with_fence(is_head(in_kind) ? headed : in_data, index, request_fence);
  assign in_ready = out_take;

endmodule
