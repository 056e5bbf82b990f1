Bamberg-TCSPC
=============

.. toctree::
   :maxdepth: 1

   architecture
   interface
   registers
   result_store
   ingress
   accumulator
   peak
   fine
   sequencer
   verification
   formal
   synthesis
   layout
   design_review
