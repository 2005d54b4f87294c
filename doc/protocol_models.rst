Protocol models
===============

We check the line ownership and commit protocol with two Murphi models that
run under rumur. ``model/hb_message.m`` works at the level of ACE messages.
``model/hb_pipeline.m`` steps the allocation, commit and snoop lookup
pipeline one clock at a time over its tables. ``make model`` builds and runs
both:

.. code-block:: sh

   rumur --output build/model/X.c model/X.m
   gcc -O2 -mcx16 -o build/model/X build/model/X.c -lpthread
   build/model/X

Each model restarts from its start state once every write has finished, so
a stall that rumur reports is a real one. Idle fields are undefined to keep
the state count down.

Message model
-------------

The model holds two strict write streams, four lines, the bridge's line
states, one interconnect with a per-line serialization point, one CPU agent
with an Invalid, Shared, UniqueClean and UniqueDirty cache, and a third party
that issues MakeInvalid (ReadOnce and CleanInvalid can be enabled with
``THIRD_PARTY_READS``). Channels are one slot per line and message type, and a
message that arrives in a state that does not expect it fails an assertion.

A write is one burst and is placed as line pieces. When a stream places its
second piece, a rule input says whether the piece belongs to the burst of the
first one, which then must be live and in another line. Pieces of one burst
are not ordered with each other, so both can be stream heads that issue
MakeUnique and hold RACK, and a drop of one does not take the other. The
link matters only while the first piece is live, so it is forgotten when that
piece commits.

Streams and lines are scalarsets, so rumur keeps one state for every
renaming of either. To keep the streams symmetric, the model gives a run a
budget of three pieces, and each stream may issue at most two of them. A piece
forgets its line and kind once it commits or is dropped, a line forgets its
request kind once the answer arrives, and a channel slot holds no fields
while it is empty.

Line data are abstracted to the sequence number of the last piece of each
stream that reached the line, plus one bit that CPU stores flip. A full-line
piece overwrites every field. The model keeps the committed value of every
line (``visible``), updated only at commit and by CPU stores, and checks it
against every copy.

============================  ================================================
property                      how it is checked
============================  ================================================
WriteBack only from Unique    assertion when the engine issues a WriteBack or
                              Evict, against the interconnect's record
single writer                 invariant: a line held by the bridge has no CPU
                              copy
data                          invariant: a valid CPU copy equals the committed
                              value, and a quiet line holds it in its owner or
                              in memory
order                         invariant and commit assertion: a piece commits
                              only after every piece of the older bursts of its
                              stream, and never behind a dropped one
exactly once                  the two data checks above, with the liveness
                              check below
no deadlock                   rumur deadlock check, and liveness: from every
                              state all pieces can end committed or dropped
============================  ================================================

The model covers the stream-head MakeUnique rule, RACK held until the pieces
that were eligible at the ownership response commit, the re-request of a
lost line, an ownership error with the drop of younger bursts in the stream
and not of the other piece of the failed burst, and the race of a snoop
against an eviction.

Pipeline model
--------------

The model has two ports, two lines, four tracker entries and two bytes per
line. Every clock cycle fires one rule whose parameters are the cycle's
inputs: the port offering a piece with its line and byte span, the port whose
next data word arrives, an AC handshake and its line, a fill end or an
eviction step on a line, and which of two pieces of a port that can commit
goes first. An eviction step is a close decision (for any reason, a read
that closes the line included), the WriteBack taken by the ACE engine, or
its B. The rule computes every decision from flop state and writes the
tables at the edge.

The tables are the line state, the span mask of live entries, the strobe
mask of received bytes, the ``sel`` mask, the two data slots, the
``commit_ok`` flop and the snoop lock, plus the tracker rows with their
dependency bits and RACK hold. Placement is one piece per cycle, retire is up
to one per port per cycle, and a fill makes the line owned at the edge of its
last beat.

Port 0 sends two bursts per run. The first has two pieces, the last byte of
one line and the first byte of the other, and the second is one piece in
either line. Port 1 sends one single-piece burst. A new row holds the live
entries of the older bursts of its port and never a piece of its own burst.

Each port has a B queue with one entry per burst in AW order. The entry's
count of live pieces is loaded before the first piece is placed, as in the
decode stage, and every retire report takes one off. The head entry answers
in the cycle after its count reaches zero. BREADY stays high, because no
decision in the model reads the B queue. Neither the retire condition nor the
RACK hold has a device term, so a device holding BREADY low would change no
cycle of the model.

Each mix of idle and busy inputs has a ruleset of its own, so every cycle is
exactly one rule instance. A piece that would stall, and a fill end or
eviction step that would change nothing, are not offered, because the idle
input gives the same next state.

