Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and were given
only the requirements and the plan. A second review of the plan followed. Each finding
below is a concrete case that broke the plan or, in the last table, the design, with its
severity, the fix in the design and the tests or runs that reach the case. These are
top-level tests of the test list, tests of a unit's own testbench, or make targets.

Ordinary operation
------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 30 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - Two writes to different lines of one zero or cold page, one cycle apart, both read
       the entry before either claims a migration, so two frames are taken and one leaks
       (a cold extent is freed twice).
     - corruption, leak
     - A migration slot is claimed in stage 3 in the decision cycle and is seen by the
       next stage 1 compare. Stage 3 compares the page against every slot again (see S2).
     - top: ``zero_two_writes``, ``proto_two_writes``; hazard unit: ``two_writes_zero_page``
   * - O2
     - A write parks on a zero-page fill, a read of the same line parks on the write, and
       a second read of the same ID returns zeros but waits for the first read's response.
       The commit drain waits on the second read, which waits on the first, which waits
       on the write, which waits on the commit.
     - hang
     - Each tag has an access-done point separate from its response. Replays and the
       commit drain wait only for access done.
     - top: ``o2_drain_order``; hazard unit: ``drain_deadlock``
   * - O3
     - The zero-fill beats and the replayed host write to line 0 are both outstanding on
       different IDs and the memory completes the host write first, so the zeros land on
       top of it.
     - corruption, double owner
     - A copy phase ends at the B of its last write. A location is freed only after all
       its writes have their B. A stack refill waits for the B of any spill to its line.
     - top: ``zero_fill_race`` (the DRAM model completes IDs in any order)
   * - O4
     - A policy promotion stalls mid-block when the cap goes to zero and blocks every host
       cold read, or a stream of host cold reads starves a write-triggered promotion.
     - hang
     - A decode job starts only with its whole input buffered and room at its
       destination. Host jobs and promotions have their own history contexts, and
       promotions that a host write waits on rank with host jobs by age.
     - top: ``cold_latency_promote`` (the cap drops to zero during a policy promotion),
       ``cold_promote_starve``, ``cold_promote_cap``; decompressor unit: ``preempt`` and
       ``urgent`` tests
   * - O5
     - A pointer-table block of about 126 sequences at one sequence per cycle puts the
       last line of a cold read at about 170 cycles.
     - target missed
     - The decoder's output window completes up to two sequences per cycle.
     - top: ``cold_latency`` (first data per corpus and line position, and the
       113-sequence block); decompressor unit: decode rate printed per corpus

Limits, errors and mode changes
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 30 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - With 16 frames and the reserve used up, a write to a cold page waits on a promotion
       that can never be admitted, and the later responses of its ID wait behind it.
     - hang
     - A host-triggered migration that cannot get a frame is refused. Its waiting writes
       get SLVERR and the allocation-failure interrupt.
     - top: ``cold_promote_reserve`` (16 frames, a write to a cold page with no frame
       free), ``demote_small_hot`` (four promotions find no frame), ``frame_exhaust``
   * - L2
     - A write waits on the promotion of a page whose stream is corrupt. The promotion
       aborts and the write either stays parked or starts the same promotion again.
     - hang
     - Every request waiting on an aborted migration completes with SLVERR and is not
       replayed. The aborted migration returns its new frame once its writes have their B.
     - top: ``cold_promote_corrupt``; hazard unit: ``abort``
   * - L3
     - With the cap at zero, INIT and FLUSH never finish, and three capped policy
       demotions pinned in one set leave a host zero-page fill no way to pin.
     - hang
     - INIT, FLUSH and allocator traffic are host class. A cap of zero stops new policy
       migrations while those in flight finish in the host class. Policy migrations pin
       at most two ways of a set, host-triggered ones a third.
     - top: ``cap_zero`` (INIT and FLUSH with the cap at zero), ``demote_cap``,
       ``demote_evict_pressure`` (demotions pinned in one metadata set beside host
       traffic); metadata cache unit: ``pin_limits``; policy unit: ``scan_cap_zero_class``
   * - L4
     - INIT during a promotion resets the bump pointer while the promotion still holds a
       frame from it, so the frame is later given to a second page.
     - corruption
     - INIT and FLUSH are accepted only while ENABLE is clear and the block is idle.
       Otherwise they are ignored and logged.
     - top: ``cmd_while_busy``, ``cmd_refused_inflight``
   * - L5
     - A metadata write-back fails after the page's old extent was reused, so a later
       miss reads the stale entry and returns another page's data with OKAY.
     - corruption
     - A write-back or spill BRESP error, or a refill RRESP error, puts the block in the
       fatal state until INIT.
     - top: ``fatal_wb``, ``fatal_spill``, ``fatal_refill``; metadata cache unit:
       ``wb_error``

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 30 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - At one sequence per cycle a pointer-table read takes about 170 cycles, and a host
       read that arrives as a promotion block starts waits for the whole block.
     - target missed
     - Two sequences per cycle and a separate history context for host jobs. The 4-byte
       match case is measured and listed if it misses.
     - top: ``cold_latency``, ``cold_latency_promote`` and ``cold_latency_match4`` (first
       data of a 64-byte read, printed against 160 cycles); decompressor unit: rate and
       cycles to the last line
   * - B2
     - With one 1 KB block buffer the compressor idles about 30 cycles per block and
       reaches 6.5 input bytes per cycle.
     - target missed
     - A 2 KB ping-pong block buffer and hash valid bits in flops.
     - compressor unit: input rate over back-to-back pages of each corpus and of dense
       sequences, checked against 8 bytes per cycle; top: ``demote_enc_rate``
   * - B3
     - A raw block starting at extent byte 300 covers 17 beats and can never fit a 16-beat
       input slot, and a 3 KB extent at 0xA00 crosses a DRAM 4 KB boundary.
     - hang
     - 17-beat input slots, and fetches are split at 4 KB boundaries.
     - top: ``cold_read_corpus`` (float and random pages keep two raw blocks at unaligned
       offsets of a 3 KB extent, and half of those extents cross a DRAM 4 KB boundary,
       which the DRAM model fails in any burst); decompressor unit: ``raw align``, the raw
       17-beat case at every byte alignment
   * - B4
     - Finding the lowest of 256 counts in one cycle takes about 5 ns.
     - timing
     - No search. The candidate table holds only pages that crossed the threshold, in
       crossing order, so it never replaces an entry (see P21).
     - policy unit: ``full_table``, ``exact_random``, ``offer_hidden_while_closed``;
       top: ``policy_promote``
   * - B5
     - Every access dirties the hotness field, so uniform traffic beyond the cache drops
       well below 90% of port bandwidth.
     - target missed beyond the cache
     - None in the design. The target is met over a footprint whose metadata stays in the
       cache and missed over twice the cache, which is listed as a known issue.
     - top: ``perf_hot_random`` (2,048 pages, held to 90%) and ``perf_hot_large`` (4,096
       pages, held to 90% and listed as a known issue)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 30 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A host write to a hot page is in flight with its B pending when a demotion of the
       page is admitted. The demotion's frame read overtakes the write in memory, and the
       commit then makes the stale copy the page's data.
     - corruption
     - A slot's drain set includes every request of the page issued before the slot
       became visible, and a demotion's frame reads wait until that set is empty.
     - hazard unit: the quiet monitor in every random test; ``make model`` (both Murphi
       models fail with the fix removed); top: ``demote_write_mid`` (writes with delayed
       B while their pages are demoted), ``demote_write_phase``
   * - S2
     - Writes to lines 0 and 1 of a cold page enter stage 1 one cycle apart. The second
       was compared before the first claimed its slot, so both claim a slot and the
       extent is later freed twice.
     - corruption
     - Stage 3 compares the page with every slot, including one claimed in the previous
       cycle, and parks on a match instead of claiming.
     - top: ``zero_two_writes``, ``proto_two_writes``; hazard unit:
       ``two_writes_zero_page``; ``make model`` (both Murphi models fail with the fix
       removed)
   * - S3
     - A corrupt cold block delivers wrong lines to the read buffer before validation
       rejects the block, so a read can return bad data with OKAY depending on timing.
     - corruption
     - A cold burst starts on R only after every block job it uses has been validated to
       the end of its block, so the response is SLVERR whatever the timing.
     - top: ``cold_stream_error`` (every corruption kind, every beat SLVERR);
       decompressor unit: corrupt stream tests
   * - S4
     - A capped policy promotion holds both decompressor input slots, so a host cold read
       has nowhere to fetch and waits for the cap.
     - hang
     - Host jobs and promotions have separate input slots, so a policy promotion never
       occupies a host slot.
     - top: ``cold_latency_promote``; decompressor unit: separate input slots,
       ``preempt`` and ``urgent`` tests
   * - S5
     - A legal narrow INCR write of 256 beats fills the 128-beat write buffer before its
       last beat, so it is never accepted and blocks every later write.
     - hang
     - AW is taken before its W data, and the beats of a rejected write are discarded as
       they arrive. A rejected read needs no read buffer slots.
     - top: ``narrow_long``
   * - S6
     - A text block of 113 sequences of 4 literals and a 5-byte match decodes at one
       sequence per cycle, giving 167 cycles to the last line.
     - target missed
     - The output window is filled across sequence boundaries, carrying the rest of a run
       into the next cycle, and the budget counts the input beats.
     - top: ``cold_latency`` (the 113-sequence block); decompressor unit: decode rate

