Page protocol model
===================

The ordering and migration rules of the block form a protocol between the host
request pipeline, the hazard table, the migration engine, the allocator and a
memory that completes accesses in any order. Two Murphi models in
``dv/protocol`` check that protocol at the smallest size at which requests
collide. ``make model`` runs them with rumur outside CI. The first model works
at the level of messages and the second follows the request pipeline cycle by
cycle.

Message model
-------------

``bic_page_msg.m`` holds one host page and the locations it can occupy:

* the page entry (zero, hot in a frame, or cold in the extent),
* a pool of two frames and one extent, each owned by the page, a migration
  slot, the free list, or an old location waiting for its last B,
* the memory contents of every location, line by line,
* up to three host requests per sequence, each a read or a write of line 0,
  line 1 or both, on one of two AXI IDs,
* the hazard table state of every tag (queued, between stage 1 and stage 3,
  parked, ready to replay, issued, access done, responded),
* two migration slots with their copy phase, drain and commit,
* one outstanding memory access per requester and line.

Stage 1 and stage 3 are separate steps with up to two requests between them.
Stage 1 takes a replay before the intake queue, compares the request with
every older tag that is not access done, and parks it on a conflicting tag. It
also parks it on a slot that is draining. Otherwise the request counts as
issued. Stage 3 decides from the entry and the slots. It reads zeros, sends the
memory accesses, claims a slot for a zero-page fill or a promotion, or marks a
demotion aborted. A conflicting request may park on any one of the older
conflicting tags, and the model tries every choice.

The migration engine issues copy reads and writes per line. A fill writes
zeros, a promotion reads the extent and writes the frame, and a demotion reads
the frame and writes the extent. A demotion whose frame is all zero writes
nothing and commits to a zero page. The copy phase ends when every copy write
has its B. The drain then waits until no request of the page is between stage
1 and stage 3 or has a memory access outstanding, and the commit writes the
entry in one step. The old location returns to the free list at commit, or at
its last B if a write to it is still outstanding. One policy migration
(a demotion of a hot page or a promotion of a cold page) may be admitted per
sequence, and only while no replay is waiting.

The memory may complete any outstanding access at any time. A write changes
the memory only when it completes, and a read returns the contents at the time
it completes. A freed location is filled with a marker value, so a read of
stale contents cannot pass the data check. A memory response to a request
that is not issued, or to a slot that is not copying, is an error. When every
request of a sequence has responded and no migration is active, the model
starts a new sequence from the current tier.

Pipeline model
--------------

``bic_page_pipe.m`` holds the same page, pool, memory, tags and slots, and
adds the registers of stages 2 and 3 and the migration engine's pipeline
operations. One rule is one clock cycle. In each cycle:

1. Stage 1 picks the oldest ready replay, else a pending migration operation
   (lookup and pin for a policy admission, or the atomic entry write of a
   commit), else the oldest queued request. A host request is compared with
   the tags that are not access done, which include the requests in stages 2
   and 3, and with the slots as they stood at the start of the cycle. It parks
   on the youngest conflicting older tag, parks on a draining slot, or moves to
   stage 2.
2. Stage 2 reads the entry as it stood at the start of the cycle.
3. Stage 3 compares the page with every slot again, including a claim made in
   the previous cycle, and decides. A claim made here is seen by stage 1 from
   the next cycle. A policy admission in stage 3 is dropped when the page
   already has a slot or the entry no longer has the tier the hint expected.
4. Every parked request whose target is access done, or whose slot has
   committed, becomes ready to replay.

Host acceptance, memory completions, copy steps, the end of a drain, policy
hints and responses happen between clock edges in any order and any number.
The pipeline has no stall other than the ones listed.

Sizes
-----

=====================================  =========  ==========
item                                   message    pipeline
=====================================  =========  ==========
host pages                             1          1
lines per page                         2          2
AXI IDs                                2          2
host requests per sequence             3          3
migration slots                        2          2
frames                                 2          2
extents                                1          1
policy migrations per sequence         1          1
requests between stage 1 and stage 3   2          2
park target                            any        youngest
=====================================  =========  ==========

Properties
----------

Both models check the following. A failed check stops the run with a trace.

Data
   Every read returns, line by line, the data of the latest write accepted
   before it, or zero if there is none. The reference memory is updated at
   acceptance.

