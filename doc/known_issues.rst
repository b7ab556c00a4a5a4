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
* ``top:calls_and_tables.s102`` and ``top:calls_and_tables.s302``: a predecode redirect to
  0x807000fe, the last parcel of a window in ``cross_boundaries`` (thread 3), delivers the 32-bit
  instruction there as a compressed one with a zero upper half when the restart's second window
  (line 0x80700100) misses in the cache. Seeds 2 and 202 find the line cached and pass.
* ``top:stale_end``: after the predictor learned a ``c.jr ra`` on the last parcel of a window and the
  code was rewritten into a 32-bit ``addi`` across the window end (with ``fence.i``), the ``addi`` is
  delivered with a zero upper half (0x00000513 for 0x00150513), in every seed. See the stale end
  under Weaknesses.

Missed targets
--------------

* Redirect latency: worst 8 cycles against the required 6 in two of the four seeds of
  ``redirect_latency`` and 7 in the others, 5 to 13 of about 740 redirects over in each, measured
  by ``make test`` with the predictor slot picked one cycle ahead (worst 7 in every seed, 5 to 13
  over, before it; before restarts of unknown length held an instruction until the next one is
  fetched, the same test gave worst 8 and 5 of 765 over). Why two restarts now take 8 cycles was
  not traced. Most restarts reach the
  port in cycle 5. The remaining cases lose the F3 thread slots or their bank to other restarts, or
  have a target whose next instruction lies in the second window, which arrives a cycle after the
  first; restart priority in deliver was added once and cut the worst case from 8 and 175 samples
  over to 5.
* Predecode redirect cost: worst 6 cycles against the required 4, 10 of 245 jumps over, measured by
  ``make test`` in ``predecode_cost`` (5 of 231 before the held instruction of unknown-length
  restarts). The over-limit cases are restarts whose first window loses its bank to an older
  restart, whose target is itself a jump held until the length arrives, or whose target's next
  instruction lies in the second window.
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
* The back-end redirect does not override P1 in its arrival cycle (cycle 0). Its restart claims P1
  from the squash bus in cycle 1, as before the one-cycle-ahead pick, and the rows of a restart on
  the bus are still hashed in its squash cycle (the predictor address pins have about 0.8 ns of
  slack with it). The fixes that the pipeline revision review ties to the cycle-0 override (T1 in
  the deliver stage, T2, T7 and T12) and the thread control test of T2 were not built.
* The test plan has no user cover points yet, so coverage reports only Verilator's line and branch
  points.
