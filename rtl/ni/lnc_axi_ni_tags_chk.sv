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
    input logic [NUM_TAGS-1:0] held_new,
    input logic [NUM_TAGS-1:0] held_mid,
    input logic [NUM_TAGS-1:0] held_old,
    input logic [    ID_W-1:0] id           [NUM_TAGS],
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

  // Allocate only free tags
  a_read_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_alloc_fire |-> !valid[rd_tag] && !held_new[rd_tag] && !held_mid[rd_tag] &&
                   !held_old[rd_tag])
  else $error("read took tag %0d, which is not free", rd_tag);

  a_write_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_alloc_fire && wr_tag_ok |-> !valid[wr_tag] && !held_new[wr_tag] &&
                   !held_mid[wr_tag] && !held_old[wr_tag])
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

  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {valid, pending, held_new, held_old}
  ))
  else $error("unknown tag state");

endmodule
