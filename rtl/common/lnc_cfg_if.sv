// Configuration and events between registers and the mesh side

interface lnc_cfg_if;
  import lnc_pkg::*;

  mesh_cfg_t      cfg;
  router_events_t events;

  modport regs(output cfg, input events);
  modport unit(input cfg, output events);
endinterface
