Kintamani-MAC
=============

.. toctree::
   :maxdepth: 1

   spec
   regs
   units/host
   units/buf
   units/sched
   units/mac
   units/phy
   units/rx
   units/time
   units/sync
   units/stats
   units/ram
   verification
   design_review
   known_issues
