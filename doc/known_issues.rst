Known issues
============

Features not yet built, targets not yet met and tests that fail are listed here, one line and a reason each.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Concealment of lost lines
     - Not built. A decoder lane counts lost lines and resumes at the next band start, but writes nothing for the
       missing lines, so the destination keeps old pixels there and CONCEALED_LINES stays zero.
   * - Adaptive rate control
     - Not built. With RATE.ENABLE set, the NEAR of unlocked stripes does not yet follow the budget.
