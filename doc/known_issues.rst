Known issues
============

This list holds every failing test, missed target and missing feature of the current build, each with a
line and a reason. A release has all its features and no known data corruption or hang.

Failing tests
-------------

``make test`` reads this section. A test listed here still runs, and its failure is reported as expected
and does not fail the run. A listed test that passes is reported too, so that its entry can be removed.
An entry names a whole test (``qr_basic``) or one case of it (``qr_basic.test_rank_deficient``),
followed by a colon and the reason, as a bullet at the start of a line::

    * ``qr_basic.test_rank_deficient``: the pivot floor is not applied yet

There are no failing tests.

Missed targets and missing features
-----------------------------------

None so far.
