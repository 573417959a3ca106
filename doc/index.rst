Tuloma-MXU
==========

.. toctree::
   :maxdepth: 2

   interface
   microarchitecture
   design_review
   test_plan
