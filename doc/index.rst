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
   control
   verification
   design_review
