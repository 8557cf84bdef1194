Danube-D2D die-to-die link controller
=====================================

.. toctree::
   :maxdepth: 2

   architecture
   formats
   interfaces
   link_training
   sideband
   adapter
   phy
   protocol
   errors
   registers
   performance
   common_cells
   integration
   implementation
   test_plan
