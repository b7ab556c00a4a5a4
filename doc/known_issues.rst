Known issues
============

This is the project's one list of failing tests, missed targets, weaknesses and features not yet
built. Each line gives the item and its reason. A test named here as ``unit:NAME`` or ``top:NAME``
is run by ``make test`` and reported, but does not fail the run.

Failing tests
-------------

* ``top:redirect_latency``: missed target, see below.
* ``top:predecode_cost``: missed target, see below.

Missed targets
--------------

* Redirect latency: worst 8 cycles against the required 6, 5 of 765 redirects over, measured by
  ``make test`` in ``redirect_latency``. Most restarts reach the port in cycle 5. The remaining
  cases lose the F3 thread slots or their bank to other restarts; restart priority in deliver was
  added once and cut the worst case from 8 and 175 samples over to these 5.
* Predecode redirect cost: worst 6 cycles against the required 4, 5 of 231 jumps over, measured by
  ``make test`` in ``predecode_cost``. The over-limit cases are restarts whose first window loses
  its bank to an older restart, or whose target is itself a jump held until the length arrives.
* Clock: worst setup slack -1064.6 ps at 3125 ps, with 16,058 of 75,363 endpoints failing,
  measured by ``make synth`` (the first run gave -1176.9 ps; registering the ICOUNT sums was the
  second attempt). The longest paths run from the fetch choice to the cache macro addresses, from
  the FTQ parcel sum through the policy compare to the predictor row address, and through the
  whole F3 stage (thread choice, predecode and lane packing) in one cycle. ``syn/README.rst`` lists
  them. Place and route was not run.

Weaknesses
----------

* No test checks the aligner's window release cycle by cycle: mutant M02, which releases a fully
  cut window one cycle late, survives and is waived.
* The aligner's F2 cut path is at the clock limit on its own (about 3.3 ns from the cache response
  register).
* A taken end on a window's last parcel inside a 32-bit instruction, with no older instruction of
  the entry to carry the stale end, passes that instruction with a zero upper half unless the next
  fetched window is the contiguous one. No directed test covers it.
* When a restart's prediction ends the stream among instructions already delivered, the next
  instruction closes the entry through a predecode redirect. If the speculative window that holds
  that instruction was dropped before the length arrived, it is never fetched again and the thread
  waits. The FTQ would have to refetch that window, or an entry would have to close with no
  instruction. No test reaches this case.
* A restart whose prediction ends with a fall-through exactly where the delivered instructions end
  keeps them, correctly, but the random phases of the aligner test never produce an early end; only
  three directed cases cover the rule.
* No top-level test reaches a 32-bit instruction on the 128th parcel of an entry, because trained
  streams end on instruction boundaries. Only the predecode and aligner unit tests cover the
  closing of such an entry.
* A failed half line is retried by the next miss, so a thread woken for the good half of the same
  line can miss again and wait for the refill. No test checks that it cannot starve.

Not built or not run
--------------------

* Place and route (``make pnr``), equivalence of routed netlists and the gate-level test were not
  set up or run.
* The test plan has no user cover points yet, so coverage reports only Verilator's line and branch
  points.
