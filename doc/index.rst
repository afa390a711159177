Leticia-NoC
===========

Leticia-NoC is a fault-tolerant 2D-mesh network on chip for up to 16 x 16 tiles, with AXI4 and AXI4-Stream network interfaces.

.. toctree::
   :maxdepth: 2

   interface
   architecture
   ni_formats
   stream
   link
   ibuf
   router
   probe
   models
   synthesis
   performance
   verification
   design_review
   known_issues
