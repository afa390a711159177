// Buffer test access to one slot pool

interface lnc_bist_if #(
    parameter int unsigned SLOT_AW = 6,
    parameter int unsigned WORD_W  = 273,
    parameter int unsigned NVC     = 10,
    parameter int unsigned SIDE_W  = 33
);
  import lnc_pkg::*;

  // Raw slot access in idle RAM cycles
  logic                            access_valid;
  logic                            access_write;
  logic [SLOT_AW-1:0]              access_slot;
  logic [ WORD_W-1:0]              access_wdata;
  logic                            access_ready;
  logic                            rdata_valid;
  logic [ WORD_W-1:0]              rdata;
  logic [ SIDE_W-1:0]              access_side_wdata;
  logic [ SIDE_W-1:0]              side_rdata;
  logic                            rdata_written;

  // Service changes, each held until its done pulse
  logic                            take_valid;
  logic [SLOT_AW-1:0]              take_slot;
  logic                            take_done;
  logic                            take_cancel;
  logic                            take_skipped;
  logic                            return_valid;
  logic [SLOT_AW-1:0]              return_slot;
  logic                            return_done;
  logic                            retire_valid;
  logic [SLOT_AW-1:0]              retire_slot;
  logic                            retire_done;

  // Flag check of one VC
  logic [   VC_W-1:0]              check_vc;
  logic                            check_full;
  logic                            check_empty;
  logic [DEPTH_W-1:0]              check_count;
  logic [DEPTH_W-1:0]              check_depth;
  logic [DEPTH_W-1:0]              check_advertised;
  logic                            fail_port;

  // Pool status
  logic [  SLOT_AW:0]              spares_free;
  logic                            corrected_valid;
  logic [SLOT_AW-1:0]              corrected_slot;
  logic                            port_failed;
  logic [  SLOT_AW:0]              retired;
  logic [    NVC-1:0][DEPTH_W-1:0] depths;

  modport engine(
      output access_valid,
      output access_write,
      output access_slot,
      output access_wdata,
      input access_ready,
      input rdata_valid,
      input rdata,
      output access_side_wdata,
      input side_rdata,
      input rdata_written,
      output take_valid,
      output take_slot,
      input take_done,
      output take_cancel,
      input take_skipped,
      output return_valid,
      output return_slot,
      input return_done,
      output retire_valid,
      output retire_slot,
      input retire_done,
      output check_vc,
      input check_full,
      input check_empty,
      input check_count,
      input check_depth,
      input check_advertised,
      output fail_port,
      input spares_free,
      input corrected_valid,
      input corrected_slot,
      input port_failed,
      input retired,
      input depths
  );

  modport pool(
      input access_valid,
      input access_write,
      input access_slot,
      input access_wdata,
      output access_ready,
      output rdata_valid,
      output rdata,
      input access_side_wdata,
      output side_rdata,
      output rdata_written,
      input take_valid,
      input take_slot,
      output take_done,
      input take_cancel,
      output take_skipped,
      input return_valid,
      input return_slot,
      output return_done,
      input retire_valid,
      input retire_slot,
      output retire_done,
      input check_vc,
      output check_full,
      output check_empty,
      output check_count,
      output check_depth,
      output check_advertised,
      input fail_port,
      output spares_free,
      output corrected_valid,
      output corrected_slot,
      output port_failed,
      output retired,
      output depths
  );

  modport mon(
      input access_valid,
      input access_write,
      input access_slot,
      input access_wdata,
      input access_ready,
      input rdata_valid,
      input rdata,
      input access_side_wdata,
      input side_rdata,
      input rdata_written,
      input take_valid,
      input take_slot,
      input take_done,
      input take_cancel,
      input take_skipped,
      input return_valid,
      input return_slot,
      input return_done,
      input retire_valid,
      input retire_slot,
      input retire_done,
      input check_vc,
      input check_full,
      input check_empty,
      input check_count,
      input check_depth,
      input check_advertised,
      input fail_port,
      input spares_free,
      input corrected_valid,
      input corrected_slot,
      input port_failed,
      input retired,
      input depths
  );
endinterface
