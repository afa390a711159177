// Fault map distribution

interface lnc_fault_if;
  import lnc_pkg::*;

  fault_map_t map;
  logic       changed;

  modport source(output map, output changed);
  modport sink(input map, input changed);
endinterface
