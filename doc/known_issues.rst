Known issues
============

This list holds every test that fails, every target that is not met and every feature that is not
built yet, one line each with its reason. The test runner reads the test names in the first table
and reports those tests as known failures instead of failing CI.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason
