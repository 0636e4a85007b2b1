Known issues
============

Every failing test, missed target and feature not yet built is listed here with its
reason. The test runner reads the first table and reports those tests as known
failures, which do not fail CI.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Reason

Missed targets and missing features
-----------------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
