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
   telemetry
   tlm_frontend
   tlm_sync
   tlm_carrier
   tlm_output
   tlm_control
   verification
   design_review
