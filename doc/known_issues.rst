Known issues
============

Each line is a limit, a missed target, a failing test or a feature not yet
built, with its reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Group sizes 1 to 3 at 3,276 subcarriers are refused
     - They need 3,276, 1,638 or 1,092 groups, more than the 1,024 entries of a bank. The requirements fix both numbers, so such a commit is refused with a COMMIT_ERR reason
