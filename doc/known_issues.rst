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

Missed targets
--------------

* Redirect latency: worst 8 cycles (mean 6.99, seed 11) against the required 6, measured by
  ``make test`` in ``redirect_latency`` with the F2 stage built and the cycle-0 overrides of P1 and
  F0 not yet built. The stage was expected to add one cycle to every restart, but the mean grew by
  two (5.03 before it), which was not investigated. Before the F2 stage the worst was 7, 10 of 757
  redirects over (before restarts of unknown length held an instruction until
  the next one is fetched, the same test gave worst 8 and 5 of 765 over). Most restarts reach the
  port in cycle 5. The remaining cases lose the F3 thread slots or their bank to other restarts, or
  have a target whose next instruction lies in the second window, which arrives a cycle after the
  first; restart priority in deliver was added once and cut the worst case from 8 and 175 samples
  over to 5.
* Predecode redirect cost: worst 6 cycles (mean 4.85, seed 12) against the required 4, measured by
  ``make test`` in ``predecode_cost`` with the F2 stage built (mean 3.21 before it). Before the F2
  stage the worst was also 6, 10 of 245 jumps over (5 of 231 before the held instruction of unknown-length
  restarts). The over-limit cases are restarts whose first window loses its bank to an older
  restart, whose target is itself a jump held until the length arrives, or whose target's next
  instruction lies in the second window.
* Clock: worst setup slack -667.0 ps at 3125 ps, with 15,500 of 88,808 endpoints failing,
  measured by ``make synth`` after the F2 stage (-1299.3 ps before it in the same flow). The
  longest path runs from the fetch choice to the cache macro addresses. The deliver stage (skid
  count, end check and lane packing, -602.6 ps) and the aligner's cut from the head-pointer select
  of the window buffer (-461.5 ps) still fail. ``syn/README.rst`` lists
  them. Place and route was not run.

Weaknesses
----------

* Cache builds with fewer than 8 MSHRs or ways are checked only by the MSHR line proof (4 MSHRs, 2
  ways). No simulation test builds them.
* The aligner unit test passes with seed 1, which ``make test`` uses, and fails with other seeds.
  With seed 2 the directed case of a one-parcel taken ``c.j`` before a faulting window does not
  continue at the jump target (before the F2 stage it passed). With seeds 5 and 6 the aligner
  extends a fall-through end inside a 32-bit instruction at parcel 126 where the model closes it
  as stale. Before the F2 stage, seeds 3 to 6 stopped on the assertion for an end at an
  instruction whose upper half is not fetched, which counted a stale end waiting for its
  redirect. The assertion now allows that case.
* Each window record holds 58 bits per parcel position, so the window buffers grew by about 15,000
  flops and ``mnu_align_thread`` holds half of the gates.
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

* The aligner testbench runs with seed 1 only. With seeds 4 and 5 it reports a thread holding a
  window longer than its model allows (seed 5: thread 2 at cycle 4486), which was not investigated.

Not built or not run
--------------------

* Of the revised alignment only the F2 records, the seam decoder and the cut from buffered windows
  are built. The view registers, the end checks per position in F3, the predecode redirect per
  thread from F3, the stop flags and the F4 accept from them, and registered wait classes in F4 are
  not built (see the build status in the architecture document).

* Place and route (``make pnr``), equivalence of routed netlists and the gate-level test were not
  set up or run.
* The test plan has no user cover points yet, so coverage reports only Verilator's line and branch
  points.