Lines and tracker entries are scalarsets, so rumur keeps one state for every
renaming of either. A piece takes any free entry. This loses nothing,
because a free entry holds no field and no row bit points at it. Only the
pieces of the oldest live burst of a port can have a clear row, and the
model asserts this at every retire. The tracker picks among them in
round-robin order over entry numbers, which the scalarset hides, so a cycle
input picks instead. A flag computed at the end of every cycle says whether
two pieces of a port can commit, and the input is offered only then. The
flag is a function of the other fields and adds no states.

A slot byte that holds neither the visible byte nor a received one is
undefined. This covers the old visible byte once a commit flips ``sel``,
both slots of a free line, and the visible bytes of a lost line once it
requests again, since the refill writes every visible byte (as the RAM
arbiter of the line buffer does). A free tracker entry keeps no port,
sequence or line. rumur stops at any read of an undefined value, so the
model also shows that it never uses these bytes.

The snoop runs in three cycles, as in the snoop responder:

* Handshake cycle. The owned, WriteBack-issued and dirty classes of the line
  are registered. They come from flop state, except that a WriteBack taken
  by the engine in this cycle counts as issued, a B in this cycle releases
  the line, and the dirty bit includes this cycle's commits. The
  ``commit_ok`` flop of every line is loaded low.
* Lookup cycle. The take is decided from the registered classes. An owned
  hit steals the line if it still reads as owned, leaving it lost with live
  writes (including a piece placed in this cycle) and snooped otherwise. A
  WriteBack-issued hit only locks the line. No WriteBack is taken by the
  engine in this cycle.
* Data cycle. CR and the CD data are taken and the lock ends. A lost line
  requests again and a snooped line is freed.

The fill ends, B responses, placements and close decisions that the freeze
does not hold can all fall in the handshake and lookup cycles. A fill that
ends in the handshake cycle is left out, because its R beats came before the
AC and the interconnect does not snoop a line between R and RACK.

The model checks that:

* a piece commits exactly once, only on an owned, unlocked line, only after
  every piece of the older bursts of its port, and never into the snooped
  line in the lookup cycle;
* a burst's B leaves only after every piece of the burst has committed;
* the visible slot of an owned line equals the committed image;
* CD data equal the committed image, which includes the commits of the
  handshake cycle, and the registered dirty bit equals the line image at the
  take;
* a line that the snoop answers as owned is stolen, and after any answer
  other than an issued WriteBack the bridge does not hold the line unless a
  fill completes after the handshake;
* no snoop meets a RACK hold, and no entry lives in a closing, evicting or
  snooped line;
* every piece commits and every burst gets its B.

The dirty bit is not a table of its own. A line counts as dirty once its
image differs from the reset value of memory, which stands for a fill with
PassDirty after the first owner. A clean refill after a WriteBack is
therefore not modelled.

What we decided
---------------

The ACE specification (AMBA AXI and ACE Protocol Specification, the section
on overlapping WriteBack and snoop transactions) allows a snoop to a line
whose WriteBack or WriteClean is in progress, from AWVALID until the B
handshake. The answer must have IsShared set and PassDirty clear, because
the duty to update memory stays with the WriteBack. The interconnect
completes an invalidating request that meets such an answer only after the
WriteBack has reached memory. We modelled exactly this, and the bridge
behaves as follows:

* A snoop that finds a line closing, with its WriteBack requested but not yet
  taken by the ACE engine, is answered like an owned line (data, PassDirty if
  dirty, line invalidated) and the WriteBack is cancelled. The line never
  puts out an AW for a line it no longer holds Unique.
* Once the engine has taken the request the AW counts as issued, because
  AWVALID can no longer be withdrawn. A snoop then gets CRRESP with
  DataTransfer and IsShared set and PassDirty clear, with the line data on
  CD, and the line stays evicting until B. The response never waits for B.
* A snoop handshake and the engine taking the WriteBack request in the same
  cycle count as an issued AW.

Other decisions:

* A drop poisons only the younger bursts of the stream. A MakeUnique line is
  only requested for a stream head, and a head is never dropped by anything
  but its own request's error, so a MakeUnique line is never left owned
  without a valid image.
* ``lb_trk_commit_ok_q`` is built from the next line state and the next
  snoop lock, so it is low from the cycle after the take.
* The snoop lookup runs one cycle after the AC handshake, from classes
  registered in the handshake cycle. In that lookup cycle no line commits
  and no write request is taken by the engine. Both halves of the freeze
  are needed. Without the commit freeze a write commits into the snooped
  line after the handshake. Without the write freeze the engine takes the
  WriteBack of a line that was captured as owned, so the snoop answers
  owned and invalidated while the line cannot be stolen any more.
