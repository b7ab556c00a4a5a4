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
  reached only in seed 311 (3 redirects, worst 6). Measured by ``make test``. In 12 further seeds
  (1018 to 12018) the worst was 8 cycles with one or two pending in 3 seeds, and 8 against 7 with
  three pending in seed 6018.
* Redirect latency with all four threads redirected at random, in ``all_threads_redirected``: worst 8
  or 9 cycles against 6 with one or two restarts pending (296 to 315 of 2,031 to 2,137 over), worst 9
  against 7 with three pending (32 to 41 of 3,372 to 3,494 over) and worst 9 against 8 with four
  pending (6 to 9 of 970 to 1,110 over), in all four seeds, measured by ``make test``.
* Predecode redirect cost: worst 5 cycles against the required 4 with one or two restarts pending,
  2 to 6 of 252 to 274 jumps over per seed in ``predecode_cost``, which now runs a copy of
  ``pd_jumps`` on every thread. The few jumps measured with three or four restarts pending (at most
  9 per seed) stayed at 3 cycles. Measured by ``make test``.
* Clock: worst setup slack -1120.2 ps at 3125 ps, with 16,169 of 75,555 endpoints failing,
  measured by ``make synth`` after the predictor slot was picked one cycle ahead (-1056.1 ps and
  18,131 failing on the same run before it; registering the ICOUNT sums was an earlier attempt). The
  predictor units now meet the clock (``mnu_stream_pred`` +570.7 ps, ``mnu_pred_sel`` +307.8 ps,
  predictor macro address pins +1015 ps). The longest paths run through the whole F3 stage (thread
  choice, predecode and lane packing) into the lane register and the squash register, and from the
  fetch choice and the ITLB request to the cache macro addresses and the FTQ fetch pointers.
  ``syn/README.rst`` lists the paths of an earlier run. Place and route was not run.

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
* In 12 extra seeds of each of six predictor and redirect tests, no run killed a restart that PS
  picked or left P1 empty with threads eligible. A back-end redirect on the port keeps PS off its
  thread, and no predecode squash met a thread with a pending restart. Only the reference model's
  self-test feeds these cases.
* No top-level test reaches a 32-bit instruction on the 128th parcel of an entry, because trained
  streams end on instruction boundaries. Only the predecode and aligner unit tests cover the
  closing of such an entry.

Cover points not reached
------------------------

``make coverage`` reports these cover points of the test plan but does not fail on them.

* ``cover:cover_redirect_thread_start_p2``, ``cover:cover_redirect_thread_start_p3``,
  ``cover:cover_redirect_thread_start_f1``, ``cover:cover_redirect_thread_start_f2``,
  ``cover:cover_redirect_thread_start_f3``, ``cover:cover_redirect_thread_start_miss_wait``,
  ``cover:cover_redirect_thread_start_walk_wait``, ``cover:cover_redirect_thread_start_ftq_full``:
  the testbench's back end sends a thread start only to a stopped thread, whose predictions, windows,
  waits and entries the stop has already cleared. The interface allows a thread start to a running
  thread, but no test sends one.
* ``cover:cover_redirect_thread_stop_walk_wait``, ``cover:cover_redirect_thread_stop_ftq_full``: the
  back end stops a thread only after its program has finished and every closed entry has retired,
  while the thread spins in a loop that hits in the ITLB and retires entries. No test stops a thread
  that waits for a walk or has a full FTQ.

Not built or not run
--------------------

* Place and route (``make pnr``), equivalence of routed netlists and the gate-level test were not
  set up or run.
* The back-end redirect does not override P1 in its arrival cycle (cycle 0). Its restart claims P1
  from the squash bus in cycle 1, as before the one-cycle-ahead pick, and the rows of a restart on
  the bus are still hashed in its squash cycle (the predictor address pins have about 0.8 ns of
  slack with it). The fixes that the pipeline revision review ties to the cycle-0 override (T1 in
  the deliver stage, T2, T7 and T12) and the thread control test of T2 were not built.
