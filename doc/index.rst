Alphecca-LBIST
==============

.. toctree::
   :maxdepth: 1

   spec
   units
   verification
   design_review
   fixture
   known_issues
