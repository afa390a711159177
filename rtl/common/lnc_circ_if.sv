// Circuit and fault-state message channel

interface lnc_circ_if;
  import lnc_pkg::*;

  // Message moves when op is not CIRC_NONE and ready is high
  circ_msg_t msg;
  logic      ready;

  modport tx(output msg, input ready);
  modport rx(input msg, output ready);
  modport mon(input msg, input ready);
endinterface
