.. ============================================================================
.. index.rst : Topazolite-TBR specification
.. ============================================================================

=============================
Topazolite-TBR Specification
=============================

.. toctree::
   :maxdepth: 2

   overview
   interface
   binning
   units
   passes
   render
   numerics
   verification
   testbench
   design_review
