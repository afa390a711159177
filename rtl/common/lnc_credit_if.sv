// Credit and depth channel

interface lnc_credit_if;
  import lnc_pkg::*;

  // One message per cycle; op CREDIT_NONE is idle
  credit_msg_t msg;

  modport tx(output msg);
  modport rx(input msg);
  modport mon(input msg);
endinterface
