=========================
Maratea-C2C Specification
=========================

.. toctree::
   :maxdepth: 2

   overview
   formats
   interface
   protocol
   credits
   units/txbuf
   units/sched
   units/txcred
   units/pack
   units/replay
   units/lane
   units/train
   units/rxchk
   units/rxbuf
   units/credgen
   units/csr
   units/sbfc
   implementation
   formal
   model_link
   model_credit
   verification
   build_b
   design_review
