Known issues
============

This is the project's one list of failing tests, missed targets, weaknesses and features not yet
built. Each line gives the item and its reason. A test named here as ``unit:NAME`` or ``top:NAME``
is run by ``make test`` and reported, but does not fail the run.

Failing tests
-------------

* ``top:traps_and_paging``, ``top:self_modifying``, ``top:axi_errors``, ``top:fetch_fairness``,
  ``top:two_asids``: a restart entry whose prediction ends on a non-transfer, or inside a 32-bit
  instruction, is not redirected when the instructions before its first transfer were delivered
  before the length arrived. The thread then continues at the stale target.
* ``top:redirect_latency``: missed target, see below.
* ``top:predecode_cost``: missed target, see below.

Missed targets
--------------

* Redirect latency: worst 7 cycles against the required 6 (175 of 762 samples over), measured by
  ``make test`` in ``redirect_latency``. Deliver does not give a restarting thread's first group
  priority over other threads for the two F3 thread slots.
* Predecode redirect cost: worst 6 cycles against the required 4 (43 of 230 samples over), measured
  by ``make test`` in ``predecode_cost``.

Weaknesses
----------

* ``icount`` is the combinational sum of the back end's count and the front end's held
  instructions, and feeds both selection policies. Unit synthesis puts the add alone at about
  580 ps, so the policy paths may not meet 320 MHz.
* When a restart's stream length is still unknown, instructions before its first control transfer
  are delivered with the restart entry's index. If the prediction later ends the stream earlier with
  a fall-through end, those instructions carry the wrong entry.
* Extending a 128-parcel fall-through stream by one parcel gives a 129-parcel entry, beyond the
  specified range of 1 to 128.
* A failed half line is retried by the next miss, so a thread woken for the good half of the same
  line can miss again and wait for the refill. No test checks that it cannot starve.

Not built or not run
--------------------

* Place and route, coverage measurement and the formal proofs are not part of ``make`` yet.