* A dependency row written at placement leaves out entries that retire in
  the same cycle.
* A placement into a line blocks the close decision for that line in the
  same cycle, and a snoop that takes a line in the cycle a piece is placed
  into it leaves the line lost, not free.
* A commit in the cycle of an AC handshake is ordered before the snoop, so
  the CD data contain it and PassDirty counts it.
* The tracker may retire the two pieces of a burst in either order when both
  are ready in one cycle, and the model checks both.
* A piece whose line was answered for MakeUnique commits even when the other
  piece of its burst is dropped. The interface leaves the outcome of such a
  piece free, but dropping it repeats MM-1 within one burst (see below).

Findings and directed tests
---------------------------

Every finding below has a fix in the models. Each but PM-2 is a directed
test at the top level.

=====  ==========================================  ==============================================
id     counterexample                              directed test
=====  ==========================================  ==============================================
PM-1   a piece merges into an owned, fully         piece to an owned, fully committed line in
       committed line in the cycle the idle        the cycle its idle counter expires, and in a
       counter closes it, so a live write sits in  second run in the cycle of an AC handshake to
       a closing line (and a snoop in that cycle   that line, checking the piece commits and the
       would free a line with a live write)        line is re-requested after the snoop
PM-2   a snoop arrives for a line whose fill has   no directed test. It is a rule of the
       ended but whose RACK is still held          interconnect model, which holds CPU requests
                                                   to a line from its ownership response until
                                                   RACK. The ACE port assertion
                                                   ``no_snoop_before_rack_a`` checks it
PM-3   with ``commit_ok`` built from current       snoop to an owned line with a data-complete
       state, a write commits into a line the      write whose row clears in the handshake
       snoop took one cycle earlier                cycle (commit one cycle away)
MM-1   a drop that poisons the whole stream        ownership error on line B while the
       drops an older MakeUnique head, and a       stream's older full-line head waits for its
       partial write from the other stream then    MakeUnique answer on line A, with the other
       commits into a line with no valid image     port writing line A after the answer
MM-2   without the RACK hold, a snoop reaches a    full-line strict write answered by
       MakeUnique line before its write commits    MakeUnique, with a CPU ReadShared to the line
                                                   queued behind it in the interconnect model
MM-3   without cancelling, a snoop to a closing    eviction requested and an AC ReadUnique to
       line leaves the bridge holding the line     the line while AW is held off, checking no
       while the CPU gets it Unique                WriteBack goes out and CD carries the line
=====  ==========================================  ==============================================

PM-2 was a gap in the first pipeline model, which let the interconnect snoop
before RACK. MM-1 was a slip in the first version of the model's drop rule,
and the test guards the RTL against the same slip. With the retire bypass
removed, the pipeline model fails its liveness check. A piece placed in the
cycle that an older piece of its port commits keeps a row bit that nothing
clears, so it never commits. Its directed test is a strict stream whose
second piece is placed in the cycle its first piece commits.

The burst rules gave no new finding in either model. Three faults planted in
copies show that the checks see them, and their traces give the cases for
directed tests:

* A row that leaves out the second piece of the older burst. Port 0 places
  A1 in the last byte of line X and A2 in the first byte of line Y, then a
  one-piece burst B in byte 0 of X. X is owned first, A1 commits, and B
  commits while A2 still waits for Y. The retire assertion finds it, and
  with that assertion removed so does the order check.
* A B entry that answers when the last piece of its burst retires, as in
  release 1.0. A snoop holds X while Y is filled, A2 commits first and the B
  leaves before A1 has committed.
* A drop that also takes the other piece of the burst. A strict burst of two
  full lines issues MakeUnique for both. Line Q is answered and line P gets
  an error, the drop takes the piece of Q with it, and a partial write of
  the other stream then commits into Q, which has no valid image.

The registered snoop lookup gave no new finding. We looked in particular at
the events that the freeze does not hold in the handshake and lookup cycles
(a B that releases the line, a fill that ends, a placement, a close
decision), and none of them leaves the registered classes stale for the line
that is taken. The two freeze options and ``DIRTY_WITH_COMMITS`` show the
decisions above by counterexample but are not directed tests. The freeze
itself is asserted in the line buffer checker (``no_commit_in_lookup_cycle_a``
and ``wr_shown_unless_frozen_a``).

Sizes, cuts and run times
-------------------------

Every figure below comes from ``make model`` or from the same commands
(``make model MODELS=hb_pipeline`` for one model alone), on a machine shared
with other jobs at a load average of 14 to 25 on eight cores. rumur uses all
eight cores for the search, and the liveness check after it runs on one
thread. The model time is the one the model binary reports, which ``make
model`` stops after 300 s.

