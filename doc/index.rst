Mashhad-BTR
===========

.. toctree::
   :maxdepth: 1

   design
   interface
   frontend
   decimation
   tracking
   acquisition
   holdover
   measurement
   records
   control
   verification
   design_review
