// Initiator tag table

module lnc_axi_ni_tags #(
    parameter int ROB_AW = 9,
    parameter int REGION_W = 6,
    localparam int TAG_W = lnc_pkg::TAG_W,
    localparam int NUM_TAGS = lnc_ni_pkg::NUM_TAGS,
    localparam int ID_W = lnc_ni_pkg::ID_W,
    localparam int LEN_W = lnc_ni_pkg::LEN_W
) (
    input logic clk,
    input logic rst_n,
    input logic mesh_up,
    input logic [NUM_TAGS-1:0] unusable,

    // Read allocation
    input  logic                          rd_load,
    input  logic           [    ID_W-1:0] rd_load_id,
    input  logic           [         7:0] rd_load_dst,
    input  logic                          rd_alloc_fire,
    input  logic           [    ID_W-1:0] rd_id,
    input  logic           [         7:0] rd_dst,
    input  logic           [   LEN_W-1:0] rd_len,
    input  logic                          rd_local,
    input  lnc_pkg::resp_e                rd_local_resp,
    input  logic           [  ROB_AW-1:0] rd_rob_base,
    input  logic           [REGION_W-1:0] rd_rob_region,
    output logic                          rd_tag_ok,
    output logic           [   TAG_W-1:0] rd_tag,
    output logic                          rd_same_pending,

    // Write allocation
    input  logic                       wr_load,
    input  logic           [ ID_W-1:0] wr_load_id,
    input  logic                       wr_alloc_fire,
    input  logic           [ ID_W-1:0] wr_id,
    input  logic                       wr_local,
    input  lnc_pkg::resp_e             wr_local_resp,
    output logic                       wr_tag_ok,
    output logic           [TAG_W-1:0] wr_tag,
    output logic                       wr_same_busy,

    // Completion
    input logic                       cpl_valid,
    input logic           [TAG_W-1:0] cpl_tag,
    input lnc_pkg::resp_e             cpl_resp,
    input logic                       cpl_error,
    input logic                       wdone_valid,
    input logic           [TAG_W-1:0] wdone_tag,

    // Buffer base of a responding tag
    input  logic [ TAG_W-1:0] lookup_tag,
    output logic [ROB_AW-1:0] lookup_rob_base,

    // Release
    output logic           [NUM_TAGS-1:0] r_ready,
    output logic           [NUM_TAGS-1:0] b_ready,
    input  logic           [   TAG_W-1:0] r_info_tag,
    output logic           [    ID_W-1:0] r_info_id,
    output logic           [   LEN_W-1:0] r_info_len,
    output logic           [  ROB_AW-1:0] r_info_rob_base,
    output logic           [REGION_W-1:0] r_info_rob_region,
    output logic                          r_info_local,
    output logic                          r_info_error,
    output lnc_pkg::resp_e                r_info_resp,
    input  logic           [   TAG_W-1:0] b_info_tag,
    output logic           [    ID_W-1:0] b_info_id,
    output lnc_pkg::resp_e                b_info_resp,
    input  logic                          r_free_valid,
    input  logic           [   TAG_W-1:0] r_free_tag,
    input  logic                          b_free_valid,
    input  logic           [   TAG_W-1:0] b_free_tag
);

  import lnc_pkg::*;

  logic [NUM_TAGS-1:0] valid;
  logic [NUM_TAGS-1:0] write;
  logic [NUM_TAGS-1:0] pending;
  logic [NUM_TAGS-1:0] network;
  logic [NUM_TAGS-1:0] error;
  logic [NUM_TAGS-1:0] data_done;
  logic [NUM_TAGS-1:0] chain_head;
  logic [NUM_TAGS-1:0] chain_last;
  logic [NUM_TAGS-1:0] has_next;
  logic [ID_W-1:0] id[NUM_TAGS];
  logic [7:0] dst[NUM_TAGS];
  logic [LEN_W-1:0] len[NUM_TAGS];
  logic [ROB_AW-1:0] rob_base[NUM_TAGS];
  logic [REGION_W-1:0] rob_region[NUM_TAGS];
  logic [TAG_W-1:0] next_tag[NUM_TAGS];
  resp_e resp[NUM_TAGS];

  logic mesh_up_q;
  logic mesh_back;
  logic [NUM_TAGS-1:0] available;
  logic [NUM_TAGS-1:0] rd_onehot;
  logic [NUM_TAGS-1:0] wr_onehot;
  logic [NUM_TAGS-1:0] r_freeing;
  logic [NUM_TAGS-1:0] freeing;
  logic [NUM_TAGS-1:0] same_write_id;
  logic [NUM_TAGS-1:0] same_read_id;
  logic [NUM_TAGS-1:0] same_read_dst;
  logic [NUM_TAGS-1:0] load_write_id;
  logic [NUM_TAGS-1:0] load_read_id;
  logic [NUM_TAGS-1:0] load_read_dst;
  logic [NUM_TAGS-1:0] rd_new;
  logic [NUM_TAGS-1:0] wr_new;
  logic [NUM_TAGS-1:0] predecessor;
  logic [NUM_TAGS-1:0] promote;
  logic has_predecessor;
  logic [TAG_W-1:0] predecessor_tag;

  // Lowest set bit and its index
  // The prefix OR doubles its span each step, so the depth grows with log N
  // instead of the ripple of an increment.
  function automatic logic [NUM_TAGS-1:0] lowest_one(logic [NUM_TAGS-1:0] vector);
    logic [NUM_TAGS-1:0] below;
    below = vector << 1;
    for (int span = 1; span < NUM_TAGS; span *= 2) begin
      below |= below << span;
    end
    return vector & ~below;
  endfunction

  function automatic logic [NUM_TAGS-1:0] reverse(logic [NUM_TAGS-1:0] vector);
    logic [NUM_TAGS-1:0] result;
    for (int i = 0; i < NUM_TAGS; i++) begin
      result[i] = vector[NUM_TAGS-1-i];
    end
    return result;
  endfunction

  function automatic logic [TAG_W-1:0] encode(logic [NUM_TAGS-1:0] onehot);
    logic [TAG_W-1:0] index;
    index = '0;
    for (int i = 0; i < NUM_TAGS; i++) begin
      if (onehot[i]) begin
        index = index | TAG_W'(i);
      end
    end
    return index;
  endfunction

  // Detect the mesh side coming back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mesh_up_q <= 1'b0;
    end else begin
      mesh_up_q <= mesh_up;
    end
  end

  assign mesh_back = mesh_up && !mesh_up_q;

  // Pick free tags, reads from the bottom and writes from the top
  // A tag is free again as soon as its transaction completes, because the
  // mesh side gives every use of a tag its own epoch. A tag that the mesh
  // side marks unusable is skipped.
  assign available = ~valid & ~unusable;
  assign rd_onehot = lowest_one(available);
  assign wr_onehot = reverse(lowest_one(reverse(available)));
  assign rd_tag = encode(rd_onehot);
  assign wr_tag = encode(wr_onehot);
  assign rd_tag_ok = (available != '0);
  assign wr_tag_ok = (available != '0) && !(rd_alloc_fire && (rd_onehot == wr_onehot));

  // Match outstanding IDs a cycle ahead
  // Each channel's request is compared with every tag while it is staged. No
  // tag of its kind is allocated while it waits, because only the staged
  // request allocates, so the vectors need only the tag that the leaving
  // request takes in the load cycle, and every tag freed since.
  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_match
    assign load_write_id[t] = valid[t] && write[t] && (id[t] == wr_load_id);
    assign load_read_id[t]  = valid[t] && !write[t] && (id[t] == rd_load_id);
    assign load_read_dst[t] = (dst[t] == rd_load_dst);
  end

  assign rd_new = rd_alloc_fire ? rd_onehot : '0;
  assign wr_new = (wr_alloc_fire && wr_tag_ok) ? wr_onehot : '0;
  assign r_freeing = r_free_valid ? (NUM_TAGS'(1) << r_free_tag) : '0;
  assign freeing = r_freeing | (b_free_valid ? (NUM_TAGS'(1) << b_free_tag) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      same_write_id <= '0;
      same_read_id  <= '0;
      same_read_dst <= '0;
    end else begin
      if (wr_load) begin
        same_write_id <= (load_write_id | ((wr_id == wr_load_id) ? wr_new : '0)) & ~freeing;
      end else begin
        same_write_id <= same_write_id & ~freeing;
      end
      if (rd_load) begin
        same_read_id  <= (load_read_id | ((rd_id == rd_load_id) ? rd_new : '0)) & ~freeing;
        same_read_dst <= (load_read_dst & ~rd_new) | ((rd_dst == rd_load_dst) ? rd_new : '0);
      end else begin
        same_read_id <= same_read_id & ~freeing;
      end
    end
  end

  assign wr_same_busy = (same_write_id != '0);
  assign rd_same_pending = ((same_read_id & same_read_dst & pending) != '0);

  // Find the read this one must follow
  assign predecessor = same_read_id & chain_last & ~r_freeing;
  assign has_predecessor = (predecessor != '0);
  assign predecessor_tag = encode(predecessor);

  // Promote the successor of a released read
  always_comb begin
    promote = '0;
    if (r_free_valid && has_next[r_free_tag]) begin
      promote[next_tag[r_free_tag]] = 1'b1;
    end
  end

  // Update tag state
  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_tag
    logic alloc_read;
    logic alloc_write;
    logic complete;
    logic write_done;
    logic reset_complete;
    logic link;

    assign alloc_read = rd_alloc_fire && (rd_tag == TAG_W'(t));
    assign alloc_write = wr_alloc_fire && wr_tag_ok && (wr_tag == TAG_W'(t));
    assign complete = cpl_valid && (cpl_tag == TAG_W'(t));
    assign write_done = wdone_valid && (wdone_tag == TAG_W'(t));
    assign reset_complete = mesh_back && valid[t] && pending[t] && network[t];
    assign link = rd_alloc_fire && has_predecessor && (predecessor_tag == TAG_W'(t));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid[t] <= 1'b0;
        write[t] <= 1'b0;
        pending[t] <= 1'b0;
        network[t] <= 1'b0;
        error[t] <= 1'b0;
        data_done[t] <= 1'b0;
        chain_head[t] <= 1'b0;
        chain_last[t] <= 1'b0;
        has_next[t] <= 1'b0;
        resp[t] <= RESP_OKAY;
      end else if (alloc_read || alloc_write) begin
        valid[t]   <= 1'b1;
        write[t]   <= alloc_write;
        network[t] <= alloc_write ? !wr_local : !rd_local;
        pending[t] <= alloc_write || !rd_local;
        error[t]   <= alloc_read && rd_local;
        if (alloc_read && rd_local) begin
          resp[t] <= rd_local_resp;
        end else if (alloc_write && wr_local) begin
          resp[t] <= wr_local_resp;
        end else begin
          resp[t] <= RESP_OKAY;
        end
        data_done[t]  <= alloc_read;
        chain_head[t] <= alloc_read && !has_predecessor;
        chain_last[t] <= alloc_read;
        has_next[t]   <= 1'b0;
      end else begin
        if (freeing[t]) begin
          valid[t] <= 1'b0;
        end
        if (complete) begin
          pending[t] <= 1'b0;
          error[t] <= cpl_error;
          resp[t] <= cpl_resp;
        end else if (reset_complete) begin
          pending[t] <= 1'b0;
          error[t] <= 1'b1;
          resp[t] <= RESP_SLVERR;
        end else if (write_done && !network[t]) begin
          pending[t] <= 1'b0;
          error[t]   <= 1'b1;
        end
        if (write_done) begin
          data_done[t] <= 1'b1;
        end
        if (link) begin
          has_next[t]   <= 1'b1;
          chain_last[t] <= 1'b0;
        end
        if (promote[t]) begin
          chain_head[t] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_read || alloc_write) begin
        id[t] <= alloc_write ? wr_id : rd_id;
        dst[t] <= alloc_write ? 8'h00 : rd_dst;
        len[t] <= rd_len;
        rob_base[t] <= rd_rob_base;
        rob_region[t] <= rd_rob_region;
      end
      if (link) begin
        next_tag[t] <= rd_tag;
      end
    end
  end

  // Report state
  assign r_ready = valid & ~write & ~pending & chain_head;
  assign b_ready = valid & write & ~pending & data_done;
  assign lookup_rob_base = rob_base[lookup_tag];
  assign r_info_id = id[r_info_tag];
  assign r_info_len = len[r_info_tag];
  assign r_info_rob_base = rob_base[r_info_tag];
  assign r_info_rob_region = rob_region[r_info_tag];
  assign r_info_local = !network[r_info_tag];
  assign r_info_error = error[r_info_tag];
  assign r_info_resp = resp[r_info_tag];
  assign b_info_id = id[b_info_tag];
  assign b_info_resp = resp[b_info_tag];

endmodule
