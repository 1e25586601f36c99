..
   ===========================================================================
   known_issues.rst : open failures, misses and features not yet built
   ===========================================================================

=============
Known issues
=============

1. List
=======

Each line below is a failing test, a missed target, a weakness found by a
test or by reasoning, or a feature not yet built, with its reason.

.. list-table:: Known issues
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Sample-clock drift
     - The pilot phase slope is not removed per tone, so a sample-clock
       offset between the radios accumulates a timing error across a
       superframe (review case SR-2).
   * - Late slip correction
     - A slip found after the next sync is applied to the new superframe as
       well (review case SR-4).
