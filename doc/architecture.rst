Minuet-IFU architecture
=======================

Minuet-IFU is a decoupled, stream-predicting fetch unit for four threads. A single-port stream
predictor fills four fetch target queues (FTQs), starting one prediction per cycle, each for a
different thread. Fetch selection takes up to two 32-byte windows per cycle out of the FTQs and reads
them from a 32 KB instruction cache through a shared ITLB. Every window is predecoded at each parcel
position as it arrives, per-thread aligners cut instructions out of the windows, the checks compare
them with the prediction, and the deliver unit packs up to eight instructions
from at most two threads onto the back-end port. The port behaviour is specified in the interface
specification. This document describes how the block is built.

The block runs on one clock, 320 MHz on ASAP7 at the slow corner, with one active-low asynchronous
reset. Every unit takes the configuration struct ``mnu_cfg_t`` and the request and response structs
of ``mnu_pkg``.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - ``mnu_thread_ctl``
     - Run state per thread, the redirect register, redirect arbitration, the squash bus, pending
       restarts and their claim order, aging counters, ICOUNT sums and the register block
   * - ``mnu_pred_sel``
     - The P1 choice: restarts, forced training, the prediction policy, then idle-slot training
   * - ``mnu_stream_pred``
     - Both predictor levels in single-port SRAM, row valid flops, the three-stage pipeline
   * - ``mnu_path_ras``
     - Live path history, committed return stacks, call nodes, the tagged top pointers, restores and
       pointer rewrites
   * - ``mnu_pred_train``
     - Stream assembly from retirements, the update filter and queue, hysteresis and replacement,
       read-modify-write hazards
   * - ``mnu_ftq``
     - The four thread queues, the entry read ports and the registered retirement
   * - ``mnu_ftq_thread``
     - One thread's 16-entry queue with prediction and retire pointers, restart entries, payload and
       checkpoints
   * - ``mnu_ftq_fetch``
     - One thread's fetch pointer and the split of its entries into offered windows, with stall
       rewinds
   * - ``mnu_fetch_sel``
     - The pick of up to two windows for the next cycle, the pick register, bank conflicts,
       fill-write slots and their aging, room, epochs
   * - ``mnu_fetch_issue``
     - The F0 issue of the registered picks and the per-bank override by restarts on the squash bus
   * - ``mnu_itlb``
     - 48-entry fully associative ITLB with two lookups per cycle and two walks
   * - ``mnu_icache``
     - Four banks of tags and data, valid and pseudo-LRU state, eight MSHRs, the AXI read master
   * - ``mnu_align``
     - The F2 decode of both fetch ports, one aligner slice per thread and their shared logic
   * - ``mnu_align_share``
     - The aligner's shared logic: the F2 check of each thread's windows against its epoch of the
       F1 cycle, the zeroed data of a faulting window, the grants of the FTQ read and extension
       ports with the extension registers, and the one-hot free counts
   * - ``mnu_align_thread``
     - One thread's slice, with the thread number as a parameter: its window buffer, cut and
       instruction queue
   * - ``mnu_align_window``
     - The thread's window buffer with a decoded record for every parcel position, the view of its
       two oldest windows and the decode of their seam
   * - ``mnu_align_cut``
     - The entry being cut and the next one with their FTQ reads, instruction boundaries, straddles,
       entry ends, fault attribution and the end check of each cut lane
   * - ``mnu_align_queue``
     - The thread's 16-entry instruction queue and the group that it offers to F4
   * - ``mnu_align_redirect``
     - The predecode redirect of one thread in F3, from checks of every view position made beside
       the walk
   * - ``mnu_predecode``
     - Decode of one parcel position: RVC expansion, classification and the direct target
   * - ``mnu_pd_end``
     - The check of one cut instruction against its entry's prediction: hold, stop, close before an
       overlong instruction, and the redirect fields
   * - ``mnu_pd_check``
     - The accepted prefix of one thread's group from the stored checks
   * - ``mnu_deliver``
     - Thread choice for F4, lane packing, per-thread skid buffers and the back-end handshake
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
       the pick: the oldest pending restart, a forced training access, the policy's thread, or an
       idle-slot training access. The first- and second-level rows of every thread are registered
       beside it, and P1 selects the picked thread's rows.
   * - P1
     - The registered pick addresses both levels, unless a restart on the squash bus overrides it.
       The first level is addressed by the stream start and the second by a hash of start and path
       history.
   * - P2
     - Both levels return a whole set. Tags are compared. A second-level hit beats a first-level hit.
   * - P3
     - Length, target and end type are final. A return takes the return-stack top. The FTQ entry is
       written with its checkpoint, the thread's history and stack top advance, and the thread may
       start again in the next cycle.

PS looks one cycle ahead. A thread is eligible for the next cycle when it runs, is enabled, will have
a free FTQ entry and has no prediction in P1 or P2 and no pending restart. A prediction in P3 does not
count, because it leaves in this cycle. A thread that a back-end redirect on the port squashes in the
next cycle is not picked, neither for a prediction nor for its pending restart, because its pick would
die there and, after a stop, leave the slot empty. With this rule a thread starts every third cycle
(P1 in cycle n, P3 and the PS pick in cycle n + 2, P1 again in cycle n + 3), so three eligible threads
fill every P1 slot.

PS takes each thread's next start, history and room from the units that own them: ``mnu_ftq``
gives the start after this cycle's P3 write or squash and whether an entry will be free, and
``mnu_path_ras`` gives the history after them. ``mnu_thread_ctl`` gives the enable after a
``THREAD_ENABLE`` write of this cycle. A retirement on the port always leaves room, so it enters the
room flag only through its last OR. PS hashes the rows of every thread in parallel and selects the
picked thread's rows with the pick. Training accesses carry the rows that ``mnu_pred_train`` stored
with each update, so no hash sits in front of the address pins.

The policies (round robin, ICOUNT, FTQ entries, queued parcels) order the eligible threads by
registered metrics. The ICOUNT sums and the FTQ entry and parcel counts are registered in
``mnu_thread_ctl`` and ``mnu_ftq``, so the policy sees them one cycle old. The FTQ's parcel sum over
16 entries is its own register stage and never feeds the pick directly.

Restarts claim P1 in deadline order (see Redirects), back end before predecode within one deadline,
and the lowest thread first among restarts of one deadline and source. A pending restart that PS picked is the oldest claim, next come
the restarts on the squash bus. A restart on the bus claims P1 in its squash cycle, as before, so the
redirect latency does not grow. Its rows are hashed in that cycle from the squash target and the
restored history. A pick that loses P1 to a restart, or whose thread is squashed, is not started, and
PS picks again. A restart that loses P1 on the bus is picked by PS for the next cycle. When a squash
kills a picked restart, a restart that PS passed over for it is older than every restart on the bus,
so P1 stays empty in that cycle and PS picks the passed-over restart next. Such a squash can only be a
predecode squash, because PS sees the back-end redirects. Only a restart that PS could have picked for
that cycle, and whose own thread is not squashed in it, counts as passed over. Without one, the
restarts on the bus claim P1 as usual. A restart that waits for a free entry can be picked in the
cycle of the retirement that frees the entry, so it takes P1 one cycle after that retirement at the
earliest. A predecode redirect raised in the PS cycle is not seen by the pick (its path from F3 is too
long), so its thread's pick dies in the squash cycle and its restart takes P1 instead.

A back-end redirect on the port cancels every restart of its thread in its own cycle, because the
squash of the next cycle would kill them. ``mnu_thread_ctl`` drops the thread's predecode redirect of
that cycle, and ``mnu_pred_sel`` keeps the thread's restart on the squash bus out of P1, does not start
a picked restart of the thread and does not hold P1 empty for a passed-over one. P1 then goes to the
restarts of the other threads, and the back-end restart claims P1 from the squash bus in the next
cycle. To keep ``redirect_i`` off the long path, ``mnu_pred_sel`` forms the next pick for every set
of redirected threads from its other inputs, and the decoded redirect only selects one of them in front
of the pick register. A training
access that loses P1 stays in the update queue, because it is granted only in P1. The training offer
in P1 is the current one, with its own stored rows, so an offer that changed since the pick is still
served.

A forced training access, when the update queue is full, takes only a slot with at most two eligible
threads and no restart. PS does not pick it in a cycle whose P1 grants a training access, because the
offer it sees may be the one leaving. Other training accesses use slots that no thread wants.

Each SRAM row holds one set of four ways (valid, 14-bit tag, length, end type, two-bit hysteresis and
a 47-bit target), 300 bits. The SRAM has one port and no write mask, so training always writes a whole
set it has read. A training write to a row that a prediction in P2 or P3 has read marks that
prediction, so its own update is not filtered away.

Fetch pipeline
--------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - FP
     - ``mnu_fetch_sel`` picks up to two windows for the next cycle from registered state, from two
       threads or two consecutive windows of one thread, in different banks, and registers them.
   * - F0
     - The registered picks are issued, unless a restart on the squash bus takes their bank or port.
       The banks' tags and data of all eight ways are addressed.
   * - F1
     - Tags and data are read, the ITLB translates, tags are compared and permissions checked. A hit
       selects its 256 bits into the response register. A miss allocates or joins an MSHR.
   * - F2
     - Every parcel position of the window is decoded as if an instruction started there, and the
       window is written into its thread's buffer with the records.
   * - F3
     - The thread's aligner cuts the stream's instructions out of its two oldest buffered windows.
       Each instruction takes the record of its position, is checked against its entry and is
       written into the thread's instruction queue with the result. The first cut instruction that
       redirects raises the thread's predecode redirect.
   * - F4
     - The accepted prefix of each thread's oldest eight queued instructions follows from the
       stored checks. Up to two threads are chosen, and their accepted instructions are packed into
       lanes and registered onto the port.

Each of the 16 parcel positions of a window has its own ``mnu_predecode`` instance per fetch port. A
record holds the length of the instruction, its expanded form, its type and its direct target. The
target keeps bits 20 to 1 and a step of -1, 0 or +1 for bits 47 to 21, because no branch or ``jal``
offset reaches further, so the check compares the two parts without an adder. The window buffer
keeps only the type and the target of each record (25 bits a position), because the length and the
expanded form follow from the parcels: each cut lane expands its own instruction again after it is
selected. The last position of a window holds a 32-bit instruction whose upper half lies in the
next window, so each thread decodes that seam again for every buffer slot, with the first parcel of
the slot after it, and the oldest window's select picks one of these records. Only a 32-bit
instruction takes the seam record, because a 16-bit one there keeps the record of F2. The cut
never takes an arriving window directly. A window therefore waits one cycle in the buffer, which
keeps decode and cut in separate cycles. The flags that the cut walks on (the window belongs to the
current entry, a parcel opens a 32-bit instruction, the window follows the one before it, its fault)
are worked out for every slot from the buffer's registers. One-hot selects that turn with the buffer
head pick those of the two oldest windows, and the windows themselves, so the walk does not wait for
the head's adder. The walk moves the cut lanes' one-hot starts by one instruction, or by two or four
at once with distances worked out from the parcels, so the last lane is two moves from the
cursor.

Every position has its cut flags worked out twice against the entry end, as the end stands and cut
short in front of a 32-bit instruction whose upper half was never fetched, because that test waits
for the starts of all lanes. Each lane picks both with its start, and the test only chooses between
them. A length that P3 writes in the cycle is only taken with nothing of the entry cut, so its end
is marked by comparing the length with each position's distance from the cursor. Every cut lane
before the last one passed, so only the last can end the entry or fault, and the finish and the
window release are worked out for each count of cut lanes and picked by the count.

Each cut lane has a ``mnu_pd_end`` instance that compares the instruction with its entry's end
(type, direct target against the predicted target, direct jump before the end) and stores the result
in the queue beside the instruction. The queued fields are fixed once written, because a re-cut after
the length arrives writes the queue again from its oldest instruction. In F4 each thread has its own
``mnu_pd_check``, which walks the stored flags of its group to find the accepted prefix. This runs
beside the thread choice, which then selects the take and slots of the chosen threads. The accepted
prefix ends at a redirecting instruction and in front of an overlong one.

.. list-table::
   :header-rows: 1

   * - Stored field
     - Meaning
   * - ``redirect``
     - The instruction ends its entry differently from the prediction, or is a direct jump before
       the end
   * - ``hold``
     - A transfer whose entry length is not known yet, held back
   * - ``stop``
     - Nothing after it is accepted (redirect or fault)
   * - ``overlong``
     - A 32-bit instruction at parcel 128, which closes the entry in front of it
   * - ``pred_taken``
     - The slot's predicted-taken bit
   * - ``length``, ``end_type``, ``target``
     - The redirect's fields, or those of the close for an overlong instruction

The P3 write of a restart's entry (length, end type and target) reaches the aligner in the cycle it
is written, while the thread's current entry waits for its length. P3 writes no result of a thread
squashed in that cycle, and the predictor drops the thread's predictions in P2 and P3, so no result
of an earlier restart reaches the aligner after a squash. The squash also clears the entry, the
queue and a pending re-cut. If nothing of the entry has been cut yet, the cut of the write cycle uses
the whole write, so a restart that took P1 a cycle after its squash still has its end for its first
cut and is not cut again. Otherwise the cut of that cycle is still made without the length, and the
next cycle re-cuts the entry.

