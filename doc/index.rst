Sinope-RX
=========

.. toctree::
   :maxdepth: 1

   interface
   microarch
   fe
   fft
   grid
   rs
   chest
   eq
   pss
   sss
   trk
   seq
   verification
   design_review
   known_issues
