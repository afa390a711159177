// Circuit control of one output port

interface lnc_probe_out_if #(
    parameter int unsigned NVC = 10
);
  import lnc_pkg::*;

  // Probe flit for the output register; it takes no credit
  logic             send_valid;
  logic  [VC_W-1:0] send_vc;
  head_t            send_head;
  logic             send_ready;

  // Every credit of the downstream VC has returned
  logic  [ NVC-1:0] credit_full;

  modport probe(
      output send_valid,
      output send_vc,
      output send_head,
      input send_ready,
      input credit_full
  );

  modport datapath(
      input send_valid,
      input send_vc,
      input send_head,
      output send_ready,
      output credit_full
  );

  modport mon(
      input send_valid,
      input send_vc,
      input send_head,
      input send_ready,
      input credit_full
  );
endinterface