=================================  ==========  ==========  ==========
run                                states      model       result
=================================  ==========  ==========  ==========
message, four lines                911,598     112 s       no error
pipeline                           97,887      84 s        no error
=================================  ==========  ==========  ==========

The whole target took 234 s for both models at a load average of 14 to 16.

Each decision and each planted fault is run on a copy of the model, with the
option set to false or the fault written in, built and run as ``make model``
does. These runs stop at the first error, so their state counts depend on
the thread timing. The ``ALLOC_RETIRE_BYPASS`` run ends in the liveness
check after a full search.

==========================================  ==========  ========  =====================================
message copy                                states      time      result
==========================================  ==========  ========  =====================================
``RACK_HOLD`` false                         39,536      2 s       MM-2
``CANCEL_CLOSING`` false                    62,006      4 s       MM-3
drop takes the other piece of the burst     190,951     15 s      partial write into a MakeUnique line
==========================================  ==========  ========  =====================================

==========================================  ==========  ========  =====================================
pipeline copy                               states      time      result
==========================================  ==========  ========  =====================================
``FREEZE_COMMITS`` false                    468         1 s       commit in lookup cycle
``FREEZE_WRITES`` false                     890         < 1 s     owned line not stolen
``DIRTY_WITH_COMMITS`` false                2,026       < 1 s     PassDirty misses commit
``PLACE_BYPASS`` false                      469         1 s       PM-1
``COMMIT_OK_NEXT`` false                    3,472       1 s       PM-3
``ALLOC_RETIRE_BYPASS`` false               145,738     254 s     stale row bit, no commit
row without the older burst's second piece  4,138       1 s       two bursts of a port ready
same, retire assertion removed              3,807       1 s       piece before an older burst
B when the burst's last piece retires       4,293       1 s       B before every piece retired
==========================================  ==========  ========  =====================================

With ``RACK_HOLD`` false the pipeline model finds no error (98,804 states,
113 s), because its interconnect never snoops a line before RACK. The hold
is shown by MM-2 in the message model. The ``ALLOC_RETIRE_BYPASS`` copy keeps
stale row bits and so has more states than the shipped model, and it is the
slowest run at this load.

Most of the time goes to the liveness check. It expands every state that
the search did not already link to a finished run, and expanding a state
costs one guard for every rule instance, so the instance count matters as
much as the state count. The pick input doubles the instances, and its
guard tests the stored flag first, so an instance that does not apply costs
one test.

The message model runs at two streams and four lines. The link between the
two pieces of a burst adds about two fifths to the states of the release 1.0
model (631,942). The remaining cuts leave out:

* a second piece on both streams in one run (three pieces per run, at most
  two on one stream), so a younger burst behind a two-piece burst is left to
  the pipeline model, and a second agent request in one run;
* data arriving after placement (a piece is data-complete when placed);
* ReadOnce and CleanInvalid snoops from the third party;
* the sticky drop clear, so a stream stays dropped for the rest of a run;
* relaxed streams and same-ID ordering (both streams are strict);
* B responses, WriteNoSnoop pieces and their errors, reads, and
  reconfiguration.

The pipeline model leaves out MakeUnique, ownership errors and drops, device
data spread over several words, the RAM read port arbitration and the
ingress W path. It also leaves out WriteNoSnoop pieces, so the joint issue
of a non-coherent burst, its admission limit and the drop of a WriteNoSnoop
piece without the rest of its burst are not model checked here. The message
model checks the same drop rule for ownership errors. Port 0 sends a
two-piece burst and a one-piece burst per run and port 1 one piece, from one
strict stream per port. The pieces of the two-piece burst have fixed spans,
so full-line pieces, two pieces of one burst in one line (a WRAP burst with
three pieces) and longer bursts are left out. Free spans more than triple
the state count (310,708 states with three tracker entries). Four entries
hold every piece of a run, so a full tracker never stalls a placement, and
BREADY never goes low. Every snoop invalidates (ReadOnce is left out), the
snoop lock ends in the cycle after the lookup as if CR and all CD words were
taken at once, and a line keeps its address, so line reuse under a new tag
is not modelled.

Both models leave the pieces of one burst unordered with each other, as the
interface allows, and every piece in them is coherent. The RTL keeps that
freedom for non-coherent pieces only. It commits the coherent pieces of one
burst in burst order, so a later coherent piece is not a stream head while an
earlier piece of its burst is live, and a line it takes in that time asks for
ownership with ReadUnique. That ordering is not model checked. The decisions
above on two pieces of a burst that are ready together, and on a MakeUnique
piece beside a dropped sibling, therefore describe the models, not the
coherent pieces of the RTL.
