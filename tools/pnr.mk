# Layout commands

# Run the OpenROAD flow on laypnr
# The flow copies the synthesized netlist in place of its own synthesis.
# $(1) flow config, $(2) work folder, $(3) top, $(4) netlist, $(5) SDC, $(6) cores, $(7) flow target
pnr_run = mkdir -p $(2) && cd $(2) && \
  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
    OPENROAD_EXE=$$(command -v $(PNR)) NUM_CORES=$(6) \
    PNR_TOP=$(3) PNR_NETLIST=$(abspath $(4)) PNR_SDC=$(abspath $(5)) $(7)
