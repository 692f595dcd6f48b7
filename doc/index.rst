Alphecca-LBIST
==============

.. toctree::
   :maxdepth: 1
   :caption: Logic BIST

   lbist/spec
   lbist/units
   lbist/fixture

.. toctree::
   :maxdepth: 1
   :caption: Memory BIST

   mbist/spec
   mbist/units
   mbist/verification

.. toctree::
   :maxdepth: 1
   :caption: Project

   verification
   design_review
   known_issues
