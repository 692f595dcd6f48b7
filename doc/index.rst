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
   :caption: Project

   verification
   design_review
   known_issues
