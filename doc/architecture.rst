Minuet-IFU architecture
=======================

Minuet-IFU is a decoupled, stream-predicting fetch unit for four threads. A single-port stream
predictor fills four fetch target queues (FTQs), starting one prediction per cycle, each for a
different thread. Fetch selection takes up to two 32-byte windows per cycle out of the FTQs and
reads them from a 32 KB instruction cache through a shared ITLB. Each window is predecoded at every
parcel position as it arrives, per-thread aligners cut the stream's instructions out of the windows
and check them against the prediction, and the deliver unit packs up to eight instructions from at
most two threads onto the back-end port. The port behaviour is specified in the interface
specification. This document describes how the block is built.

The block runs on one clock, 320 MHz on ASAP7 at the slow corner, with one active-low asynchronous
reset. Every unit takes the configuration struct ``mnu_cfg_t`` and the request and response structs
of ``mnu_pkg``.

Every choice that addresses a RAM is made one cycle ahead, from registered state only, and
registered. In the cycle of the access only restarts can change it, through a shallow override whose
target comes from the redirect port or from a register. Policy inputs (ICOUNT sums, FTQ entry and
parcel counts, wait classes) are registered and compared only in the pick.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - ``mnu_thread_ctl``
     - Run state per thread, the redirect register, redirect arbitration, the squash bus, pending
       restarts and their claim order, the override requests of restarts, aging counters and wait
       classes, ICOUNT sums and the register block
   * - ``mnu_pred_sel``
     - The PS pick of next cycle's P1 user (pending restarts, forced training, the prediction policy,
       then idle-slot training) and the P1 override by restarts
   * - ``mnu_stream_pred``
     - Both predictor levels in single-port SRAM, row valid flops, the three-stage pipeline
   * - ``mnu_path_ras``
     - Live path history, committed return stacks, call nodes, the tagged top pointers, restores and
       pointer rewrites
   * - ``mnu_pred_train``
     - Stream assembly from retirements, the update filter and queue, hysteresis and replacement,
       read-modify-write hazards
   * - ``mnu_ftq``
     - Four 16-entry queues with prediction, fetch and retire pointers, payload and checkpoints, the
       registered offers and counts, and the split of entries into windows
   * - ``mnu_fetch_sel``
     - The FS pick of next cycle's windows per bank, bank conflicts, fill-write slots, aging, epochs,
       the F0 bank override and picks lost to it
   * - ``mnu_itlb``
     - 48-entry fully associative ITLB with two lookups per cycle and two walks
   * - ``mnu_icache``
     - Four banks of tags and data, valid and pseudo-LRU state, eight MSHRs, the AXI read master, the
       per-bank address select
   * - ``mnu_align``
     - F2 marking of arriving windows, per-thread window buffers, instruction boundaries, straddles,
       fault attribution, the end checks that raise predecode redirects, instruction queues
   * - ``mnu_predecode``
     - Decode of one parcel position: RVC expansion, classification, immediate and direct target.
       Instanced once per parcel position and fetch port in F2, and once per thread for the window
       seam in F3
   * - ``mnu_pd_check``
     - The end checks of the eight oldest queued instructions of a chosen thread, the accepted
       prefix and the predecode redirect. Instanced once per F4 pick
   * - ``mnu_deliver``
     - F4 thread choice, the accepted prefix, lane packing, per-thread skid buffers and the back-end
       handshake
   * - ``mnu_ram_sp``
     - Single-port RAM wrapper: flops up to 4,096 bits, ASAP7 macros above

Prediction pipeline
-------------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - PS
     - ``mnu_pred_sel`` picks the user of the next cycle's P1 slot from registered state and registers
       it: the oldest pending restart, a forced training access, the policy's thread, or an idle-slot
       training access.
   * - P1
     - The registered pick addresses both levels, unless a restart overrides it. The first level is
       addressed by the stream start and the second by a hash of start and path history, both taken
       from the picked thread's registered start and history.
   * - P2
     - Both levels return a whole set. Tags are compared. A second-level hit beats a first-level hit.
   * - P3
     - Length, target and end type are final. A return takes the return-stack top. The FTQ entry is
       written with its checkpoint and the fold of the history after it, the aligner of the thread
       takes the length when the entry is its current one, the thread's history and stack top
       advance, and the thread may start again in the next cycle.

PS looks one cycle ahead. A thread is eligible for the next cycle when it runs, is enabled, will
have a free FTQ entry and has no prediction in P1 or P2 and no pending restart. A prediction in P3
does not count, because it leaves in this cycle. The free entry is counted from the registered entry
count, the entry that P3 writes in this cycle and a retirement on the port in this cycle. The
retirement is the one input of the pick, and it enters only the final eligibility mask. With this
rule a thread starts every third cycle (P1 in cycle n, P3 and the PS pick in cycle n + 2, P1 again
in cycle n + 3), so three eligible threads fill every P1 slot. This keeps the predictor-use target
with three threads, and it holds only as long as PS counts a thread in P3 as eligible.

The policies (round robin, ICOUNT, FTQ entries, queued parcels) order the eligible threads by
registered metrics. The ICOUNT sums and the FTQ entry and parcel counts are registered in
``mnu_thread_ctl`` and ``mnu_ftq``, so the policy sees them one cycle old. The FTQ's parcel sum
over 16 entries is its own register stage and never feeds the pick directly.

Restarts claim P1 in age order, back end before predecode within one age. The oldest claim is a
pending restart that PS picked, next the restarts on the squash bus, then a back-end redirect on the
port. A back-end redirect addresses P1 in its arrival cycle (cycle 0). Its first-level row is the
target's bits 9 to 1, and its second-level row is the target's bits 11 to 1 XORed with the 11-bit
fold of the history after the redirected entry, which each FTQ entry keeps for this. The fold is
selected by the port's ``ftq_index``, so the port path is a 16-to-1 select, one XOR and the override
select in front of the address pins. A thread start uses a fold of zero. The full restored history
for the P2 tag compare is registered at the end of cycle 0. A predecode restart addresses P1 in its
squash cycle from rows that ``mnu_thread_ctl`` registered with the squash. A pick that loses P1 to a
restart is not started, and PS picks again. A training access that loses P1 stays in the update
queue, because its grant is the registered pick that was not overridden.

A forced training access, when the update queue is full, takes only a slot with at most two eligible
threads and no restart. Other training accesses use slots that no thread wants.

Each SRAM row holds one set of four ways (valid, 14-bit tag, length, end type, two-bit hysteresis
and a 47-bit target), 300 bits. The SRAM has one port and no write mask, so training always writes a
whole set it has read. A training write to a row that a prediction in P2 or P3 has read marks that
prediction, so its own update is not filtered away.

Fetch pipeline
--------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - FS
     - ``mnu_fetch_sel`` picks next cycle's windows, up to two from two threads or two consecutive
       windows of one thread, in different banks, and registers each pick with its bank, window,
       thread, entry, epoch and class. The FTQ advances its fetch pointer on the pick.
   * - F0
     - Each bank's tag and data address pins take the bank's registered pick, or a restart that
       overrides it. The banks' tags and data of all eight ways are read.
   * - F1
     - Tags and data return, the ITLB translates, tags are compared and permissions checked. A hit
       selects its 256 bits into the response register. A miss allocates or joins an MSHR.
   * - F2
     - The window is marked and written into its thread's window buffer. Every parcel position is
       decoded as if an instruction started there: 32-bit or compressed, the expanded instruction, its
       type and its immediate. The direct target is added for every position.
   * - F3
     - The aligner cuts up to eight instructions of the current entry out of its two oldest buffered
       windows. Each lane selects the decoded record of its position. The end checks, computed for
       every position in parallel with the cut, mark the lane that ends the entry, the held transfers
       and the lane that raises a predecode redirect. The instructions are written into the thread's
       instruction queue.
   * - F4
     - ``mnu_deliver`` chooses up to two threads, accepts the prefix of each thread's oldest eight
       queued instructions that it may deliver, and packs them into lanes, registered onto the port.

A window picked in FS in cycle n is on the address pins in cycle n + 1, and its instructions are on
the port from cycle n + 6. The restart path does not grow with the fifth stage, because a back-end
redirect drives the bank override in its arrival cycle (see Redirects).

Fetch selection
~~~~~~~~~~~~~~~

FS works only from registers. The FTQ registers each thread's offer (first and second window, with
their banks) and forms the next offers for an issue of zero, one or two windows in parallel, so the
late pick only selects among them. ``mnu_thread_ctl`` registers each thread's wait class (urgent,
aged or normal) from the wait counter and the clamped aging limit, the ICOUNT sums and the restart
order. The aligner's free-window count, less the windows in the pick register, F1 and the response
register, is registered too. The classes go in this order: urgent, pending restart, aged, the
policy, then the fill write.

A stall in F1 (miss, walk or fault) advances the thread's epoch at the end of its cycle, which drops
every younger window of the thread already picked. FS and the FTQ rewind see the stall one cycle
later from a register, and the thread is not picked in that cycle.

Bank override
~~~~~~~~~~~~~

In F0 a restart takes a bank from the registered pick in this order: restarts on the squash bus that
have not issued their first window, in restart order, then a back-end redirect on the port. A
restart whose target is the last parcel of a window takes the next bank for its second window as
well. A restart never takes the bank of an urgent pick. Each bank's address is then a three-way
select of the registered pick, the squash-bus target and the port target. A restart takes the
response port of the pick it displaces, else a free port, else port 1.

A pick that loses its bank is not issued. It is recorded like a dropped window: the thread's epoch
advances at the end of the cycle, which drops the thread's younger pick already made for the next
cycle, and in the next cycle the FTQ rewinds the thread to the lost window. A restart's first window
that issues through the override is reported to the FTQ with the squash, which sets the thread's
fetch offset past it. FS counts a squash-bus restart as pending in its own squash cycle, and the
pick is dropped before the register when the override issues the restart's first window in that
cycle.

Alignment
~~~~~~~~~

F2 takes the response register. Each of the 16 parcel positions is decoded by an ``mnu_predecode``
instance, and the records are written into the window buffer with the raw parcels. The last position
of a window holds a 32-bit instruction whose upper half is in the next window, so that position is
decoded again in F3 from both buffered windows, by one instance per thread.

The two oldest windows of a thread are held in fixed view registers, and the buffer shifts into them
when the cut releases a window, so the cut never selects a window by a head pointer and never takes
an arriving window directly. The 32-bit marks are registered with the windows, and the cut walks the
instruction starts from the registered cursor one lane at a time. For every position the checks
against the entry (end position, end type, direct target against the predicted target, direct jump
before the end) are computed from registers beside the walk. Each lane then only selects its
position's record and flags.

A lane that raises a predecode redirect closes the cut, like the entry's last lane. The redirect
goes to ``mnu_thread_ctl`` in the same cycle, with its target from the lane's record and the history
fold of the current entry, which the aligner reads with the entry. The instruction and every older
one stay in the instruction queue. A predecode squash drops the thread's windows and opens the new
entry, and keeps the queue. Up to four predecode redirects, one per thread, can be raised in one
cycle.

Each queued instruction carries its stop flags (held transfer, entry last, redirect, fault). In F4
the accepted prefix of a thread is found from these flags of the eight oldest instructions, so no
decoding is left in F4. Lane positions follow from the thread's registered skid count and the
accepted count, and the back end's ready trims the accepted count late in the cycle.

The length of a restart's entry reaches the aligner from P3 directly, in the cycle it is written,
when the entry is the thread's current one. A re-cut from the oldest queued instruction then runs in
the next cycle.

Build status
^^^^^^^^^^^^

The design does not yet follow this section in full. The F2 records and the seam decoder are
built, and the cut reads only buffered windows, so the F2 stage exists. The cut still selects the
two oldest windows by the head pointer, and the end checks still run in F4. ``mnu_pd_check``
compares each lane's record with the entry's prediction for the thread that F4 picked, finds the
accepted prefix and raises the predecode redirect there, at most one per fetch port. The wait
classes that rank threads in F4 come from ``mnu_thread_ctl``'s registers.

The length of a restart's entry is taken from P3 as described above. Without it the aligner would
learn the length from its FTQ read a cycle after P3, in the cycle of the first cut, and the re-cut
that follows would hold the group back for one more cycle. The back-end redirect does not yet
override P1 and F0 in its arrival cycle, so a restart still claims them from the squash bus in
cycle 1, and with the F2 stage its target reaches the port in cycle 6 rather than 5.

The direct target of a record keeps its bits 20 to 1 and a step of -1, 0 or +1 for bits 47 to
21, because no branch or ``jal`` offset reaches further. The check compares the two parts
separately, so it needs no adder.

Cache and misses
~~~~~~~~~~~~~~~~

The cache has four banks selected by VA bits 6 and 5: a bank holds one half of the lines of every
other set. Each bank has its own tag copy and data, 32 sets of eight ways, so the two ports never
share an array. Four banks rather than two keep loops whose windows alternate between halves of
adjacent lines from colliding on one bank.

ICOUNT order uses the back end's count plus the instructions that the thread holds in the aligner
and deliver. The sum is registered, so both selection policies see counts one cycle old.

A window that misses, needs a walk or faults rewinds its thread's fetch pointer to itself. A per-thread
epoch, carried by every request, drops the thread's younger windows still in flight. A restart's
speculative second window that misses or faults is only dropped, and is fetched again if the stream's
length reaches it. An entry of one parcel that ends taken on a window's last parcel counts the next
window as its own, so the aligner gets the upper half of a 32-bit instruction there.

Redirects
---------

A back-end redirect is registered in cycle 0 and broadcast on the squash bus in cycle 1. A predecode
redirect is raised in F3 when its instruction is cut, and its squash is on the bus in the next
cycle. Each thread has one pending restart, which a later redirect overwrites and a stop clears.
Restarts claim P1 and the banks in one order, by age, back end before predecode within one age, and
a redirect on the port is younger than every restart on the squash bus.

A back-end redirect of any cause but ``fence.i`` and thread stop overrides P1 and F0 in its arrival
cycle. Its epoch advances at the end of cycle 0, so that its own windows match in F1, and F1 drops
windows by epoch alone, never by the squash, so these windows survive the squash in cycle 1. A
redirect on the port also cancels, in cycle 0, the squash-bus override of a predecode restart of its
own thread. In cycle 1 the ITLB masks the entries that an ``sfence.vma`` invalidates in that cycle.
A ``fence.i`` restarts from the squash bus in cycle 1, because its target cannot hit after the
invalidation.

.. list-table:: Back-end redirect, target hits, no other restart pending
   :header-rows: 1

   * - Cycle
     - Work for the redirected thread
   * - 0
     - Redirect on the port, registered. P1 and the bank override take the target. Epoch advances
   * - 1
     - Squash bus, entry i+1 opened, history and stack restored. P2, F1. FS picks the second window
   * - 2
     - P3, entry written and the length passed to the aligner. F2 marks the first window. Second
       window in F0
   * - 3
     - F3 cuts the first window with the length known
   * - 4
     - F4, slots registered on the port
   * - 5
     - First correct-path instruction on the port

.. list-table:: Predecode redirect of an instruction cut in cycle t, target hits
   :header-rows: 1

   * - Cycle
     - Work for the redirected thread
   * - t
     - F3 cuts the jump and raises the redirect. The jump and older instructions are queued
   * - t+1
     - Squash bus. P1 and the bank override take the target. F4 may take the jump, which is on the
       port from t+2
   * - t+2
     - P2, F1
   * - t+3
     - P3, length to the aligner. F2
   * - t+4
     - F3 with the length known
   * - t+5
     - F4
   * - t+6
     - Target instruction on the port

The predecode cost is three cycles when the jump reaches the port in cycle t+2, and less when the
jump waits longer.

.. list-table:: Normal window
   :header-rows: 1

   * - Cycle
     - Work
   * - n
     - FS picks the window and registers it. The FTQ advances
   * - n+1
     - F0, address pins
   * - n+2
     - F1, response register
   * - n+3
     - F2, marked into the window buffer
   * - n+4
     - F3, cut into the instruction queue
   * - n+5
     - F4, packed into the lane register
   * - n+6
     - On the port

While the length of a restart's stream is still unknown in F3, the aligner cuts only the
instructions before the first control transfer and marks that transfer held, and it cuts an
instruction only when it holds the next one whole. An end that turns out to lie among the delivered
instructions therefore closes at an instruction the aligner still holds, and no dropped window is
needed for it. In the tables above the length arrives in time, so nothing is held.

Each restart that is older and needs the same resource (the P1 slot, or the bank of the target)
delays a restart by one cycle, and the two delays overlap. A restart that loses its bank in its
arrival cycle takes it from the squash bus in the next cycle. One that loses again is picked by FS.
P1 is claimed the same way, and a restart's length reaches F3 one cycle later for each cycle its P1
is delayed. Its first instructions before a transfer still go out, and a transfer at the target is held
one cycle. In F4, threads that have not yet delivered since a restart go before aged and other
threads, after urgent ones, two per cycle. With k older restarts pending (k up to 3) the target is
on the port by cycle 5 + k, and the predecode cost is at most 3 + k.

.. list-table:: Latency bounds, target hitting
   :header-rows: 1

   * - Restarts pending at once, this one included
     - Back-end redirect on the port by cycle
     - Predecode cost at most
   * - 1
     - 5
     - 3
   * - 2
     - 6
     - 4
   * - 3
     - 7
     - 5
   * - 4
     - 8
     - 6

A pick of an urgent thread (a wait of 14 cycles or more) counts as one older restart in these
bounds, because the override never takes its bank.

Return stack
------------

The committed stack of each thread has 32 entries and is written only at retirement. A stream
predicted to end in a call becomes a node in its own FTQ entry, holding the return address and a
link to the previous top. The top is a tagged pointer to a committed slot or to a node, and each FTQ
entry checkpoints it. Nothing is overwritten on a wrong path, so restoring the pointer restores the
stack. When a call retires, its address is pushed on the committed stack and every pointer to its
node, including those written in the same cycle, is rewritten to the new slot.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Array
     - Organization
     - Implementation
   * - Predictor level 1
     - 512 rows of one 300-bit set
     - Two row groups of one 256 x 256 and two 256 x 32 macros
   * - Predictor level 2
     - 2,048 rows of one 300-bit set
     - Eight 2048 x 39 macros
   * - Cache data
     - 4 banks x 8 ways x 32 x 256
     - One 64 x 256 macro per way and bank, half used
   * - Cache tags
     - 4 banks x 8 ways x 32 x 44
     - One 64 x 21 and one 64 x 25 macro per way and bank, half used
   * - Cache valid, pseudo-LRU, predictor row valid, FTQ, checkpoints, return stacks, ITLB, MSHRs
     -
     - Flops

The macros come in 64-row shapes only, so the cache's 32-row bank arrays use half of each macro.
This doubles the cache's macro area against two banks, which buys the throughput of the four-bank
layout.

Flow control
------------

Every handshake is valid and ready with no combinational path from ready to valid. Fetch to aligner
uses free-buffer counts, less the windows in the pick register, F1 and the response register.
Redirects, retirements and sideband inputs have no ready and are ignored during reset. All control
state is reset.