While the length is unknown, the aligner cuts only from the entry's own two oldest windows, only an
instruction whose successor it holds whole, and releases none of the windows, and the checks mark
every transfer ``hold``. The re-cut moves the cut point back to the oldest queued instruction and the
queue tail back to the head, and cuts again from there against the known end, writing the slots in
place. The entry's windows stay in view until then, so the queue keeps the view position of each
instruction, and the re-cut takes its start from the oldest one. The queue registers the position
and offset of the instruction that will be oldest after each take, so the start leaves a register. Instructions queued past those it writes are dropped, among them anything past the end, and
the cut goes on from where the re-cut stopped in the following cycles, releasing windows as usual.
In the re-cut cycle F4 sees only the queued instructions that end two parcels or more before the
entry end, with the checks made without the length. A transfer among them is held and ends the
accepted prefix, and the re-cut rewrites every slot, so a held transfer can become clear (a branch
not at the end) or a redirect (a direct jump). The re-cut writes every instruction F4 can see in that
cycle, so the take never passes what it writes, which an assertion checks. A fall-through end inside
a 32-bit instruction needs the next entry to choose between an extension and a stale end, and the
next entry is read only once the length is known. The cut then stops in front of the straddling
instruction until that read returns, and a next entry one parcel long gives a stale end.

The cache has four banks selected by VA bits 6 and 5: a bank holds one half of the lines of every
other set. Each bank has its own tag copy and data, 32 sets of eight ways, so the two ports never share
an array. Four banks rather than two keep loops whose windows alternate between halves of adjacent
lines from colliding on one bank.

ICOUNT order uses the back end's count plus the instructions that the thread holds in the aligner and
deliver. The sum is registered, so both selection policies see counts one cycle old.

FP looks one cycle ahead, as PS does for the predictor. It reads the FTQ offers, which the FTQ forms
from its fetch pointer and entry registers, the registered classes and order of ``mnu_thread_ctl``
and the aligner's registered free count, and registers its two picks with their epochs. The FTQ
moves its fetch pointer past the picked windows in the pick cycle, so the next pick sees the windows
after them. Nothing arriving late in the cycle (an F1 stall, the back-end redirect on the port, the
outcome of the override) enters the pick. A pick made in a cycle in which its thread stalls, or in
which its thread's earlier pick loses its bank, is killed before it issues, because the FTQ rewinds
that thread at the end of the cycle.

The pick ranks threads by class (urgent, restart, aged, then the rest) and inside a class by wait
count, restart age or, under the ICOUNT policy, ICOUNT. ``mnu_thread_ctl`` computes this order for
every pair of threads from its next state and registers it, and registers it a second time as if no
thread were urgent, so ``mnu_fetch_sel`` compares no count and only breaks the remaining ties by
round robin. The second order ranks a squashed, served or yielding urgent thread inside the class
below Urgent as any other member of that class. ``mnu_align_share`` also gives the registered free
count in one-hot form, so the room test is a selection. The room counts the windows in the pick register
and those issued in the last two cycles, which the free count does not include yet. The second slot
is picked for every possible first pick at once, and the first pick, kept one-hot up to the pick
register, selects the result.

A thread turns urgent after 8 cycles of waiting. That is the largest wait at which the fetch wait
bound of 16 cycles is proved, because an urgent thread can still wait for two other urgent threads
in its bank, each of which can lose one urgent pick to a back-end restart on the bus, and lose one
itself. The wait count is registered, so a
thread would still look urgent in the cycle that its pick issues. The pick leaves a thread whose
registered pick is not dropped out of the urgent class, as it does a squashed one, and the urgent
slot goes to the next urgent thread. An urgent pick goes ahead of predecode restarts in its bank,
and of a back-end restart once its thread has lost an urgent pick or yielded. Both redirect bounds count
restarts only and do not allow for these delays (see Redirect timing in the interface
specification).

A back-end restart whose bus claim loses in its squash cycle, to a restart pick or an insistent
pick, has already lost one cycle. The pick of that cycle sees the loss from registered state, and
an urgent thread in the restart's bank that is not insistent yields to it there: it ranks in the
class below Urgent for that cycle and turns insistent, as if its urgent pick had been lost to the
bus restart in F0. Without it the urgent thread would take the bank in the next cycle, and the
restart would reach the port in cycle 8. With it the restart reaches the port in cycle 7, which
meets its bound only with three restarts pending, and the insistent thread may take the bank from
the next back-end restart into it instead. The flag the yield sets is the one that a lost urgent
pick sets, so the thread yields at most once in a wait.

The yield is kept off the late inputs of the pick, because the class compare feeds the counts with
which the FTQ moves its fetch pointer in the same cycle. The loss is not read from the issue cases.
Only lead picks go ahead of the back-end restart, so it loses in the assumed outcome exactly when a
registered lead pick that is not dropped holds the restart's bank, when both registered picks are
such lead picks, or when one is and the restart has two windows. An assertion compares this with
the assumed outcome. The bank compares and the urgent, insistent, served and pending terms also come
from flops. Neither the restart's thread nor the yielding thread needs to be fetchable for the
class, because a thread that is not fetchable is no candidate anyway, so a register write or the
port redirect of the cycle never reaches the class compare through the yield. Only the insistent
flag, which a yield of a candidate sets, reads the thread's own fetchable term.

In F0 the two registered picks and the restarts on the squash bus are claims on the two ports and
the four banks. Restart picks go ahead of the back-end restart on the bus, because a lost pick
costs its thread two cycles and a lost bus claim only one. An urgent pick goes behind the back-end
restart, unless its thread lost an urgent pick or yielded earlier in the same wait. Such an insistent thread
goes ahead of every claim, so an urgent thread loses at most one pick or yields once. The
predecode restarts on the bus follow the urgent picks, by thread, and the other picks come last. The younger window of an
urgent thread ranks with the other picks, because one window serves the thread, and the younger
window of a held restart pair ranks with its older one. The first valid claim is issued, then the
best claim that fits beside it in ports and banks. A thread's younger window issues only right
behind its older one. A restart's window address and bank come from the squash register, so the
override is a shallow select in front of the bank address. A pick that loses is not issued and
rewinds its thread's fetch pointer to the oldest window not issued, from where it is picked again.
Nothing of the thread was issued after it, so the epoch stays. The aging rules still bound its
wait, because the older window of an urgent pick is overridden at most once in a wait. A restart that gets no port
stays pending and is picked as a restart.

The back-end redirect on the port cancels its thread's claims. It arrives late, so F0 resolves the
claims once for each thread that the redirect may name and once for none, all from registered
state, and the redirect only selects the result. The FTQ takes both registered picks and locates
each in its entries ahead of time, so the redirect also only selects which of the two a thread with
a lost pick returns to.

FP sees from registered state alone which restarts on the bus will issue, because it leaves out only
the back-end redirect on the port. That redirect cancels its thread's claims, which can let a claim
issue that the pick assumed to lose, or, where a two-window bus restart then takes both ports, make
one lose that the pick assumed to issue. For a restart that will issue, FP picks the window after
the bus window (or nothing for a target on a window's last parcel, whose bus claim takes both
windows), and the thread ranks in the class it will have once its restart is granted. For a restart
that will not issue, FP picks its first window as for any pending restart. If the cancel changes the
outcome, the pick is killed.

A fill write is a candidate of the pick too, ranked between aged threads and the rest. Once it has
waited four cycles it ranks above every thread but an urgent one and a pending restart. Restarts on
the bus go ahead of it as well, so a restart never waits for a fill write, and the fill write waits
only for urgent picks and restarts once it is aged. In F0 the fill write takes its bank if no issued
window uses it. A fill write that won the pick of the cycle before, in a bank that no restart on the
bus needs, is sure of its bank, and the pick then leaves it out, because the fill write that it sees
is the one being written. Without that the bank could stay idle for a cycle.

A window that misses, needs a walk or faults rewinds its thread's fetch pointer to itself. A per-thread
epoch, carried by every request, drops the thread's younger windows still in flight. A restart's
speculative second window that misses or faults is only dropped, and is fetched again if the stream's
length reaches it. An entry of one parcel that ends taken on a window's last parcel counts the next
window as its own, so the aligner gets the upper half of a 32-bit instruction there.

A non-speculative window that misses makes its thread wait for the fill of its half, or for any
free MSHR when none could be allocated. The wait decided in F1 is registered per fetch port and
merged into the per-thread wait table in the next cycle. The table's outputs (the fill wait seen
by ``mnu_fetch_sel`` and the waiters seen by the MSHRs) already include the merged wait in that
cycle, so a wait takes effect as if it had been written at the F1 edge.

A new MSHR takes the set's pseudo-LRU way among the ways that no live MSHR is filling, so a way has
at most one fill in flight and a good half kept for a refill cannot be cleared by another miss. A
miss on a half whose other half is valid refills the way of that half instead. When both ports
allocate in one set in the same cycle, port 1 avoids port 0's victim. It does not avoid a way that
port 0 only hits, so a refill of a failed half keeps its way while the other port reads the good half.

ITLB
----

``mnu_itlb`` holds 48 fully associative entries shared by the four threads. Both fetch ports compare
every entry in F1, from the request and the thread's satp and privilege registered at the F0 edge.
A lookup hits an entry of its own thread, paging mode and ASID (or a global entry) whose page holds
the address, and the leaf's V, X, U and A bits are then checked against the privilege. A miss starts
a walk in one of the two walk slots or joins a walk of the same thread, page and satp. A walk answer
is registered and installed in the next cycle. The new entry replaces every entry that a lookup
could hit beside it. These are the entries of the same thread and mode whose page overlaps its own
and which have its ASID or are global. When the new entry is global, the ASID is not compared at
all. This is the lookup's own match rule, so no address hits two entries, also when a thread maps
one page as global under one ASID and as non-global under another. With nothing to replace, the new
entry takes a free entry, else the round-robin one.

.. list-table::
   :header-rows: 1

   * - Entry field
     - Meaning
   * - ``thread``, ``asid``, ``global_page``, ``sv48``
     - Owner of the entry: the thread, and the ASID and mode of the satp that the walk used
   * - ``level``
     - Size of the leaf that the walk returned (0 4 KB, 1 2 MB, 2 1 GB, 3 512 GB)
   * - ``vpn``
     - VA[47:12] of the walked address
   * - ``ppn``
     - PPN of the leaf. For a 512 GB leaf, bits 26 to 18 are VA[38:30] of the walked address
   * - ``v``, ``x``, ``u``, ``a``
     - The leaf's flags that each fetch checks

A 512 GB Sv48 leaf is kept as the 1 GB piece around the walked address, because the lookup compares
page numbers down to 1 GB at most. The entry still records level 3. The lookup and the cover test
at install treat it as level 2, comparing VA[47:30] and taking VA[29:12] into the PPN, so a fetch in
another 1 GB of the leaf misses and installs a piece of its own beside the first. An ``sfence.vma``
by address compares each entry at its leaf's own level, VA[47:39] for a 512 GB leaf, so a fence by
any address of the leaf removes every piece that the thread holds of it.

An ``sfence.vma`` reaches the ITLB on ``sfence_i`` in its squash cycle, the cycle after it is on
``redirect_i``. In that cycle the ITLB clears the matching entries of the thread and stops every walk
of the thread, whatever the fence's operands. For a fence on ``sfence_i`` in cycle *s*, a walk
answer of that thread is handled as the table shows.

.. list-table::
   :header-rows: 1

   * - Answer on ``ptw_resp_i``
     - Result
   * - Before cycle *s* - 1
     - Installed by cycle *s* - 1, then cleared in cycle *s* if the fence matches it
   * - In cycle *s* - 1
     - Registered, and dropped in cycle *s* because the fence stops its walk in that cycle
   * - In cycle *s* or later
     - Dropped, because its walk is marked stopped from cycle *s* + 1 until the answer

No translation walked before the fence is therefore installed after it. A stopped walk keeps its slot
until its answer arrives, but a miss never joins it. A fetch of the thread after the fence walks
again in a free slot, or waits for one. The thread's lookups in cycle *s* are squashed, and its first
lookup of the new path sees the entries as the fence left them. Walks and entries of other threads
are not affected, and their answers install as usual in cycle *s*.

Redirects
---------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work for the redirected thread
   * - 0
     - Redirect on the port, registered
   * - 1
     - Squash bus, entry i+1 opened, restart prediction in P1, first window in F0 by the override,
       second window picked
   * - 2
     - F1, P2, second window in F0
   * - 3
     - F2, P3, the length passed to the aligner
   * - 4
     - F3
   * - 5
     - F4, slot registered on the port
   * - 6
     - First correct-path instruction on the port

A predecode redirect is raised in the F3 cycle of its instruction, which takes the place of cycle 0.
The redirecting instruction reaches the port in cycle 2 and the target's instruction in cycle 6,
three cycles later than a correctly predicted jump's target would. The one cycle left within the
predecode cost bound of four absorbs a wait for P1 or for a cache bank behind an older restart.

Each thread has one pending restart, which a later redirect overwrites and a stop clears. Restarts
claim P1 and the fetch ports by deadline, except that a restart already picked for P1 or a fetch
port keeps that pick ahead of a back-end restart squashed in the cycle that the pick is used. A back-end restart is due in its squash cycle
and a predecode restart, which has one cycle in hand, in the cycle after it. Within one deadline the
back-end restart goes first and the predecode restarts follow by thread. Thread control keeps this
order in its restart matrix, which both arbiters read. A back-end redirect on the port cancels its
thread's claims on P1 and on the fetch ports in its own cycle, so a doomed restart window never takes
a bank that another restart needs.

While the length of a restart's stream is still unknown, the checks deliver only the instructions
before the first control transfer, and the aligner cuts an instruction only when it holds the next one whole.
An end that turns out to lie among the delivered instructions therefore closes at an instruction the
aligner still holds, and no dropped window is needed for it.

Predecode redirects
-------------------

Each thread raises its own predecode redirect in F3, in the cycle that cuts the redirecting
instruction, so up to four are raised per cycle. ``mnu_align_redirect`` flags the direct jumps and
the overlong starts at every parcel position of the view, and it compares the predicted end with
the only two starts that can end the entry, one and two parcels before the end. All of this comes
from the window records and the entry registers, and it runs beside the walk. The walk's one-hot
lane starts then select one flag per lane and cause, and the first cut lane that redirects, or that
holds an overlong instruction, raises the redirect. Each lane's flags are worked out as if the lane
were cut, from its own start and the entry, so the chain of cut lanes only enables the first lane
with a cause, which is the first raising lane because the cut lanes form a prefix. Each lane builds
its length, end type and target from its own records beside its flags. The stored checks of
``mnu_pd_end`` see the same cases, and an assertion compares the two. The end checks of the lanes and
the queue writes read the same flags, so the chain of cut lanes reaches only the count of cut lanes,
the raise and the state that follows from them. The queue writes every lane that could be cut into
its free entries, and only the count makes them valid.

The aligner registers the first raising lane and each lane's fields. A lane's fields load whenever
the lane could raise, without waiting for the chain. In the next cycle, the squash cycle, it selects
the raising lane's fields and kept count from these registers, and thread control puts the
predecode squash on the bus through one more select, marks the restart pending and places it in the
restart and fetch orders. Thread control therefore registers only back-end
squashes, and no path runs from the walk through thread control within one cycle. The squash bus,
the pending restarts, the restart matrix and the fetch order leave thread control through that
select in the squash cycle of a predecode redirect.

.. list-table::
   :header-rows: 1

   * - Trial
     - Result
   * - Raise from the stored checks as they leave the cut
     - Output budget of ``mnu_align`` missed by 1,172 ps (``make synth UNIT=mnu_align``)
   * - Raise from every position's check, not registered, taken by thread control in the raise
       cycle
     - ``pd_redirect_o`` of ``mnu_align`` missed by 1,271.7 ps from ``result_i``
       (``make synth UNIT=mnu_align``). The whole-design run reported ``mnu_thread_ctl`` at -532.1 ps
       and ``mnu_deliver`` at -323.0 ps
   * - Raise registered, fields selected from the raising position after the lane chain
     - Raise register of ``mnu_align`` missed by 529.6 ps from ``result_i``
       (``make synth UNIT=mnu_align``)
   * - Raise registered, fields built per lane, first lane chosen before the register
     - Raise register of ``mnu_align`` missed by 449.3 ps from ``result_i``, the kept count by
       418.6 ps (``make synth UNIT=mnu_align``). ``mnu_thread_ctl`` meets it by 60.2 ps
       (``make synth UNIT=mnu_thread_ctl``)
   * - Each lane's raise and fields registered, first lane chosen in the squash cycle
     - Raise registers of ``mnu_align`` met by 90.3 ps, the field registers missed by 377.9 ps
       through their load enable, the instruction queue by 333.7 ps, all from ``result_i``
       (``make synth UNIT=mnu_align``). Field registers loaded in every cycle gave -352.4 ps with
       the queue worst, at a cost in simulation time
   * - The first raising lane and each lane's fields registered, the lanes' flags worked out as if
       each were cut, the fields loaded at entry ends and jumps (current)
     - No path into the raise registers or their fields fails. ``mnu_align`` misses by 87.1 ps in
       ``make synth``, from the queue head into the queue entries, and ``make synth
       UNIT=mnu_align`` gives -57.4 ps from ``result_i``

.. list-table::
   :header-rows: 1

   * - Cause
     - Lane condition
     - Length, end type and target
   * - Direct jump or call before the end
     - Not the entry's last
     - Through the instruction, its type and direct target
   * - Wrong predicted end
     - The entry's last, and the resolved end differs from the predicted one in type or checked
       target
     - Through the instruction, the resolved type and target
   * - Stale end
     - The entry's last with a stale end (taken end inside an instruction, end cut short before an
       unfetched upper half, overdue restart end, fall-through end inside an instruction that
       cannot extend)
     - Through the instruction, ``END_FALL`` (or its own type for a direct jump), next PC
   * - Fault clear at a one-parcel taken end
     - The entry's only instruction, whose next window faulted
     - Through the instruction, the predicted type and target
   * - Overlong close
     - A 32-bit instruction on the entry's 128th parcel
     - In front of the instruction (127), ``END_FALL``, the instruction's PC

No redirect is raised in a squash cycle of the thread, because that cycle's cut is dropped.
``mnu_thread_ctl`` takes the registered redirect of every running thread whose back-end squash is
not on the bus in that cycle. A back-end squash there came from a redirect on the port in the raise
cycle, and it wins.

A predecode squash clears the entry, the cut and the thread's windows, but not the whole
instruction queue. The queue keeps its instructions up to the redirecting one, or up to the one in
front of an overlong instruction, and drops the rest. The aligner registers that count in the raise
cycle, after that cycle's take. The group is offered in the squash cycle of a predecode squash, so
F4 can take the redirecting instruction one cycle after it was cut. The cut of the restart entry
waits until the kept instructions have left the queue, because the re-cut and the first cut with
the length from P3 assume that the queue holds only the entry being cut. A back-end squash still
clears the queue.

Deliver
-------

