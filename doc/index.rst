Tuloma-MXU
==========

.. toctree::
   :maxdepth: 2

   interface
   numerics
   microarchitecture
   design_review
