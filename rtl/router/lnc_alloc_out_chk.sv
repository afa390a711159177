// Allocator output stage checker

module lnc_alloc_out_chk #(
    parameter int unsigned NUM_VC = lnc_pkg::NUM_VC_DEFAULT,
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NVC = lnc_pkg::NUM_CLASSES * (NUM_VC + NUM_RVC)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [               NVC-1:0] vc_free,
    input logic [               NVC-1:0] credit_ok,
    input logic                          port_ready,
    input logic                          va_valid,
    input logic [     lnc_pkg::VC_W-1:0] va_vc,
    input logic                          st_valid,
    input logic [     lnc_pkg::VC_W-1:0] st_vc,
    input logic [               NVC-1:0] va_vc_hot,
    input logic [               NVC-1:0] st_vc_hot,
    input logic [lnc_pkg::NUM_PORTS-1:0] st_grant,
    input logic [lnc_pkg::NUM_PORTS-1:0] sa_spec,
    input logic                          nonspec_any,
    input logic                          probe_send
);
  import lnc_pkg::*;

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {va_valid, st_valid, va_valid ? va_vc : '0, st_valid ? st_vc : '0}
  ))
  else $error("unknown grant");

  a_va_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      va_vc_hot == (va_valid ? NVC'(1) << va_vc : '0))
  else $error("one-hot VC grant %b differs from VC %0d", va_vc_hot, va_vc);

  a_st_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_vc_hot == (st_valid ? NVC'(1) << st_vc : '0))
  else $error("one-hot switch grant %b differs from VC %0d", st_vc_hot, st_vc);

  a_va_free :
  assert property (@(posedge clk) disable iff (!rst_n) va_valid |-> vc_free[va_vc])
  else $error("VC %0d handed out while not free", va_vc);

  a_st_credit :
  assert property (@(posedge clk) disable iff (!rst_n) st_valid |-> credit_ok[st_vc] && port_ready)
  else $error("switch grant on VC %0d without credit or ready", st_vc);

  a_spec_with_va :
  assert property (@(posedge clk) disable iff (!rst_n)
      (st_grant & sa_spec) != '0 |-> va_valid && va_vc == st_vc)
  else $error("speculative grant without its VC");

  a_spec_masked :
  assert property (@(posedge clk) disable iff (!rst_n) (st_grant & sa_spec) != '0 |-> !nonspec_any)
  else $error("speculative grant beside a non-speculative request");

  // Recovery VCs belong to the probe unit
  a_va_normal :
  assert property (@(posedge clk) disable iff (!rst_n) va_valid |-> !vc_is_recovery(
      va_vc, NUM_VC, NUM_RVC
  ))
  else $error("recovery VC %0d handed out by VC allocation", va_vc);

  a_probe_slot :
  assert property (@(posedge clk) disable iff (!rst_n) probe_send |-> !st_valid)
  else $error("switch grant beside a waiting probe flit");

endmodule
