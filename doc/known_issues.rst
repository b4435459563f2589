.. ============================================================================
.. known_issues.rst : open failures, missed targets and missing features
.. ============================================================================

=============================================
Congaree-HN Coherent Home Node: Known Issues
=============================================

1 Open items
============

Each line below is a failing test, a missed target or a feature not yet
built, with its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Poisoned entries can fill a set
     - A set whose unpinned ways are all poisoned answers every miss with
       error 10 until software clears one poisoned line with MakeInvalid, so
       healthy clusters lose service in that set. A separate table for lost
       lines is not built.
