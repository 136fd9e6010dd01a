Culiacan-IFU
============

Culiacan-IFU is the instruction fetch unit of an eight-wide RV64GC
out-of-order core. These pages describe its design, its ports and how it is
verified.

.. toctree::
   :maxdepth: 1

   microarchitecture
   interface
   uop_format
   pred
   history
   ftq
   itlb
   icache
   slow_path
   uop_cache
   uop_fill
   verification
   unit_benches
   mutants
   synthesis
   layout
   netlist
   design_review
