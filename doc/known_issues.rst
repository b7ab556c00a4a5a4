Known issues
============

This is the project's one list of failing tests, missed targets, weaknesses and features not yet
built. Each line gives the item and its reason. A test named here as ``unit:NAME`` or ``top:NAME``
is run by ``make test`` and reported, but does not fail the run. ``top:NAME`` covers every seed of a
top-level test, and ``top:NAME.sSEED`` one seed.

Failing tests
-------------

* ``top:redirect_latency``: missed target, see below.
* ``top:predecode_cost``: missed target, see below.
* ``top:all_threads_redirected``: missed targets in every class of restarts pending at once, see below.

Missed targets
--------------

* Redirect latency: with one or two restarts pending, worst 7 cycles against the required 6 in
  ``redirect_latency`` (86 to 108 of 812 to 884 redirects over in the four seeds), with every thread
  cut at random. With three pending, worst 7 against 7 (12 to 28 redirects), and four pending were
  reached only in seed 311 (3 redirects, worst 6). Measured by ``make test``.
* Redirect latency with all four threads redirected at random, in ``all_threads_redirected``: worst 8
  or 9 cycles against 6 with one or two restarts pending (296 to 315 of 2,031 to 2,137 over), worst 9
  against 7 with three pending (32 to 41 of 3,372 to 3,494 over) and worst 9 against 8 with four
  pending (6 to 9 of 970 to 1,110 over), in all four seeds, measured by ``make test``.
* Predecode redirect cost: worst 5 cycles against the required 4 with one or two restarts pending,
  2 to 6 of 252 to 274 jumps over per seed in ``predecode_cost``, which now runs a copy of
  ``pd_jumps`` on every thread. The few jumps measured with three or four restarts pending (at most
  9 per seed) stayed at 3 cycles. Measured by ``make test``.
* Clock: worst setup slack -1064.6 ps at 3125 ps, with 16,058 of 75,363 endpoints failing,
  measured by ``make synth`` (the first run gave -1176.9 ps; registering the ICOUNT sums was the
  second attempt). The longest paths run from the fetch choice to the cache macro addresses, from
  the FTQ parcel sum through the policy compare to the predictor row address, and through the
  whole F3 stage (thread choice, predecode and lane packing) in one cycle. ``syn/README.rst`` lists
  them. Place and route was not run.

Weaknesses
----------

* A trial form of ``predecode_cost`` (160 hop lines and a 2,000-iteration spin loop before the hops,
  seed 12) stopped on the aligner assertion "restart entry start changed" for thread 0: a back-end
  redirect at the spin loop's exit opened entry 0 at a ``j`` whose prediction was a fall-through,
  and the predecode redirect of that entry followed seven cycles later. The test in the list uses 64
  hop lines and shorter spins and does not reach the assertion. The cause was not investigated.

* Cache builds with fewer than 8 MSHRs or ways are checked only by the MSHR line proof (4 MSHRs, 2
  ways). No simulation test builds them.
* The aligner's F2 cut path is at the clock limit on its own (about 3.3 ns from the cache response
  register).
* ``short_streams``, which does not judge the predecode redirect cost, reports 550 to 618 of about
  1,000 measured jumps over 4 cycles (worst 7) in its four seeds, most of them in ``short_loops``,
  which has no direct jumps. Whether the model picks the right redirects to measure there was not
  investigated.
* A restart whose prediction ends with a fall-through exactly where the delivered instructions end
  keeps them, correctly, but the random phases of the aligner test never produce an early end; only
  three directed cases cover the rule.
* No top-level test reaches a 32-bit instruction on the 128th parcel of an entry, because trained
  streams end on instruction boundaries. Only the predecode and aligner unit tests cover the
  closing of such an entry.

Not built or not run
--------------------

* Place and route (``make pnr``), equivalence of routed netlists and the gate-level test were not
  set up or run.
