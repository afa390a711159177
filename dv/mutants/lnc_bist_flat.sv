// Slot test engine with flat ports

module lnc_bist_flat
  import lnc_pkg::*;
  import lnc_ibuf_pkg::*;
#(
    parameter int unsigned FLIT_W = FLIT_W_DEFAULT,
    parameter int unsigned NUM_VC = NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = NUM_RVC_DEFAULT,
    parameter int unsigned VC_DEPTH = VC_DEPTH_DEFAULT,
    parameter int unsigned RVC_DEPTH = RVC_DEPTH_DEFAULT,
    parameter bit LOCAL = 1'b0,
    localparam int unsigned NVC = NUM_CLASSES * (NUM_VC + NUM_RVC),
    localparam int unsigned SLOT_AW = slot_addr_w(NUM_VC, NUM_RVC, VC_DEPTH, RVC_DEPTH, LOCAL),
    localparam int unsigned WORD_W = slot_word_w(FLIT_W)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  mesh_cfg_t                            cfg,
    output logic                                 event_retired,
    output logic                                 access_valid,
    output logic                                 access_write,
    output logic      [SLOT_AW-1:0]              access_slot,
    output logic      [ WORD_W-1:0]              access_wdata,
    input  logic                                 access_ready,
    input  logic                                 rdata_valid,
    input  logic      [ WORD_W-1:0]              rdata,
    output logic      [ SIDE_W-1:0]              access_side_wdata,
    input  logic      [ SIDE_W-1:0]              side_rdata,
    input  logic                                 rdata_written,
    output logic                                 take_valid,
    output logic      [SLOT_AW-1:0]              take_slot,
    input  logic                                 take_done,
    output logic                                 take_cancel,
    input  logic                                 take_skipped,
    output logic                                 return_valid,
    output logic      [SLOT_AW-1:0]              return_slot,
    input  logic                                 return_done,
    output logic                                 retire_valid,
    output logic      [SLOT_AW-1:0]              retire_slot,
    input  logic                                 retire_done,
    output logic      [   VC_W-1:0]              check_vc,
    input  logic                                 check_full,
    input  logic                                 check_empty,
    input  logic      [DEPTH_W-1:0]              check_count,
    input  logic      [DEPTH_W-1:0]              check_depth,
    input  logic      [DEPTH_W-1:0]              check_advertised,
    output logic                                 fail_port,
    input  logic      [  SLOT_AW:0]              spares_free,
    input  logic                                 corrected_valid,
    input  logic      [SLOT_AW-1:0]              corrected_slot,
    input  logic                                 port_failed,
    input  logic      [  SLOT_AW:0]              retired,
    input  logic      [    NVC-1:0][DEPTH_W-1:0] depths
);

  lnc_bist_if #(
      .SLOT_AW(SLOT_AW),
      .WORD_W (WORD_W),
      .NVC    (NVC),
      .SIDE_W (SIDE_W)
  ) bist ();

  // Connect the engine side
  assign access_valid = bist.access_valid;
  assign access_write = bist.access_write;
  assign access_slot = bist.access_slot;
  assign access_wdata = bist.access_wdata;
  assign bist.access_ready = access_ready;
  assign bist.rdata_valid = rdata_valid;
  assign bist.rdata = rdata;
  assign access_side_wdata = bist.access_side_wdata;
  assign bist.side_rdata = side_rdata;
  assign bist.rdata_written = rdata_written;
  assign take_valid = bist.take_valid;
  assign take_slot = bist.take_slot;
  assign bist.take_done = take_done;
  assign take_cancel = bist.take_cancel;
  assign bist.take_skipped = take_skipped;
  assign return_valid = bist.return_valid;
  assign return_slot = bist.return_slot;
  assign bist.return_done = return_done;
  assign retire_valid = bist.retire_valid;
  assign retire_slot = bist.retire_slot;
  assign bist.retire_done = retire_done;
  assign check_vc = bist.check_vc;
  assign bist.check_full = check_full;
  assign bist.check_empty = check_empty;
  assign bist.check_count = check_count;
  assign bist.check_depth = check_depth;
  assign bist.check_advertised = check_advertised;
  assign fail_port = bist.fail_port;
  assign bist.spares_free = spares_free;
  assign bist.corrected_valid = corrected_valid;
  assign bist.corrected_slot = corrected_slot;
  assign bist.port_failed = port_failed;
  assign bist.retired = retired;
  assign bist.depths = depths;

  lnc_bist #(
      .FLIT_W   (FLIT_W),
      .NUM_VC   (NUM_VC),
      .NUM_RVC  (NUM_RVC),
      .VC_DEPTH (VC_DEPTH),
      .RVC_DEPTH(RVC_DEPTH),
      .LOCAL    (LOCAL)
  ) u_bist (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .bist         (bist.engine),
      .event_retired(event_retired)
  );

endmodule
