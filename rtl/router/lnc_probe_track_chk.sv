// Datapath monitor checker

module lnc_probe_track_chk #(
    parameter int unsigned NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT,
    localparam int unsigned NRV = lnc_pkg::NUM_CLASSES * NUM_RVC,
    localparam int unsigned NREC_IN = lnc_pkg::NUM_MESH_PORTS * NRV * lnc_probe_pkg::CIRCUIT_TAGS,
    localparam int unsigned NOVC = lnc_pkg::NUM_PORTS * NRV * lnc_probe_pkg::CIRCUIT_TAGS,
    localparam int unsigned DRAIN_W = $clog2(lnc_probe_pkg::DRAIN_CYCLES + 1),
    localparam int unsigned ABORT_W = $clog2(lnc_probe_pkg::ABORT_DELAY + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [NOVC-1:0] flit_sent,
    input logic [NOVC-1:0] tail_sent,
    input logic [NREC_IN-1:0] tail_out,
    input logic [NREC_IN-1:0] record_discard,
    input logic [NREC_IN-1:0][DRAIN_W-1:0] drain_timer,
    input logic [NOVC-1:0][ABORT_W-1:0] abort_timer
);
  import lnc_probe_pkg::*;

  for (genvar e = 0; e < NOVC; e++) begin : g_entry
    a_tail_after_flit :
    assert property (@(posedge clk) disable iff (!rst_n) tail_sent[e] |-> flit_sent[e])
    else $error("tail seen on output VC entry %0d before any flit", e);

    a_abort_delay :
    assert property (@(posedge clk) disable iff (!rst_n) abort_timer[e] <= ABORT_W'(ABORT_DELAY))
    else $error("ABORT timer of entry %0d past its delay", e);
  end

  for (genvar r = 0; r < NREC_IN; r++) begin : g_record
    a_drain_delay :
    assert property (@(posedge clk) disable iff (!rst_n) drain_timer[r] <= DRAIN_W'(DRAIN_CYCLES))
    else $error("drain timer of record %0d past its delay", r);

    // The VC may carry the next circuit once the record's tail has left
    a_no_discard_after_tail :
    assert property (@(posedge clk) disable iff (!rst_n) tail_out[r] |-> !record_discard[r])
    else $error("record %0d discards its VC after its tail", r);
  end
endmodule