In F4 ``mnu_deliver`` chooses up to two threads, takes the accepted prefix of their groups into their
skid buffers and registers their oldest slots onto the port for the next cycle. A slot stays in its
thread's skid buffer of 8 entries until it transfers, so a refused slot is offered again unchanged.
The first chosen thread takes the lanes from lane 0 and the second the lanes after it. The second
keeps up to four lanes when it has that many, so both chosen threads reach the port.

A thread can be chosen when it holds the long hold, when it is held, or when it has skid slots that
are not on the port, or a group and room for it, and is not pausing. The threads rank in this order:

#. Aged threads (``wait_aged_i``), those with a group ahead of those with skid slots only
#. Threads with the first group after a restart (back-end or predecode), until that group is placed
#. The holder of the long hold when it is refused in this cycle or lost its place in the middle of
   its hold, and a refused thread that takes the free long hold in this cycle
#. Held threads, those refused in this cycle whose hold has offers left, and those off the port
   with a count of refused offers outside a pause (``displaced``), which lost their place in the
   middle of a hold
#. The holder of the long hold when it comes to the port anew (``coming_q``), having received it
   in a cycle whose choice did not place it
#. The rest, round robin from the turn pointer, a thread that asks for the long hold and whose back
   end was last seen slow (``late``) after the others

Within the first rank a held thread goes first. The restart flag (``restart_q``) clears when the
thread is placed with a group, so a restarting thread that is refused on its first slots ranks as a
held thread and cannot keep a position ahead of a later restart.

The turn pointer moves past the last thread that a cycle places on the port anew by the round robin.
Held threads and threads placed by the other ranks above the rest do not move it, so a thread that
waits behind them keeps its place. An aged thread placed in every cycle would otherwise send the
free position back to the thread after it in every cycle.

A holder that transfers gives up the long hold in that cycle and ranks as any other thread. Ranked
first, it would come straight back, and two threads ready in turn would keep the port from the
rest. A thread that receives the long hold in a cycle whose choice does not place it sets
``coming_q``, which clears at its next placement. Until then it ranks below held threads, whether it
received the hold in a pause, in the cycle of its cut or while displaced from a short hold, and its
``displaced_q`` is cleared. Ranked with the holder, it would take the place of a thread in the
middle of its hold, and a thread ready once in 8 could wait more than 32 cycles for a transfer. A
thread that takes the free long hold does not set the flag, so a taker that loses its place keeps
the holder's rank.

A thread that asks for the long hold and sits off the port is in practice a slow thread after a cut
hold, and its turn comes with the long hold. Placed by the round robin after each pause, it would
take a stay of 8 cycles in the free position each time and use no turn for its stays as holder.
The round robin therefore places it after the threads that do not ask. The ask alone is not enough,
because a thread whose back end turns from slow to ready once in 8 keeps its ask until it
transfers. Ranked last on the ask alone, such a thread waited 59 cycles in seed 2 of the unit test.
A thread is therefore ranked late only while its back end looks slow: its last gap was longer than
8 cycles (the newest level in ``recent_q`` above 1) or it has not been ready for 8 cycles
(``gap_q`` at 8 or more). ``gap_q`` counts the cycles after the last ready in which the ready was
low. It is 0 in the cycle after a ready, so a back end ready every 8 cycles shows 7 in its ready
cycles and never reaches 8. Both tests read registers, and ``recent_q`` takes in a gap only at the
end of the ready cycle that ends it. A back end ready at least once in 8 therefore looks slow up to
the choice in the cycle of its second ready, and no longer from the cycle after it. The second test alone left the review's cases as they were, and in a search outside the
suite it let a thread with random gaps go 32 cycles without a transfer. A thread on the port is either held or transfers and stops
asking, so only threads off the port are ranked late, and the flag comes from registers alone.

Each thread has a hold level (``level_q``, 1 to 21, for long holds of 16 to 2\ :sup:`24` offers),
the levels of its last three gaps between readies (``recent_q``), a pause flag, a flag that marks
the pause of a cut hold, an ask flag and one counter. Outside a pause the counter counts refused
offers in a row (*n* of the interface specification). It returns to zero
in a cycle in which the thread's ready is high and at a back-end squash of the thread, and it keeps
its value while the thread is off the port. A pause loads the counter with the pause length less
two, 7\ *H* after a long hold that used all its offers and 56 after a cut hold. The choice of that
cycle already treats the thread as pausing, so the pause on the port starts in the next cycle. The
counter then counts down, and the flag clears after the count reaches zero, so the thread leaves
the pause in the choice one cycle before the pause on the port ends. A ready or a back-end squash
clears the flag at once, and so does the long hold given to a thread in a cut hold's pause, which
sets the counter back to 8. The mark of a cut hold's pause (``cut_pause_q``) stays set for one
cycle after the pause flag clears, the last cycle of the pause on the port, so a long hold given
in that cycle also sets the counter to 8. The choice leaves the pause a cycle ahead of the port,
so the pause flag alone would miss that cycle. The long hold starts at 16 offers, so a thread that takes or receives it after at most the 8 offers of a short
hold always has offers left. The level rises by one when a long hold uses all its offers.

The long hold has an owner register (``long_owner_q``, one bit per thread, all clear while the hold
is free) and a pointer (``long_ptr_q``) to the thread that last took or received it. A refused
thread takes a free long hold, the first after the pointer when two find it free in one cycle. A refused thread that does not take it sets its ask flag, which clears when the thread
transfers, is squashed by a back-end redirect or receives the long hold. When the holder transfers,
uses the last offer of its hold or is squashed by a back-end redirect, the owner register takes the
next asking thread after the holder, or becomes free when none asks. So the long hold is free only
while no thread asks, and asking threads take it in turn.

Whether a thread is held follows from this cycle's ``be_ready_i``, which arrives at the same time as
the other inputs. To keep it off the ranking, the pick registers (``port_hot_q``) name the threads on
the port, the choice is made once for each of the four outcomes of those two threads (refused or
not), and this cycle's refusals select one of them. Whether a refused thread still has offers left,
and whether it takes or keeps the long hold, come from the registers. The lanes are registered, so
``valid`` and the slot contents do not depend combinationally on ``be_ready_i``.

The delivery bound of 32 cycles in the interface specification (Back-end slot port) rests on the
ranking. A thread whose back end is ready at least once in every 8 cycles never ends a hold without
a transfer, and from the cycle after its second ready it is never ranked late. Only the holder of the long hold
stays on the port past its eighth refused offer, and there is one long hold, so at most one position
is kept by a holder. In the other position the waiting thread sees the rest of a held thread's hold
(at most 7 offers) and then the threads that the round robin places before it, each for at most 8
cycles, before its own stay of at most 8. A slow thread that asks cannot be placed there ahead of
it, so with at most two threads ahead in turn the wait is 7 + 8 + 8 + 8 = 31 cycles. Three threads
ahead in turn and holder stays that use no turn are not excluded by this argument, which is not a
proof, and the unit test measures the margin (table below). An aged thread or a restarting thread
takes a position out of turn, which is why the bound excludes them.

