Idyll-DTS debug and trace subsystem
===================================

.. toctree::
   :maxdepth: 2

   architecture
   stream
   registers
   integration
   common_cells
   regs_uarch
   ite
   pktz
   timestamp
   funnel
   sink_sram
   jtag
   synthesis
   software
   testplan
   known_issues
