Cotinga-RSP
===========

.. toctree::
   :maxdepth: 1

   interface
   datapath
   fft
   units
   backend
   design_review
   verification
   verification_tests
   verification_fft
   test_plan
   synthesis
