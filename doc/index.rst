Axial-L2C
=========

Axial-L2C is a banked, non-blocking, write-back shared L2 system cache with AXI4 requester and
manager ports and an APB4 register port.

.. toctree::
   :maxdepth: 2
   :caption: Contents

   architecture
   interfaces
   registers
   integration
   testplan

.. toctree::
   :maxdepth: 1
   :caption: Units
   :glob:

   units/*
