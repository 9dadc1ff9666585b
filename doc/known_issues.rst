Known issues
============

Each line is a missed target, a failing test that stays in the suite, or a
feature not yet built, with its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - 20-frame timing run
     - The make target for the 98-million-cycle measurement is not written
       yet, so the timing target has not been measured over 20 frames.