Up to its second ready a thread that asks is still ranked late, and the bound is stated only from
the cycle after that ready. In the unit test a slow thread that asked and turned to a ready once in
8, in the same cycles as two other such threads beside the holder, went 32 cycles from its first
ready without a transfer, because the round robin placed the two others in the free position for
8 cycles each before it. Up to its second ready the thread's last gap is the long gap of its slow
stretch, as it is for a slow back end whose ready came early, and the registers cannot tell the two
apart. Clearing the rank
in the ready cycle itself would need this cycle's ``be_ready_i`` of a thread off the port in the
ranking, which the outcome selection keeps it out of.

Each thread also counts the cycles since its last ready (``gap_q``, saturating at
2\ :sup:`24` - 1). The back end's readies show even while the thread is off the port, so at each
ready the gap is turned into the smallest level whose long hold covers it and the 8 offers of a
short hold before it, and the level is set, up or down, to the highest of that level and the three
in ``recent_q``, which then shifts it in. A back end with a steady period *P* above 8 therefore has
a level that covers its period from its second ready on, and holds that end without a transfer
raise the level only for a back end whose ready does not return. A hold that ends in a transfer
would otherwise leave the level where it is, and two slow threads whose periods differ by one cycle
could take thousands of cycles to reach it. From then on the thread is offered from the cycle after
each transfer until the next ready. With several slow back ends the asking threads take the
long hold in turn, and each turn ends at the holder's next ready once its level covers its period,
so each slow thread waits at most one turn of each other thread.

The gaps are kept as levels of 5 bits, and the highest of four is taken because a level set from
the last gap alone starves a back end that is ready in pairs, whose gaps alternate between 1 and
*P* - 1. A level that only rose would keep a stall's level in every later stall, and the thread
would take a long hold of that level at its first refusal there. The levels and the gap are
registers, so the level at a ready is selected by ``be_ready_i`` and not computed from it.

A back end that holds its ready low sees each of its holds end without a transfer, and each hold of
*n* offers is followed by a pause of 7\ *n* cycles, which only its own ready or a back-end redirect
ends early. The long hold given during a cut hold's pause ends that pause early, but the counter
goes on from 8, so the pause after that long hold covers the offers of the cut hold too. A back end
that holds its ready low keeps its thread on the port in at most one cycle in eight. Each stall
starts from the level that the last four gaps before it set, so its first pause comes by the long
hold of that level, and later holds of the stall double from there.

The levels stop at 2\ :sup:`24` offers, 52 ms at 320 MHz, and the interface specification states
the bounds up to that period. The limit is a choice of this design, not a property of every design:
a choice that offered a slow thread in the cycles that keep its phase to its last ready, modulo 8,
would serve any period in one cycle of eight, but slow threads of one phase would then compete for
one position.

The unit test ``deliver`` (``make test-unit UNITS=deliver``, seed 1) measures the port under full
groups for every thread, and judges each ready pattern against the bounds of the interface
specification (Back-end slot port). In every row after the first, a thread whose ready is high at
least once in 8 cycles must transfer within 32 cycles, and in the aged rows only the aged thread is
judged so. A thread ready one cycle in *P* from 9 on must transfer in each of its ready cycles from
2 *λ*\ (*P*) *P* cycles on. When *k* threads are ready one cycle in *P*\ :sub:`1` to
*P*\ :sub:`k`, each must transfer within a window of *P*\ :sub:`1` + ... + *P*\ :sub:`k` + 64
cycles, judged from 2 *λ*\ (*P*\ :sub:`max`) windows on. No bound check of the run fails.

