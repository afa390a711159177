// Initiator tag table checker

module lnc_axi_ni_tags_chk #(
    localparam int TAG_W = lnc_pkg::TAG_W,
    localparam int NUM_TAGS = lnc_ni_pkg::NUM_TAGS,
    localparam int ID_W = lnc_ni_pkg::ID_W
) (
    input logic                clk,
    input logic                rst_n,
    input logic [NUM_TAGS-1:0] valid,
    input logic [NUM_TAGS-1:0] write,
    input logic [NUM_TAGS-1:0] pending,
    input logic [NUM_TAGS-1:0] network,
    input logic [    ID_W-1:0] id           [NUM_TAGS],
    input logic [         7:0] dst          [NUM_TAGS],
    input logic [NUM_TAGS-1:0] same_write_id,
    input logic [NUM_TAGS-1:0] same_read_id,
    input logic [NUM_TAGS-1:0] same_read_dst,
    input logic [    ID_W-1:0] wr_id,
    input logic [    ID_W-1:0] rd_id,
    input logic [         7:0] rd_dst,
    input logic                rd_load,
    input logic                wr_load,
    input logic                rd_alloc_fire,
    input logic [   TAG_W-1:0] rd_tag,
    input logic                wr_alloc_fire,
    input logic                wr_tag_ok,
    input logic [   TAG_W-1:0] wr_tag,
    input logic                cpl_valid,
    input logic [   TAG_W-1:0] cpl_tag,
    input logic                wdone_valid,
    input logic [   TAG_W-1:0] wdone_tag,
    input logic                r_free_valid,
    input logic [   TAG_W-1:0] r_free_tag,
    input logic                b_free_valid,
    input logic [   TAG_W-1:0] b_free_tag
);

  logic [NUM_TAGS-1:0] same_id_writes;
  logic write_id_unique;
  logic [NUM_TAGS-1:0] write_match;
  logic [NUM_TAGS-1:0] read_match;
  logic [NUM_TAGS-1:0] read_dst_match;
  logic write_stale;
  logic read_stale;

  // Allocate only free tags
  a_read_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_alloc_fire |-> !valid[rd_tag])
  else $error("read took tag %0d, which is not free", rd_tag);

  a_write_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_alloc_fire && wr_tag_ok |-> !valid[wr_tag])
  else $error("write took tag %0d, which is not free", wr_tag);

  a_alloc_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_alloc_fire && wr_alloc_fire && wr_tag_ok |-> rd_tag != wr_tag)
  else $error("read and write took tag %0d together", rd_tag);

  // Complete each transaction exactly once
  a_complete_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_valid |-> valid[cpl_tag] && pending[cpl_tag] && network[cpl_tag])
  else $error("completion for tag %0d, which is not waiting for a response", cpl_tag);

  a_write_done_open :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wdone_valid |-> valid[wdone_tag] && write[wdone_tag])
  else $error("write data ended for tag %0d, which holds no write", wdone_tag);

  a_free_done :
  assert property (@(posedge clk) disable iff (!rst_n)
                   r_free_valid |-> valid[r_free_tag] && !pending[r_free_tag] && !write[r_free_tag])
  else $error("read tag %0d released before its response", r_free_tag);

  a_free_write_done :
  assert property (@(posedge clk) disable iff (!rst_n)
                   b_free_valid |-> valid[b_free_tag] && !pending[b_free_tag] && write[b_free_tag])
  else $error("write tag %0d released before its response", b_free_tag);

  // Keep one outstanding write per AWID
  always_comb begin
    write_id_unique = 1'b1;
    for (int t = 0; t < NUM_TAGS; t++) begin
      for (int u = t + 1; u < NUM_TAGS; u++) begin
        if (valid[t] && valid[u] && write[t] && write[u] && (id[t] == id[u])) begin
          write_id_unique = 1'b0;
        end
      end
    end
  end

  a_write_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n) write_id_unique)
  else $error("two writes with one AWID are outstanding");

  // Match the staged requests as a direct compare would
  // A stage left empty after its request took a tag keeps a vector that no
  // request uses until the next load, so the check waits for that load.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_stale <= 1'b0;
      read_stale  <= 1'b0;
    end else begin
      if (wr_load) begin
        write_stale <= 1'b0;
      end else if (wr_alloc_fire) begin
        write_stale <= 1'b1;
      end
      if (rd_load) begin
        read_stale <= 1'b0;
      end else if (rd_alloc_fire) begin
        read_stale <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      write_match[t] = valid[t] && write[t] && (id[t] == wr_id);
      read_match[t] = valid[t] && !write[t] && (id[t] == rd_id);
      read_dst_match[t] = read_match[t] && (dst[t] == rd_dst);
    end
  end

  a_write_match :
  assert property (@(posedge clk) disable iff (!rst_n) !write_stale && !$isunknown(
      wr_id
  ) |-> same_write_id == write_match)
  else $error("staged write matches tags %h, expected %h", same_write_id, write_match);

  a_read_match :
  assert property (@(posedge clk) disable iff (!rst_n) !read_stale && !$isunknown(
      {rd_id, rd_dst}
  ) |-> same_read_id == read_match && (same_read_id & same_read_dst) == read_dst_match)
  else $error("staged read matches tags %h, expected %h", same_read_id, read_match);

  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({valid, pending}))
  else $error("unknown tag state");

endmodule