Ownership
   Every frame and the extent has exactly one owner. The page entry points at
   a location that the page owns, every active slot owns its new location, a
   location owned by the page or a slot is referenced by it, and a location
   waiting for its last B is referenced by nobody. Releasing a location that
   the page or a slot does not own is an error, and so is any memory access
   that completes on a free location. A page has at most one migration.

Order
   A response is sent only when every older request of its ID and direction
   has responded. The model checks that this rule together with parking,
   replay and the drain always lets every request respond.

Messages
   A memory response reaches only a requester that expects it.

Deadlock
   Rumur reports a state in which no rule makes progress. Policy migrations
   are limited per sequence, so every run that does not end its sequence
   stops in such a state. The message model also checks the liveness property
   that from every state all requests can respond and every migration can
   commit.

Coverage
   Each model must reach a read parked on an older write, a write parked on a
   migration, a response held behind a parked request of its ID, demotion
   reads held for an earlier write, an aborted demotion, demotions to the
   extent and to a zero page, a promotion, and two host requests between
   stage 1 and stage 3. A cover point that is not reached fails the run.

Results
-------

``make model`` measured the following on the shared build host, with the
verifier using every core for the models and one core for the variants.

=======================================  ========  ===========  ===========  ========
run                                      result    states       rules        time (s)
=======================================  ========  ===========  ===========  ========
message model                            pass      2,100,987    7,671,324    148
message model without demotion hold      fails     963,073      3,089,548    37
message model without stage 3 compare    fails     7,997        12,909       0
pipeline model                           pass      3,818,786    13,250,334   80
pipeline model without demotion hold     fails     3,193,742    10,734,180   125
pipeline model without stage 3 compare   fails     37,589       66,110       1
=======================================  ========  ===========  ===========  ========

Each model is built twice more with one protection removed, the demotion hold
(``DEMOTION_READ_HOLD``) or the stage 3 slot compare
(``STAGE3_SLOT_COMPARE``), and ``make model`` fails unless each of these
variants gives a counterexample. The constants exist only in the models. The
message model proves its liveness property within the time shown. The same
property on the pipeline model proved about 4,000 states per second against
3.8 million, so it is left out and the pipeline model relies on deadlock
detection alone.

What the models leave out
-------------------------

* More than one page. Frames and the extent are never shared with another
  page, so reuse across pages is checked only through the free marker.
* Metadata cache misses, pinning, write-back and fills. Every lookup hits.
* Allocation refusal, memory errors, stream validation errors and the SLVERR
  paths that follow them. With one page a host-triggered migration always
  finds a slot and a frame.
* INIT, FLUSH, ENABLE and reset.
* Bursts of more than two lines, tag reuse within a sequence, and the limits
  of tags and buffers.
* The decompressor and compressor. A copy is one read and one write per line,
  and an incompressible demotion is not modeled.
* The extent class exchange, the reserve, watermarks, hotness, the
  bandwidth cap and the memory classes.
* Memory and engine timing. Any number of memory completions and copy steps
  may fall in one cycle.

Rules for the specification
---------------------------

The following rules were settled in writing the models, which check them
as written here.

1. A request that conflicts with several older requests parks on any one of
   them. The choice is free, because the replay repeats the hazard check.
2. A parked request becomes ready to replay in any cycle in which its target
   tag is access done or its slot has committed. The check is made every
   cycle against the target's state, so a request that parks in the cycle its
   target finishes is still replayed.
3. Stage 3 uses its own slot compare, not the one made in stage 1, for every
   decision. A write that finds a fill or promotion parks on it, a write that
   finds a demotion goes to the frame and aborts it, and a read uses the old
   location. A policy admission that finds a slot for the page is dropped.
4. The hold set of a demotion is taken when its slot becomes visible to
   stage 1. It holds every write to the page that is in stage 2 or 3 or has a
   memory access without its B at that point, including the request that left
   stage 1 in the claim cycle. The demotion's frame reads start only when none
   of these writes is issued any longer, that is, each is access done or has
   parked.
5. A policy migration of a page is not admitted while a request of that page
   is ready to replay. Replays take stage 1 ahead of migration operations,
   which gives this in the pipeline. Without it a demotion can slip in between
   a fill's commit and the replay of the write that caused it, return the page
   to the zero page and force another fill, so the write can be starved.