Ports and structure
-------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 30 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - ``o_host_arready`` was decoded from the AR payload through the burst check and the
       read buffer allocator, and every READY was gated with ``i_rst_n``, so inputs
       reached outputs in the same cycle and the port could not be timed with the
       specified input and output delays.
     - timing
     - AR READY is a register with a held request behind it, and reset reaches the
       outputs only through registers. A held read keeps its place in acceptance order.
     - ``make elab`` (input to output check on the elaborated block), ``make synth``
       (the same check in OpenSTA); top: ``full_tags``, ``rw_collide``, ``perf_latency``
   * - P2
     - ``o_mem_wlast`` came from W payload registers without reset and was unknown after
       reset while WVALID was low.
     - unknown output
     - LAST is masked with WVALID.
     - ``make gl`` (the synthesized netlist in Icarus Verilog from unknown state, with
       ``o_mem_wlast`` checked from the first reset edge; run on a netlist synthesized
       before the host port's W hold register was added)
   * - P3
     - Hot writes a few cycles apart lost the first-beat prefetch for every write after
       the first, because the prefetch hint left its queue a cycle after the grant, and
       took 7 cycles over the DRAM latency.
     - target missed
     - The hint leaves its queue in the cycle of its grant.
     - top: ``perf_write_queue``
   * - P4
     - The cap is set to zero while a migration-class request of a promotion or demotion
       waits in the memory port. The request waits for tokens that never come, and the
       migration holds its slot and pin until the cap is raised.
     - hang
     - While the cap is zero the migration class is not limited. No policy migration is
       admitted then, so only migrations already in flight use it.
     - top: ``cold_latency_promote``, ``cold_promote_cap``, ``demote_cap``
   * - P5
     - Setting the cap to zero marked every promotion in flight as one that a host write
       waits on, so a host cold read waited behind a policy promotion's block and gave
       first data after up to 305 cycles.
     - target missed
     - Only a waiting host write raises a promotion's rank in the decompressor.
     - top: ``cold_latency_promote``
   * - P6
     - The scanner offers a page for demotion again from a DRAM line that the cleaning walk
       has not written back yet, and its ``MIG_PIN`` reaches stage 2 in the cycle after the
       page's last commit unpinned it. The cache set the pin in stage 2, and stage 3 then
       answered ``PIN_NO`` because the committing slot still held the page. No slot owned
       the pin, so the page was never demoted again, and a write to it as a zero page was
       retried until the watchdog fired.
     - hang
     - The cache sets a ``MIG_PIN`` pin in stage 3 from the pipeline's pin input, as for a
       host claim, so a pin is set only when the pipeline grants it. Assertions check that
       a pinned page has a live slot, that only that slot unpins it, and that no slot
       releases with its pin set.
     - metadata cache unit: ``pin_refused`` and the random tests, which refuse pins in
       stage 3; top: ``demote_repin`` (seed 1 reaches the window and fails without the
       fix) and ``demote_watermarks`` seed 1, whose write to cold page 50 was retried for
       ever after a pin refused two cycles behind the page's commit, and which passes
       with the fix alone added to that tree
   * - P7
     - A host write parks on a demotion during its commit drain, and its counted lookup
       sets the written flag. The demotion finds the page over 3 KB and its commit writes
       ``MIG`` incompressible and clears the flag. The write replays with a lookup that is
       not counted, which did not set the flag, so the written page kept the mark.
     - target missed
     - Every host write hit sets the written flag and dirties the entry, whether or not
       it counts. Only the count and the epoch stamp depend on the count flag.
     - metadata cache unit: ``no_count`` and the random tests (the model clears the mark
       on every write hit); top: ``demote_write_incompressible`` (a write placed from the
       last frame beat of a random page's demotion to past its end)
   * - P8
     - A page is cleaned, dirtied and evicted, so its second write-back waits for the B
       of the first. With ENABLE clear and host traffic drained, INIT written between that
       B and the second write's AW could clear the metadata line before the second write
       lands.
     - corruption
     - None needed. A write-back slot that waits is busy, so the block is not idle and
       INIT is refused until the last write-back has its B, as the microarchitecture
       document states (Metadata cache).
     - top: ``init_wb_pending`` (INIT written until taken while delayed metadata
       write-backs are outstanding); metadata cache unit: the random tests check that one
       page never has two write-backs in flight
   * - P9
     - A write to a zero or cold page waits for its migration while its first beat is held
       for the memory port. A younger hot write is granted, and the port could pair its
       AW with the held beat of the older write.
     - corruption
     - None needed. A held beat is offered only in the cycle of a grant with its own tag,
       and a grant with another tag streams its burst from its first beat.
     - top: ``parked_write_pair`` (writes to zero pages wait on delayed fills while
       younger hot writes on other IDs are granted); ``zero_random``, ``hot_random`` and
       ``write_queue_latency`` mix parked and hot writes
   * - P10
     - ``bic_host_port`` built alone with its parameters at their defaults answers every
       write to a cold page with SLVERR and a ``META`` record, because the switch that
       enables write-triggered promotion was off below ``bic_top``.
     - wrong response
     - The switch is removed, and a write to a cold page always claims a promotion.
     - hazard unit: ``cold``, ``cold_reads`` and the random tests (cold writes promote,
       writes to a corrupt page fail with the promotion); top: the cold-page tests
   * - P11
     - BREADY is held low, so every write tag is busy and the last W beat of each write
       waits for one. Every read on AR is held behind that beat, whatever its page, so reads
       run at the rate of the B channel.
     - target missed
     - Only a read of the waiting write's page, or any read while that write is to be
       rejected, is held. Other reads go in at once.
     - top: ``perf_write_tags_full`` (rates printed), ``rw_collide``, ``full_tags``
   * - P12
     - Sixteen writes to cold pages, 400 cycles apart, under a steady stream of host cold
       reads. A promotion took its age job by job, and its later jobs entered the
       decompressor only as room freed in the promotion queue, so host jobs accepted after
       the write ranked ahead of them. Each promotion took longer than the gap between
       writes, and the last write waited 5,239 cycles. Ranking the promotion by the age of
       its first job bounded the write but made a host cold read issued during the
       promotion wait for its older blocks (first data after 202 to 214 cycles against 160).
     - unbounded wait, target missed
     - Host jobs go ahead of an urgent promotion until eight of them have ended in its
       copy phase, and its remaining blocks then go first, so no age is compared. The bound
       on a write that waits on a promotion is in the specification and counts those eight
       jobs.
     - top: ``cold_promote_starve`` (each write against the bound), ``cold_latency_urgent``
       (cold reads during such a promotion)
   * - P13
     - Statistics counter 14 counted every refused allocation request, including those of
       policy promotions that lost their frames to other allocations after admission. The
       count depended on the policy's timing, so the testbench could not check it against
       the refused host writes.
     - wrong count
     - Only refusals of zero-page fills and write-triggered promotions are counted, one
       for each refused fill or promotion.
     - top: ``frame_exhaust``, ``cold_promote_reserve``, ``stress_mixed`` (no refused
       write, so the counter must stay at zero)
   * - P14
     - A read of ``STAT_LO(n)`` returns the low word as it was in the setup phase, but the
       high bits were latched for ``STAT_HI(n)`` in the access phase. An increment in the
       setup phase that carries out of the low word gave a 48-bit value 2^32 too high.
     - wrong value
     - The high bits latched at the access phase are taken from the setup phase as well.
     - top: ``stat_hi_carry`` (counter 0 preset a few counts short of a carry out of its
       low word, with the carry falling in the setup and in the access phase of
       ``STAT_LO`` reads)
   * - P15
     - Host hot traffic keeps one lookup in stage 1 every cycle while the scanner wants a
       demotion. The cleaning walk stepped only in cycles without a lookup, so the entry of
       a page written once as a zero page stayed dirty in the cache. The scanner read the
       stale zero entry from DRAM on every pass and never offered the page, and no
       demotion ran while the watermarks asked for one.
     - hang
     - The walk passes clean sets in any cycle, steps in hold cycles without a fill, and
       after 15 cycles without a step raises hold for one cycle to take a bubble.
     - top: ``parked_migration_throughput`` (second phase)
   * - P16
     - A write reaches a page just after its demotion commits and parks on the
       write-triggered promotion that follows. The DRAM model answers each extent fetch
       4,000 cycles late, so the promotion copies for about 16,600 cycles while hot
       requests to other pages go on. With a 14-bit sequence number, the hazard table's
       age stop closed intake once the write was 6,145 loads behind, and no host request
       was taken for 9,269 cycles.
     - stall
     - The sequence number has 16 bits, so intake stops only once a waiting request is
       24,577 to 28,673 loads behind. The stop itself stays, because two requests that both
       outlived a shorter range could no longer be ordered.
     - top: ``parked_migration_throughput`` (second phase); hazard unit: ``seq_wrap_120``,
       ``seq_wrap_1500`` and ``seq_wrap_33018`` (intake runs past the old stop and stops
       before half the range)
   * - P17
     - With 24 host cold reads of one line or one block open, their read buffer blocks are
       reserved from acceptance until their decode ends. A read at the head of AR that finds
       no free block of its size holds the channel, and hot reads behind it wait although
       they do not need the decompressor. AR was held in about 80% of cycles, mostly for
       want of a block, and hot traffic reached 34% of port bandwidth without any migration
       and 29 to 32% with a write parked on a policy promotion.
     - target missed
     - A cold read of at most 16 beats whose older open reads of its ID are all queued for
       decoding gives its block back at the decision and takes one again when the cold
       sequencer starts it. The top 16 beats are kept for such reads, which take other
       blocks only while no read on AR waits for one. On seeds 1 to 8 the hot rate of the
       first phase is 87 to 96% (33 to 41% before) and 45 to 92% without the parked write
       (31 to 42% before). Hot responses can still pause for up to 654 cycles without the
       parked write, while a cold read of 16 beats waits on AR for a free aligned block before
       it is known to be cold.
     - top: ``parked_migration_throughput`` (first phase, seeds 1, 4 and 6 in the test list,
       1 to 8 run), ``cold_hot_same_id`` (hot and cold reads of one ID), ``cold_latency`` and
       its variants
   * - P18
     - The window planner filled the window run after run, each run waiting for the fill,
       bank set and port of the one before, after the context choice. The path from one
       context's run queue read position to the other context's entry count missed setup
       by 45.9 ps in the synthesis of the whole block.
     - timing
     - Each run carries its end position in the block from the parser. The planner
       derives the reach, source banks and port need of the four heads in parallel, splits
       the matches over the two ports by trying the eight assignments in a fixed order, and chooses
       the context a cycle ahead.
     - decompressor unit: every test, with the window planner's bank assertion;
       ``make synth`` of the decompressor alone on an earlier tree (+779.7 ps at the planner,
       +641.5 ps for the unit) and of the whole block (+517.7 ps at the decompressor,
       +462.4 ps for the block)
   * - P19
     - Three migrations pin three ways of a set while host requests to sixteen other pages of
       the set keep missing. A refused miss is retried only after an unpin, fill or
       write-back wakes it, and its replay reaches the cache several cycles after new
       requests, which take the freed way first. A clean way just filled was also taken by
       the next miss before the requests waiting on it replayed, so they missed again. In
       ``meta_pinned_set`` seed 18 a write to page 0x1609 was still refused 1,049 cycles
       after a migration of its set ended, against the specified 1,024.
     - unbounded wait
     - The first host miss refused for want of a way reserves its set. Until a host lookup
       finds the reserved page, other pages take no way of the set and pin none, and the
       end of the reservation wakes the refused requests. The specified wait bound is now
       that of the reserved page.
     - top: ``meta_pinned_set`` seeds 18, 22, 23, 25, 30, 36 and 38 and
       ``demote_evict_pressure`` seeds 25, 31, 34, 36 and 37 (the cache's wait assertion
       fired on each without the fix), and both tests at seeds 1 to 50 in a seed sweep
       outside CI, of which seeds 1 to 45 ran on trees without the fix; metadata cache
       unit: the random tests (pins refused beside a refused page)
   * - P20
     - In the synthesized netlist started from unknown state, ``done`` of the host read
       engine was unknown while the engine was idle, although its RTL value is zero there.
       The selected burst took the fields of the picked tag in every cycle, and with no tag
       ready the pick named a tag that had never been accepted, whose fields were never
       written. The unknown buffer free and clear then made the busy bits of the last hot
       read's block and the valid bit of the slot written by the next cold read unknown, so
       the first cold read returned an unknown RVALID.
     - unknown output
     - The selected burst is reset and loads only a picked tag. An assertion checks that a
       pick names a tag in use.
     - ``make gl`` (the first cold read, which passes on a netlist with the fix); top:
       ``hot_directed``, ``hot_random``, ``cold_hot_same_id``, ``cold_latency``,
       ``cold_random``, ``cold_reset``, ``reset_mid_traffic`` and ``full_tags`` with the
       new assertion
   * - P21
     - Ten cold pages are read four times each in a burst of single-beat reads at
       ``THRESH.PROMOTE`` 4. The hint queue of the candidate table held four hints and the
       table took one every two cycles, so the fourth hints of five pages were dropped and
       only 8 of the 10 pages were promoted. Separately, 24 pages crossed the threshold
       while ``FRAME_LOW_WM`` held promotions back, and the 16-entry crossing queue kept 16
       of them. The other 8 stayed in the table above the threshold and were never offered.
     - lost candidates
     - The table holds only pages that crossed the threshold, up to 256, as a queue in
       crossing order. It takes one hint per cycle with no queue in front, compares each
       crossing with the table, the page being written and the pages held by the engine,
       and never replaces an entry. A crossing is ignored only when its page is waiting or
       under its policy promotion, or when 256 pages are waiting.
     - top: ``policy_hint_burst``, ``policy_hint_burst_epoch``, ``policy_cross_many``;
       policy unit: ``hint_burst_order``, ``many_crossings``, ``burst_dedupe``,
       ``hint_every_cycle``
   * - P22
     - Eight pages of one metadata set keep its ways pinned by zero-page fills, and the
       set is reserved for a refused page. A write-back error puts the block in the fatal
       state, where the reserved page's request is answered with SLVERR without its entry
       being found. The reservation stayed until INIT, and the cache's wait assertion fired
       after the next unpin of the set.
     - false assertion, set held
     - In the fatal state the reservation ends when a request to its page is answered.
     - top: ``meta_reserve_fatal``; metadata cache unit: ``reserve_fatal``
   * - P23
     - Three metadata sets under fills, promotions and demotions, with metadata reads
       answered within 256 cycles and write-backs in up to 3,000. The reserved page waited
       behind misses of other sets that took every miss register and write-back slot
       freed after an unpin, and behind the B of a write-back of its own entry, so the
       1,024-cycle bound was missed and its assertion fired on legal input.
     - false assertion, bound missed
     - While a set is reserved, the last free miss register and write-back slot are kept
       for the reserved page. The specification states the bound only while metadata reads
       and write-backs are answered within 256 cycles, and the assertion checks it only
       then, from counters of those ages at the cache's ports.
     - top: ``meta_reserve_slow_wb``; metadata cache unit: ``reserve_slow_wb_71``,
       ``reserve_slow_wb_72``, ``reserve_spare_mshr`` and ``reserve_spare_wb`` (the wait
       assertion fired on each of the last two without its half of the fix)
   * - P24
     - The synthesis timing of the block left out every path from ``i_rst_n``, but the
       reset was also ANDed into same-cycle ready and enable terms of the memory port
       (W channel and split), the allocator, the metadata cache's hold and the copy unit,
       each a one-cycle path from a port with the fan-out of the whole block.
     - untimed path
     - The reset was taken out of every same-cycle term, where the synchronous clear of the
       flops already covers it, so ``i_rst_n`` reaches only flop data pins through their
       clear. ``make synth`` times the reset paths with the delay and slew of an estimated
       reset tree over the whole block instead of leaving them out.
     - top: ``reset_first_cycle``, ``reset_mid_traffic``, ``reset_mid_demotion``,
       ``reset_mid_command``, ``cold_reset``; copy unit: ``reset_mid``; ``make synth``
   * - P25
     - Every layout assumed its inputs change no earlier than 50 ps after the reference
       edge and guaranteed only 0 ps at its outputs, so a path across two layouts was
       credited with up to 18 ps of hold margin that no layout provided.
     - hold budget
     - Inputs are given 30 ps, below the 32 ps fastest clock-to-output of the library's
       flops at BC, and outputs are checked against the edge. The layouts in Butternut-IMC,
       section Layout by unit, ran with these budgets.
     - ``make pnr``
   * - P26
     - A review of the rows P21 to P23 found that the reserved page's bound can be missed
       under its own conditions. Older host requests of other pages that are refused again
       at every wake replay oldest first ahead of the reserved page's request, and with
       about 100 of them waiting on miss registers the page's entry was estimated to be
       found some 1,800 cycles after the unpin. A reservation made with no migration in the
       set had no stated bound and no check.
     - false assertion, spec gap
     - The bound after an unpin is 2,048 cycles and a reservation without pins has one of
       4,096 cycles, both stated only while no host request of another page waits to be
       retried, beside the two 256-cycle answer conditions. The assertion skips a wait in
       which another page is refused.
     - metadata cache unit: ``reserve_older_waiters`` (125 older requests of other sets
       are replayed oldest first ahead of the reserved page at every wake, and the test
       checks only that the page's entry is found after the unpin and prints the wait),
       ``reserve_spare_mshr``, ``reserve_spare_wb``; top: ``meta_pinned_set``,
       ``demote_evict_pressure``, ``meta_reserve_slow_wb``. No test reproduces the
       starvation by older waiters, and the specification states the condition that rules
       it out instead.
   * - P27
     - The same review found the candidate rules open for a verifier: whether a crossing is
       compared with the offer register, whether a crossing that meets a full table while a
       candidate leaves is kept, whether waiting candidates are judged again, whether INIT
       clears a chosen promotion, and whether the zero cap covers the reset value of
       ``CAP``. A handshake at the first reset edge was also left open.
     - spec gap
     - The specification states each outcome (the crossing in the two cycles around a full
       table may be ignored, waiting candidates are not judged again, INIT discards the
       chosen promotion, the zero cap has ``CAP.UNLIMITED`` clear, and a handshake at the
       first reset edge is dropped).
     - policy unit: ``full_table``, ``engine_pages``, ``offer_hidden_while_closed``; top:
       ``policy_cross_many``, ``cap_zero``, ``reset_first_cycle``
