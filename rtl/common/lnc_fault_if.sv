// Fault map distribution

interface lnc_fault_if;
  import lnc_pkg::*;

  fault_map_t map;
  logic       changed;
  tile_set_t  reach;

  modport source(output map, output changed, output reach);
  modport sink(input map, input changed, input reach);
endinterface
