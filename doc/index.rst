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
   axi_tracker
   bte
   filter
   dtrace
   pmu
   pktz
   timestamp
   ts_link
   funnel
   sink_sram
   sink_mem
   tport
   trig
   ctm
   pwr
   sys_src
   jtag
   auth
   synthesis
   software
   testplan
   formal
   coverage
   known_issues
   release_notes
