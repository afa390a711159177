// Buffer test access to one slot pool

interface lnc_bist_if #(
    parameter int unsigned SLOT_AW = 6,
    parameter int unsigned WORD_W  = 300
);
  import lnc_pkg::*;

  // Raw slot access in idle RAM cycles
  logic               access_valid;
  logic               access_write;
  logic [SLOT_AW-1:0] access_slot;
  logic [ WORD_W-1:0] access_wdata;
  logic               access_ready;
  logic               rdata_valid;
  logic [ WORD_W-1:0] rdata;

  // Service changes
  logic               take_valid;
  logic [SLOT_AW-1:0] take_slot;
  logic               take_done;
  logic               return_valid;
  logic [SLOT_AW-1:0] return_slot;
  logic               retire_valid;
  logic [SLOT_AW-1:0] retire_slot;

  // Depth changes
  logic               shrink_valid;
  logic [   VC_W-1:0] shrink_vc;
  logic               grow_valid;
  logic [   VC_W-1:0] grow_vc;

  // Flag check of one VC
  logic [   VC_W-1:0] check_vc;
  logic               check_full;
  logic               check_empty;
  logic [DEPTH_W-1:0] check_count;
  logic [DEPTH_W-1:0] check_count_shadow;
  logic [DEPTH_W-1:0] check_depth;

  // Pool status
  logic [  SLOT_AW:0] spares_free;
  logic               corrected_valid;
  logic [SLOT_AW-1:0] corrected_slot;
  logic               port_failed;

  modport engine(
      output access_valid,
      output access_write,
      output access_slot,
      output access_wdata,
      input access_ready,
      input rdata_valid,
      input rdata,
      output take_valid,
      output take_slot,
      input take_done,
      output return_valid,
      output return_slot,
      output retire_valid,
      output retire_slot,
      output shrink_valid,
      output shrink_vc,
      output grow_valid,
      output grow_vc,
      output check_vc,
      input check_full,
      input check_empty,
      input check_count,
      input check_count_shadow,
      input check_depth,
      input spares_free,
      input corrected_valid,
      input corrected_slot,
      input port_failed
  );

  modport pool(
      input access_valid,
      input access_write,
      input access_slot,
      input access_wdata,
      output access_ready,
      output rdata_valid,
      output rdata,
      input take_valid,
      input take_slot,
      output take_done,
      input return_valid,
      input return_slot,
      input retire_valid,
      input retire_slot,
      input shrink_valid,
      input shrink_vc,
      input grow_valid,
      input grow_vc,
      input check_vc,
      output check_full,
      output check_empty,
      output check_count,
      output check_count_shadow,
      output check_depth,
      output spares_free,
      output corrected_valid,
      output corrected_slot,
      output port_failed
  );
endinterface
