// Output VC state and switch grants

interface lnc_ovc_if #(
    parameter int unsigned NVC = 10
);
  import lnc_pkg::*;

  // Output unit state, registered
  logic  [ NVC-1:0] vc_free;
  logic  [ NVC-1:0] credit_ok;
  logic             port_ready;

  // VC allocation in stage 2
  logic             va_valid;
  logic  [VC_W-1:0] va_vc;

  // Switch grant in stage 2; the output unit registers it for stage 3
  logic             st_valid;
  port_e            st_in_port;
  logic  [VC_W-1:0] st_vc;
  logic             st_tail;

  // Output VCs given back unused by heads rerouted to a circuit
  logic  [ NVC-1:0] release_hot;

  modport output_unit(
      output vc_free,
      output credit_ok,
      output port_ready,
      input va_valid,
      input va_vc,
      input st_valid,
      input st_in_port,
      input st_vc,
      input st_tail,
      input release_hot
  );

  modport allocator(
      input vc_free,
      input credit_ok,
      input port_ready,
      output va_valid,
      output va_vc,
      output st_valid,
      output st_in_port,
      output st_vc,
      output st_tail,
      output release_hot
  );

  modport mon(
      input vc_free,
      input credit_ok,
      input port_ready,
      input va_valid,
      input va_vc,
      input st_valid,
      input st_in_port,
      input st_vc,
      input st_tail,
      input release_hot
  );
endinterface