.. list-table::
   :header-rows: 1

   * - Back-end ready
     - Slots per cycle
     - Longest run without a transfer
     - Shares of the slots
   * - Always high
     - 8.00
     - Not measured
     - Not measured
   * - Thread *t* ready in cycles whose number modulo 4 is *t*
     - 4.00
     - 4 cycles
     - 24% to 25% each
   * - Modulo 3 over three threads
     - 4.00
     - 2 cycles
     - 33% each
   * - One thread ready one cycle in 3, 4 or 5, the others always
     - 5.34, 5.50, 5.59
     - 2, 3, 4 cycles
     - 25%, 18%, 14% for the slow thread
   * - Two consecutive cycles of every four, staggered by thread
     - 4.00
     - 3 cycles
     - 24% to 25% each
   * - Each thread high after random gaps of 0 to 7 cycles
     - 2.36
     - 16 cycles
     - 24% to 25% each
   * - Thread 0 high one cycle in *P*, *P* from 1 to 8, alone or beside three threads always high
     - Not measured
     - 1, 1, 3, 3, 5, 5, 6 and 7 cycles alone, 1, 1, 2, 3, 4, 5, 6 and 7 cycles beside the others
     - Not measured
   * - Thread 0 high one cycle in *P*, *P* from 9 to 40 and 50, 64, 100, 128, 129, 130, 200, 400
       and 1000, alone or beside three threads always high
     - Not measured
     - *P* - 1 cycles after the warm-up, with a transfer in each of the 10 to 45 ready cycles that
       follow it. Over the whole run also *P* - 1 cycles, except 41, 45, 47, 747 and 1,947
       cycles for thread 0 alone at *P* of 21, 23, 24, 400 and 1000
     - Not measured
   * - One thread high one cycle in *P* (9, 11, 12, 13, 23, 40, 64, 130, 200), the other three
       one cycle in 8
     - Not measured
     - *P* - 1 cycles for the slow thread after the warm-up, against a window of *P* + 64 (199
       against 264 after 4,224 cycles for 200), at most 23 cycles for the others
     - Not measured
   * - Three threads high one cycle in 16, 33 and 24 or in 33, 24 and 17, the fourth one cycle
       in 8
     - Not measured
     - 79, 65 and 71 cycles against a window of 137 after 1,644 cycles, and 65, 71 and 84 against
       138 after 1,656, at most 23 cycles for the fourth thread
     - Not measured
   * - Two threads high one cycle in 129 and 130, the other two always high
     - Not measured
     - 128 and 129 cycles against a window of 323 after 5,168 cycles, at most 16 cycles for the
       others
     - Not measured
   * - Two threads high one cycle in *P*\ :sub:`1` and *P*\ :sub:`2` (six pairs from 9 to 64), the
       other two always high
     - Not measured
     - Worst 85 cycles for a slow thread, against a window of 171 after 2,052 cycles (43 and 64),
       at most 16 cycles for the others
     - Not measured
   * - Two threads high one cycle in *P*\ :sub:`1` and *P*\ :sub:`2` (nine pairs from 9 to 64), the
       other two one cycle in 8
     - Not measured
     - Worst 79 cycles for a slow thread, against a window of 161 after 1,932 cycles (40 and 57),
       at most 28 cycles for the others
     - Not measured
   * - Threads 1 and 2 high one cycle in 13 and 39, 15 and 38, 20 and 40 or 55 and 38, thread 0
       always high and aged in stretches of 200 to 1,200 cycles 50 to 400 cycles apart, thread 3
       always high
     - Not measured
     - 44 to 59 cycles for thread 1 and 37 to 75 cycles for thread 2, against windows of 116 to
       157 after 1,392 to 1,884 cycles, at most 14 cycles for thread 0
     - Not measured
   * - Three threads high one cycle in *P*\ :sub:`1` to *P*\ :sub:`3` (two fixed sets and ten
       drawn, from 9 to 64), thread 3 always high
     - Not measured
     - Worst 170 cycles for a slow thread, against a window of 238 after 2,856 cycles (57, 54 and
       63), at most 25 cycles for thread 3
     - Not measured
   * - All four threads high one cycle in *P*\ :sub:`1` to *P*\ :sub:`4` (one fixed set and four
       drawn, from 9 to 64)
     - Not measured
     - Worst 191 cycles for a slow thread, against a window of 266 after 3,192 cycles (41, 64, 63
       and 34)
     - Not measured
   * - From reset, threads 0 to 2 high in the cycles that are 0 mod 15, 6 mod 12 and 13 mod 24, or
       6 mod 19, 6 mod 24 and 3 mod 15, or 10 mod 11, 6 mod 21 and 22 mod 24, thread 3 in those
       that are 5 mod 7, 1 mod 5 or 3 mod 5 (Design review, Z1 to Z3)
     - Not measured
     - 20, 19 and 24 cycles for thread 3, at most 62 for a slow thread against windows of 115 to
       122
     - Not measured
   * - Two or three threads high one cycle in *P* (40 drawn sets from 9 to 64), the others after
       random gaps of 1 to 8 cycles, one set after another without a reset
     - Not measured
     - At most 29 cycles for the others, worst 146 for a slow thread against a window of 222 after
       2,664 cycles (45, 49 and 64)
     - Not measured
   * - Thread 3 always low from reset, the others always high
     - 7.47
     - 2 cycles for threads 0 to 2
     - Thread 3 on the port in 526 of 4,000 cycles, at most 256 in a row
   * - Threads 2 and 3 always low from reset, the others always high
     - 6.96
     - 9 cycles for threads 0 and 1
     - Threads 2 and 3 on the port in 526 and 512 of 4,000 cycles, at most 256 in a row
   * - Threads 1 to 3 always low from reset, thread 0 always high
     - 6.44
     - 15 cycles for thread 0
     - Threads 1, 2 and 3 on the port in 527, 512 and 520 of 4,000 cycles, at most 256 in a row
   * - Thread 0 high one cycle in 200 past its warm-up, then always low (level 5 when the ready
       stops), the others always high
     - Not measured
     - Not measured
     - Thread 0 on the port in 1,000 of the 6,376 low cycles, at most one in eight up to each of
       its two pause ends
   * - Threads 2 and 3 low for 3,000 cycles (level 6 when the ready returns), then all four always
       high
     - 8.00 once all are high
     - 3 cycles once all are high
     - Not measured
   * - Thread 0 low for 3,000 cycles (level 6 when the ready returns), all four always high for
       400, then thread 0 low for 2,400 beside thread 1 high one cycle in 23 or 11 and threads 2
       and 3 always high
     - 4.04 and 4.21 in the second stall
     - Not measured
     - Thread 0 at level 1 when the second stall starts, first pause after 8 and 16 offers, on the
       port in 496 of the 2,400 cycles with 4 pause ends judged. Thread 1 transfers in 86 and 176
       cycles, and in each pause of thread 0
   * - Threads 1 and 2 alone, low from one cycle apart or from the same cycle, thread 2 at level 3
     - Not measured
     - Not measured
     - Thread 1, cut in cycle *c*, receives the long hold in *c* + 55 or *c* + 56, comes back in
       *c* + 57 for 8 offers and then pauses for 112 cycles

The held-low rows judge the share of each low thread over every run that starts after its ready
was last high and ends with a pause that runs its full length. A cut hold's pause that the long
hold ends early closes no run, because the pause after that long hold covers the cut hold's
offers. No such run of this test exceeds one in eight.

Seeds 2 to 5 (``make test-unit UNITS=deliver UNIT_SEEDS="deliver=2,3,4,5"``) fail no bound check
and give the same worst cases as seed 1, except 5 cycles in turn over four threads and 18 cycles
after random gaps (seed 2), 38 to 59 cycles for thread 1 and up to 113 cycles for thread 2 beside
the aged thread with at most 15 cycles for thread 0 there, 2 cycles once all are high after the held-low stall
(seed 3), and a first pause after 16 offers in the second stall beside the thread ready one in 11
(seeds 2 to 5) or one in 23 (seed 4). Their drawn sets of three slow threads give at most 161
cycles against a window of 242 (seed 3), their drawn sets of four at most 167 against 250 (seed
4), and their sets beside random gaps at most 167 against 223 (seed 4) and at most 30 cycles for
the threads with random gaps (seed 5).

Return stack
------------

The committed stack of each thread has 32 entries and is written only at retirement. A stream
predicted to end in a call becomes a node in its own FTQ entry, holding the return address and a link
to the previous top. The top is a tagged pointer to a committed slot or to a node, and each FTQ entry
checkpoints it. Nothing is overwritten on a wrong path, so restoring the pointer restores the stack.
When a call retires, its address is pushed on the committed stack and every pointer to its node,
including those written in the same cycle, is rewritten to the new slot.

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

The platform offers the cache's widths (256, 21 and 25 bits) in 64-row macros only, so the 32-row
bank arrays use half of each macro. This doubles the cache's macro area against two banks, which buys
the throughput of the four-bank layout.

Flow control
------------

Every handshake is valid and ready with no combinational path from ready to valid. Fetch to aligner
uses free-buffer counts. Redirects, retirements and sideband inputs have no ready and are ignored
during reset. All control state is reset.
