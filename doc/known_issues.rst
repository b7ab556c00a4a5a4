Known issues
============

This is the project's one list of failing tests, missed targets, weaknesses and features not yet
built. Each line gives the item and its reason. A test named here as ``unit:NAME`` or ``top:NAME``
is run by ``make test`` and reported, but does not fail the run.

* Place and route, synthesis timing, coverage, formal proofs and mutants are not set up yet. The
  per-landing checks are lint, unit and top-level tests, and elaboration.
