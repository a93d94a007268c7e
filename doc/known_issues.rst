Known issues
============

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - unit bodies
     - only the shared package, the top level and the unit ports exist so far
