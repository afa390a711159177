// Circuit message arbiter of one link

module lnc_circ_mux (
    lnc_circ_if.rx fstate,
    lnc_circ_if.rx probe,
    lnc_circ_if.tx link
);
  import lnc_pkg::*;

  logic fstate_valid;

  // Send fault state first, then probe messages
  // Each source keeps its message until its own ready, so none is lost.
  assign fstate_valid = fstate.msg.op != CIRC_NONE;
  assign link.msg = fstate_valid ? fstate.msg : probe.msg;
  assign fstate.ready = link.ready;
  assign probe.ready = link.ready && !fstate_valid;

endmodule
