// Initiator response release

module lnc_axi_ni_release #(
    parameter int ROB_AW = 9,
    parameter int REGION_W = 6,
    localparam int TAG_W = lnc_pkg::TAG_W,
    localparam int NUM_TAGS = lnc_ni_pkg::NUM_TAGS,
    localparam int ID_W = lnc_ni_pkg::ID_W,
    localparam int LEN_W = lnc_ni_pkg::LEN_W,
    localparam int DATA_W = lnc_ni_pkg::DATA_W
) (
    input logic clk,
    input logic rst_n,
    input logic mesh_up,

    // Tag table
    input  logic           [NUM_TAGS-1:0] r_ready,
    input  logic           [NUM_TAGS-1:0] b_ready,
    output logic           [   TAG_W-1:0] r_info_tag,
    input  logic           [    ID_W-1:0] r_info_id,
    input  logic           [   LEN_W-1:0] r_info_len,
    input  logic           [  ROB_AW-1:0] r_info_rob_base,
    input  logic           [REGION_W-1:0] r_info_rob_region,
    input  logic                          r_info_local,
    input  logic                          r_info_error,
    input  lnc_pkg::resp_e                r_info_resp,
    output logic           [   TAG_W-1:0] b_info_tag,
    input  logic           [    ID_W-1:0] b_info_id,
    input  lnc_pkg::resp_e                b_info_resp,
    output logic                          r_free_valid,
    output logic           [   TAG_W-1:0] r_free_tag,
    output logic                          b_free_valid,

    // Reorder buffer
    output logic                rob_free_valid,
    output logic [REGION_W-1:0] rob_free_region,
    output logic                rob_rd_en,
    output logic [  ROB_AW-1:0] rob_rd_addr,
    input  logic [  DATA_W+1:0] rob_rd_data,

    // AXI responses
    output logic [  ID_W-1:0] s_axi_bid,
    output logic [       1:0] s_axi_bresp,
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready,
    output logic [  ID_W-1:0] s_axi_rid,
    output logic [DATA_W-1:0] s_axi_rdata,
    output logic [       1:0] s_axi_rresp,
    output logic              s_axi_rlast,
    output logic              s_axi_rvalid,
    input  logic              s_axi_rready,

    output logic [1:0] decerr_events,
    output logic [1:0] slverr_events
);

  import lnc_pkg::*;

  localparam int R_DEPTH = 4;
  localparam int R_COUNT_W = $clog2(R_DEPTH + 1);

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [DATA_W-1:0] data;
    resp_e             resp;
    logic              last;
  } r_beat_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    resp_e           resp;
  } b_beat_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic            last;
    logic            error;
    resp_e           resp;
  } r_stage_t;

  logic active;
  logic [TAG_W-1:0] current_tag;
  logic [NUM_TAGS-1:0] current_grant;
  logic [ID_W-1:0] current_id;
  logic [LEN_W-1:0] current_len;
  logic [ROB_AW-1:0] read_addr;
  logic [REGION_W-1:0] current_region;
  logic current_local;
  logic current_error;
  resp_e current_resp;
  logic [LEN_W-1:0] beat;
  logic next_valid;
  logic [NUM_TAGS-1:0] next_grant;
  logic [TAG_W-1:0] next_tag;

  logic [NUM_TAGS-1:0] r_request;
  logic [NUM_TAGS-1:0] r_grant;
  logic [NUM_TAGS-1:0] b_grant;
  logic r_issue;
  logic r_last_issue;
  logic r_free_slot;
  logic r_take;
  logic r_choose;
  logic stage_valid;
  r_stage_t stage;
  r_beat_t r_push;
  logic [R_COUNT_W-1:0] r_count;
  r_beat_t r_out;
  b_beat_t b_push;
  b_beat_t b_out;
  logic b_push_ready;
  logic burst_decerr;
  logic burst_slverr;
  logic r_fifo_valid;
  logic b_fifo_valid;
  logic r_open;
  logic b_open;
  logic r_held;
  logic b_held;
  logic r_in_burst;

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

  // Choose the next complete read a cycle ahead, never one already chosen
  // The chosen and the running tag are held one-hot and cleared when empty,
  // so no decoder sits in front of the arbiter. The arbiter's grant only
  // reaches the next-tag register, and the tag table is read from that
  // register, so arbitration and lookup fall in different cycles.
  assign r_request = r_ready & ~current_grant & ~next_grant;

  lnc_rr_arb #(
      .N(NUM_TAGS)
  ) u_r_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (r_request),
      .advance(r_choose),
      .grant  (r_grant)
  );

  assign r_info_tag = next_tag;

  // Issue one beat a cycle while the output has room
  assign r_issue = active && (r_count + R_COUNT_W'(stage_valid) < R_COUNT_W'(R_DEPTH));
  assign r_last_issue = r_issue && (beat == current_len);
  assign rob_rd_en = r_issue && !current_error;

  // Start the chosen read with the last beat of the one before
  // The next choice is made in the same cycle, so bursts follow each other
  // without an idle cycle.
  assign r_free_slot = !active || r_last_issue;
  assign r_take = r_free_slot && next_valid;
  assign r_choose = (!next_valid || r_take) && (r_request != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
      next_grant <= '0;
      next_tag   <= '0;
    end else if (r_choose) begin
      next_valid <= 1'b1;
      next_grant <= r_grant;
      next_tag   <= encode(r_grant);
    end else if (r_take) begin
      next_valid <= 1'b0;
      next_grant <= '0;
    end
  end

  // Drive the buffer from a register, because the address fans out to every macro
  assign rob_rd_addr = read_addr;

  assign r_free_valid = r_last_issue;
  assign r_free_tag = current_tag;
  assign rob_free_valid = r_last_issue && !current_local;
  assign rob_free_region = current_region;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      beat <= '0;
      current_grant <= '0;
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= r_issue;
      if (r_take) begin
        active <= 1'b1;
        beat <= '0;
        current_grant <= next_grant;
      end else if (r_last_issue) begin
        active <= 1'b0;
        current_grant <= '0;
      end else if (r_issue) begin
        beat <= beat + LEN_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      current_tag <= next_tag;
      current_id <= r_info_id;
      current_len <= r_info_len;
      current_region <= r_info_rob_region;
      current_local <= r_info_local;
      current_error <= r_info_error;
      current_resp <= r_info_resp;
      read_addr <= r_info_rob_base;
    end else if (r_issue) begin
      read_addr <= read_addr + ROB_AW'(1);
    end
    if (r_issue) begin
      stage <= '{id: current_id, last: r_last_issue, error: current_error, resp: current_resp};
    end
  end

  // Merge buffer data with error beats
  assign r_push = '{
          id: stage.id,
          data: stage.error ? '0 : rob_rd_data[DATA_W-1:0],
          resp: stage.error ? stage.resp : resp_e'(rob_rd_data[DATA_W+:2]),
          last: stage.last
      };

  lnc_axi_ni_fifo #(
      .WIDTH   ($bits(r_beat_t)),
      .DEPTH   (R_DEPTH),
      .RESERVED(1'b1)
  ) u_r_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (stage_valid),
      .in_ready (),
      .in_data  (r_push),
      .out_valid(r_fifo_valid),
      .out_ready(s_axi_rready && r_open),
      .out_data (r_out),
      .count    (r_count)
  );

  assign s_axi_rid   = r_out.id;
  assign s_axi_rdata = r_out.data;
  assign s_axi_rresp = r_out.resp;
  assign s_axi_rlast = r_out.last;

  // Count bursts that carried an error
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_decerr <= 1'b0;
      burst_slverr <= 1'b0;
    end else if (stage_valid) begin
      burst_decerr <= !r_push.last && (burst_decerr || (r_push.resp == RESP_DECERR));
      burst_slverr <= !r_push.last && (burst_slverr || (r_push.resp == RESP_SLVERR));
    end
  end

  // Release write responses in any order
  lnc_rr_arb #(
      .N(NUM_TAGS)
  ) u_b_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (b_ready),
      .advance(b_free_valid),
      .grant  (b_grant)
  );

  // Release a write response while one is ready and the FIFO has room
  // The release tests the requests, not the grant, so it does not wait for the arbiter.
  assign b_info_tag = encode(b_grant);
  assign b_free_valid = (b_ready != '0) && b_push_ready;
  assign b_push = '{id: b_info_id, resp: b_info_resp};

  lnc_axi_ni_fifo #(
      .WIDTH($bits(b_beat_t)),
      .DEPTH(2)
  ) u_b_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (b_free_valid),
      .in_ready (b_push_ready),
      .in_data  (b_push),
      .out_valid(b_fifo_valid),
      .out_ready(s_axi_bready && b_open),
      .out_data (b_out),
      .count    ()
  );

  assign s_axi_bid = b_out.id;
  assign s_axi_bresp = b_out.resp;

  // Start no response while the mesh side is down
  // A response already raised stays up and a started read burst runs to its
  // last beat, because AXI allows neither to be withdrawn.
  assign r_open = mesh_up || r_held || r_in_burst;
  assign b_open = mesh_up || b_held;
  assign s_axi_rvalid = r_fifo_valid && r_open;
  assign s_axi_bvalid = b_fifo_valid && b_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_held <= 1'b0;
      b_held <= 1'b0;
      r_in_burst <= 1'b0;
    end else begin
      r_held <= s_axi_rvalid && !s_axi_rready;
      b_held <= s_axi_bvalid && !s_axi_bready;
      if (s_axi_rvalid && s_axi_rready) begin
        r_in_burst <= !s_axi_rlast;
      end
    end
  end

  // Report error completions
  always_comb begin
    decerr_events = '0;
    slverr_events = '0;
    if (b_free_valid) begin
      decerr_events = 2'(b_push.resp == RESP_DECERR);
      slverr_events = 2'(b_push.resp == RESP_SLVERR);
    end
    if (stage_valid && r_push.last) begin
      if (burst_decerr || (r_push.resp == RESP_DECERR)) begin
        decerr_events = decerr_events + 2'd1;
      end else if (burst_slverr || (r_push.resp == RESP_SLVERR)) begin
        slverr_events = slverr_events + 2'd1;
      end
    end
  end

endmodule
