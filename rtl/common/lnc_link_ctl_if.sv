// Link status and control toward the router

interface lnc_link_ctl_if;
  import lnc_pkg::*;

  // Status from the link
  logic dead;
  logic tx_ready;
  logic crc_error;
  logic replay;

  // Requests from the router
  logic force_dead;

  modport link(output dead, output tx_ready, output crc_error, output replay, input force_dead);
  modport router(input dead, input tx_ready, input crc_error, input replay, output force_dead);
  modport mon(input dead, input tx_ready, input crc_error, input replay, input force_dead);
endinterface