6. The drain is complete when no request of the page is in stage 2 or 3 or has
   a memory access outstanding. Queued, parked and ready requests do not
   count, because stage 1 parks them on the draining slot.
7. No request of the page is in stages 1 to 3 while the commit's entry write
   is in stage 3, so stage 2 needs no bypass from that write.
8. At commit, no host access of any kind to the old location is outstanding.
   The old location returns to the free list at commit, or at its last B if
   a copy write to it is still outstanding.
9. A demotion marked aborted issues no further copy reads or writes. Its copy
   phase ends when its outstanding accesses complete, and the extent is
   released after the last extent write has its B.
10. A demotion that reads an all-zero frame writes no extent, commits the page
    as a zero page, and releases both the frame and the extent.

Counterexamples and directed tests
----------------------------------

Without the demotion hold, both models lose a write in the same way. A hot
page holds zeros. A write to line 0 is issued, and a demotion of the page is
admitted while the write's B is outstanding. In the pipeline model the write
is in stage 3 when the admission is in stage 2, so the write never sees the
slot. The demotion reads lines 0 and 1 before the B, finds the frame all zero,
and commits the page as a zero page after the B arrives. A read of line 0 that
was accepted after the write returns zeros. A multi-threaded run of the
pipeline model found the same loss on a zero page, where the write is the
replay of the write that caused the fill.

Without the stage 3 compare, a page gets two migrations. In the pipeline
model, writes to lines 0 and 1 of a zero page pass stage 1 in consecutive
cycles. Neither sees the other's claim, so both claim a fill, with frames 0
and 1. The first check to fail is the one-migration invariant. With that
invariant removed, the run ends after both commits with frame 0 owned by the
page but not referenced, which is a leaked frame. In the message model a host
write to a cold page is between stage 1 and stage 3 when a policy promotion
of the page is admitted, and the write claims a second promotion. A
multi-threaded run also found a write that parks on an older read, replays
behind a younger write to the other line, and claims a second fill with it.

Each counterexample gives a test for the top-level testbench. The memory
model must be able to delay a chosen write B while it answers reads at once.
The last column names the tests of the test list that cover each case.

.. list-table::
   :header-rows: 1
   :widths: 16 34 28 22

   * - test
     - stimulus
     - expected outcome
     - top-level tests
   * - demotion while a write B is held
     - Hot page P whose frame holds zeros. Write (ID 1) to line 0 of P, with
       its memory B held for 200 cycles. P is the only demotion candidate, so
       its demotion is admitted while the B is held. Read (ID 1) of line 0
       accepted after the write. Repeat with nonzero data in line 1.
     - The demotion's frame reads of P are issued only after the held B. P
       is not committed as a zero page. The read returns the written data,
       also after the page has gone cold in the repeat.
     - ``demote_write_mid`` (writes with delayed B at random delays during
       demotions), ``demote_write_phase`` (a write placed in each phase)
   * - demotion of a filled zero page
     - Zero page P. Write (ID 1) to lines 0 and 1. After the fill, the
       replayed write's B is held and a demotion of P is admitted. Read
       (ID 0) of line 1.
     - P is not committed as a zero page. The read returns the written data.
     - ``demote_filled_zero``
   * - two writes one cycle apart
     - Zero page P. Writes (ID 1) to lines 0 and 1 of P accepted in
       consecutive cycles. Repeat on a cold page in extent E with IDs 0
       and 1.
     - One fill or promotion of P. The frame free count falls by one, and
       in the repeat E returns to its free stack once. Both writes get OKAY
       and read back.
     - ``proto_two_writes``, ``zero_two_writes``, ``cold_promote_two_writes``
   * - replayed write passes a younger write
     - Zero page P. Read of line 0, write of line 0 and write of line 1, all
       ID 0, back to back.
     - One zero-page fill. The frame free count falls by one. Both lines
       read back the written data.
     - ``proto_replay_pass``
   * - policy promotion meets a host write
     - Cold page P with a policy promotion hinted. A host write to P is swept
       over the four cycles around the admission.
     - One migration of P. The write parks on the promotion and replays as a
       hot write. The frame free count falls by one.
     - ``policy_promote_write``, ``policy_refused_write`` (writes to P 0 to
       40 cycles after the read that starts its promotion)
