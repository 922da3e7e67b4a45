Test plan
=========

The block is checked at the top level by one SystemVerilog testbench against a C reference
model of the specification, and a few units are checked alone. Every test runs on a fixed
seed with assertions on, from random initial state, under a cycle watchdog. ``make test``
runs them all. The testbench and the model are written from the specification and the
ports of ``bic_top`` only.

Top-level environment
---------------------

The host driver issues INCR and WRAP bursts with random IDs, lengths, start addresses
inside the first line, VALID gaps and RREADY and BREADY backpressure. A monitor records
the acceptance cycle of every request, and the reference model applies writes and answers
reads in acceptance order, so every R beat is compared with the flat memory at the read's
acceptance. A per-ID checker keeps the response order and checks that R bursts are not
interleaved. The DRAM model answers after 26 cycles, completes different IDs in any order,
may interleave R beats of different IDs, applies a write only at its B, injects RRESP and
BRESP errors on chosen ranges, and fails any burst that crosses 4 KB or reuses an
outstanding ID. A test can also answer only the first writes into a range with BRESP
SLVERR, and can draw the answer time of every transfer from a range chosen by direction
and address. Reads of a range so marked are sent ahead of other ready reads, and the
longest answer time of each range is kept, so a test can check that its memory kept the
times it was given. After each test the block is quiesced and flushed, and the model checks
the DRAM image: metadata entries, frame contents and the ownership of every frame and
extent by exactly one page or one free list.
A second walk in the testbench repeats the ownership check from the registers and the DRAM
image alone. It reads every metadata entry of the host space and, for every pool, the
``STACK_DEPTH``, ``BUMP``, ``CACHED`` and ``FREE_COUNT`` registers and the valid entries of
the stack. Every item must belong to exactly one page, one stack entry or the range from
``BUMP`` to ``POOL_COUNT - 1``, ``CACHED`` must be zero, and ``FREE_COUNT`` must equal the
items on the free list. It runs at the end of every test below and of the existing tests
that take frames.

Cold pages are written into DRAM by the testbench after INIT, because no demotion is
needed to make them. Each 1 KB block of a page image is compressed with liblz4 at its
default level and stored raw when its LZ4 form is 1,024 bytes or more. The blocks are packed
in order into the smallest extent class that holds them, and the page's metadata entry is
written with tier 2, the class, ``LOC`` and the four lengths. The extents are taken from the
top of each class pool downwards, and every test gives the pools enough items that the
allocator's bump index stays below them. The image check counts a preloaded extent as owned
by its page or by the free stack, and decodes the extent of every cold page with liblz4
against the model. A corrupted page has one block whose liblz4 stream is edited so that it
fails validation, and liblz4 confirms that it rejects the edited stream. The model answers
every read that covers such a block with SLVERR and zero data, and every write to the page
with SLVERR, because its promotion aborts.

Cold-page tests set ``EPOCH_LEN`` to one cycle, the promotion threshold to 63 and the low
frame watermark to zero. Every count is then halved at least once between two accesses
and stays near one, so none reaches the threshold, and no demotion starts. Tiers change
only through host writes. The page corpora (zero, sparse, text, pointer tables, float arrays and random data)
come from the corpus generator in ``dv/tests/cases``. Float arrays and random data do not
compress, so their cold pages hold two raw blocks of the corpus beside a zero and a sparse
block, once in the low half of the page and once in the high half, which places raw blocks
at unaligned extent offsets. Whole pages of these two corpora stay hot.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Area
     - Tests
   * - hot traffic
     - ``smoke``, ``hot_directed``, ``hot_random`` (three seeds), ``rw_collide`` (two
       seeds), ``mem_split``, ``full_tags``
   * - zero pages and fills
     - ``zero_page``, ``zero_random``, ``zero_two_writes``, ``zero_fill_race``,
       ``proto_two_writes``, ``proto_replay_pass``, ``o2_drain_order``, ``fill_burst``,
       ``frame_exhaust``
   * - metadata cache
     - ``meta_miss_many``, ``meta_writeback``, ``meta_fill_error``, ``meta_invalid``,
       ``epoch_stamp``, ``meta_pinned_set`` (ten seeds: in each of two rounds, two policy
       promotions, two write-triggered promotions and four zero-page fills in one set with
       their frame writes slowed by 400 cycles, beside 600 requests to twelve zero and four
       hot pages of the set; eight fills, at least four promotions, at least three frames
       written by migrations at once, every line read back, the model's image check after
       FLUSH and the written pages hot), ``meta_reserve_fatal`` (two seeds: writes to three
       of eight zero pages of one set start fills whose frame writes take 1,500 to 2,500
       cycles, then random reads and writes to all eight with metadata reads answered in 26
       to 100 cycles and write-backs in 600 to 1,200. The first metadata write-back gets
       BRESP SLVERR, and traffic runs on for 4,000 cycles after ``STATUS.FATAL`` is read as
       set. Every request completes, responses before the fatal state follow the model or are
       SLVERR, every beat more than four cycles after that read is SLVERR, the first record
       is ``FATAL_WB`` with ID 0 and the failed line, the last is ``FATAL_STATE``, and after
       INIT 300 requests to the set and the model's image check after FLUSH pass),
       ``meta_reserve_slow_wb`` (two seeds: three sets of eight pages, three preloaded cold
       and five zero, under 1,200 random requests to the first 16 lines of each page, with
       32 frames, a reserve of 4, ``FRAME_LOW_WM`` 16, ``FRAME_HIGH_WM`` 20, ``EPOCH_LEN``
       2,000 and thresholds of 2 and 63. Metadata reads are answered in 1 to 160 cycles and
       sent ahead of other reads, and every other read and every write in 1 to 3,000 cycles.
       Fills, promotions and demotions must each occur, every response and read follows the
       model, the image check after FLUSH passes, every line reads back, and the longest
       metadata read answer must be at most 256 cycles). The reservation of a set is not
       seen at the ports, so these two tests check completion, responses, data and the DRAM
       image. The bounds on the reserved page, 2,048 cycles after a migration of its set ends
       and 4,096 cycles after a reservation made while no entry of the set is held by a
       migration, are left to the design's own assertion.
   * - memory port classes
     - ``cap_zero``, ``cap_unlimited``
   * - errors and rejections
     - ``err_burst``, ``reject_order``, ``narrow_long``, ``mem_error``, ``err_log``
   * - fatal state
     - ``fatal_wb``, ``fatal_spill``, ``fatal_refill``
   * - commands and registers
     - ``cmd_while_busy``, ``cmd_refused_inflight``, ``enable_edge``, ``init_bad_layout``,
       ``regs_access``, ``regs_header``, ``irq_causes``, ``stats_basic``
   * - reset
     - ``reset_mid_traffic``, ``reset_first_cycle`` (three seeds)
   * - targets
     - ``perf_latency``, ``perf_write_queue``, ``perf_hot_random``, ``perf_hot_large``,
       ``perf_write_tags_full``
   * - migrations
     - ``demote_write_race`` (its metadata never reaches DRAM, so the scanner finds no page
       to demote), ``mig_race`` (two seeds: 32 pages written back, demoted while the host
       reads and writes them, then promoted by the policy and by writes; at least one
       demotion, one abandoned demotion and one promotion, every line read back, ownership
       after FLUSH)

The added latency of a hot access is counted from acceptance to its first R beat or its B,
less the 26 cycles of the DRAM model. ``perf_latency`` sends single-beat reads and then
writes to four cached hot pages, one at a time, and ``perf_write_queue`` sends groups of
four single-beat writes to distinct lines, two to four cycles apart, so that several are
accepted before the first is granted. Both print the worst and mean added latency and fail
above 6 cycles.

``perf_write_tags_full`` runs random single-beat hot reads and writes over 256 cached pages
with AR and W kept busy and BREADY high on 5% of cycles, so every write tag stays busy and
the last W beat of each write waits for one. It prints the share of cycles with every write
tag busy, the read and write beat rates and the mean added latency of the reads. These
figures are reported, and the test checks every read against the model.

Cold reads and promotion
~~~~~~~~~~~~~~~~~~~~~~~~

Every read in these tests is compared with the model, and every test ends with the DRAM
image check.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - What is checked
     - Review findings
   * - ``cold_read_corpus`` (two seeds)
     - every line of two pages of each corpus, as INCR of 1, 4, 16 and 64 beats and WRAP of
       2 to 16, with R backpressure, memory reordering and interleaving; the count of cold
       reads (statistics counter 2)
     - B3
   * - ``cold_hot_same_id`` (two seeds)
     - a 16-beat cold read followed on one ID by hot, zero and cold reads, accepted back to
       back, answered in acceptance order; random same-ID mixes on one and two IDs
     - 
   * - ``cold_buffer_full``
     - a 16-beat cold read followed on its ID by hot reads of 64, 32 and 16 beats that fill
       the read buffer space open to new reads, and a hot read of another ID that waits on
       AR; the cold read still gets space for its decode, and every read is answered in
       order with OKAY
     - P17
   * - ``cold_stream_error`` (two seeds)
     - each corruption (offset before the block start, match past 1,024 output bytes,
       literal run past 1,024 output bytes, literal run past the input, output short of
       1,024 bytes, block ending with a match) read as one line, a WRAP of 8 and the whole
       page: SLVERR and zero data on every beat, one error record with cause ``STREAM``, the
       address of the first line and the ID, ``IRQ_STATUS.DECODE``, counter 19 up by one,
       the other blocks of the page still decode, and hot and cold traffic on other IDs
       keeps moving
     - S3
   * - ``cold_random`` (three seeds)
     - random reads of hot, zero and cold pages with writes to the hot and zero pages
     - 
   * - ``cold_random_promote`` (two seeds)
     - as ``cold_random``, with writes to cold pages as well
     - O1
   * - ``cold_promote_write``
     - a write to each corpus page with partial strobes (one line, a WRAP of 4, eight lines
       across two blocks): OKAY, the page reads back merged, counter 10 counts every
       promotion and one frame is taken per page
     - 
   * - ``cold_promote_reserve``
     - 16 frames and a reserve of 4: zero-page fills stop at the reserve, four promotions
       use it, and the next write gets SLVERR with cause ``ALLOC`` and
       ``IRQ_STATUS.ALLOC_FAIL`` while its page stays cold and readable
     - L1
   * - ``cold_promote_two_writes``
     - two writes to one cold page accepted one cycle apart on one and on two IDs: both
       OKAY, one frame taken, the extent freed once
     - O1, S2
   * - ``cold_promote_corrupt``
     - a write to a good block of each corrupted page: SLVERR, two records with cause
       ``STREAM`` (the migration's with the page address, the write's with its address and
       ID), counter 13 up by one, the frame returned, no extent read after the B, later
       reads of the broken block still SLVERR, later writes answered again
     - L2
   * - ``cold_promote_read``
     - reads of the written line before and after a write to a cold page and of other
       lines while the promotion copies, with the frame writes held back 300 cycles: the
       reads of other lines end before the write's B
     - 
   * - ``cold_promote_cap``
     - write-triggered promotions with reads beside them under a cap of zero, of one beat
       per 1,000 cycles and unlimited
     - O4, L3
   * - ``cold_promote_starve``
     - sixteen writes to cold pages, 400 cycles apart, under a steady stream of host cold
       reads of one and sixteen beats: every write OKAY within the specification's bound
       of 2,000 cycles plus 1,800 for every earlier write still without its B, the worst
       time printed with its bound
     - O4, P12
   * - ``cold_promote_many``
     - one-line writes to 16 cold pages back to back on eight IDs, twice, so more
       write-triggered promotions are waiting than the engine has slots: every write OKAY
     - 
   * - ``cold_reset`` (two seeds)
     - reset with cold reads in flight, a read and a write in the first cycle after reset
       (SLVERR, cause ``DISABLED``), then INIT and cold traffic
     - 

Review findings and targets
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - What is checked
     - Review findings
   * - ``epoch_idle``, ``epoch_wrap``
     - A count built with the epoch counter stopped, then 255, 256 and 257 idle epochs of 8
       cycles, and 65,536 in ``epoch_wrap``, the read placed half an epoch from a counter
       step. The
       stamps before and after, read from DRAM after FLUSH, must be the idle time give or
       take one epoch, and ``HOT`` must be the old count halved once per epoch passed
       (modulo 65,536) plus one.
     - 
   * - ``hot_count_once`` (two seeds)
     - With ``EPOCH_LEN`` 0, a lone write to a zero page gives ``HOT`` 1, and a fill write,
       a write and a read of one line give 3. Pages then take 12, 30, 40 and 80 requests
       mixing writes, same-line reads, WRAP reads and writes to a zero page, with the memory
       B delayed 40 cycles so that many requests park and replay. ``HOT`` must be the count
       of requests, saturated at 63.
     - 
   * - ``err_storm_ids`` (two seeds)
     - Out-of-range and narrow requests, requests to pages with invalid entries and memory
       errors on host reads and writes, from IDs 0 to 255 with good hot traffic between
       them. One at a time, ``ERR_LAST_*`` must name the failed request (cause, ID, AxADDR
       for a rejection and the first line of the range otherwise). In storms of 150 with
       tags reused, the first record must be the lone rejection that opened the storm, the
       last must be the cause, ID and address of one failed request or of an entry fill, and
       ``ERR_COUNT`` must lie between the number of failed requests and that number plus one
       fill record per invalid-entry access, without ``OVERFLOW``. Then 16 rounds of 24
       single-beat reads that fail in memory, with a write to an invalid entry sent 20 to 35
       cycles after them and one more write with another ID sent when its B arrives. The
       read errors are logged on consecutive cycles, so the failed write's record waits in
       the backlog of the error log while the next write takes its tag. The last record
       must name one of the failed requests, with the right ID. The rounds are there to reach
       the cover point ``bic_host_pipe.backlog_tag_reused``.
     - 
   * - ``parked_throughput``
     - Two writes park on a zero-page fill whose write B the DRAM model holds for 4,000
       cycles, while random 64-byte hot reads and writes run over 1,024 cached pages. The
       port throughput over 3,200 cycles of the park is printed and must reach 90%.
     - B5
   * - ``write_queue_latency``
     - Groups of two to eight hot writes to distinct lines, back to back. The worst and mean
       added latency from acceptance to B of single-beat writes must be at most 6 cycles.
       The added latency of 2- to 4-beat bursts and the delay from acceptance to the first
       memory W beat are printed only.
     - 
   * - ``refill_frames`` (two seeds)
     - Fills whose frame writes fail return their frames, FLUSH spills them to the frame
       stack, and 16 fills from 16 IDs then refill from it beside hot reads, four rounds,
       with the ownership check after every FLUSH.
     - O3
   * - ``refill_ar_held``
     - Demotions of pages built to fit every extent class, write-back promotions and aborted fills leave
       pointers on at least four DRAM stacks, which FLUSH spills. With the memory AR channel held for 400
       cycles, 16 zero-page fills from 16 IDs (their metadata cached beforehand) make every stocked pool
       refill while one refill read waits at the port. Every write is OKAY, every stocked pool is refilled,
       every line reads back, and the ownership walk passes after FLUSH.
     - O3
   * - ``refill_many_pools``
     - Demotion of four pages of every corpus, then policy promotion of the cold pages
       (threshold 3, five reads each), so frames and extents of several classes are freed
       and spilled by FLUSH. A second round of demotions with 24 zero-page fills beside it
       then refills the frame stack and several extent stacks at once. Ownership after every
       FLUSH, and a write to every page at the end.
     - O3
   * - ``parked_migration_throughput``
     - Random single-beat hot reads and writes run over 1,024 cached pages in two phases.
       First a host write parks on a policy promotion (started by one read at a promotion
       threshold of 0) whose decode shares the decompressor with 24 open host cold reads and
       whose frame writes the DRAM model answers 4,000 cycles late. Then reads and a write
       reach a page under demotion whose extent writes are answered 4,000 cycles late, the
       write at the commit drain. The longest wait of those requests and the hot rate are
       printed. Nothing in the specification bounds the wait except the watchdog, and it is
       set by the held memory writes plus the decode. Hot traffic must not pause for more
       than 1,000 cycles and must keep at least half of the port bandwidth, because intake
       may stop only after 24,577 later requests.
     - O4, B5
   * - ``mig_port_hold`` (five seeds)
     - Demotions of three pages of every corpus, then policy promotions and write-triggered
       promotions started together, then demotions with host writes among them, while the
       memory AW, W and AR ready signals are held low for 100 to 1,500 cycles at a time and
       are random between. Several migration slots therefore ask for the port while another
       slot's operation is held. Every read is checked against the model, the demoted tiers
       against liblz4, and ownership after every FLUSH.
     - L3

   * - ``rw_same_cycle``
     - 160 pairs of a write and a read of one line, the read handed to the port 0 to 3
       cycles after the write, on hot pages with partial strobes and on new zero pages. At
       least one pair in eight must be accepted in one cycle, and every read must return
       the write.
       On seed 1, 40 pairs were accepted in one cycle.
     - 
   * - ``parked_write_pair``
     - 48 writes of one to four beats to new zero pages, each followed within five cycles by
       two hot writes on other IDs, while the DRAM model answers frame writes 150 cycles
       late. Every line is read back and the frames are checked after FLUSH.
     - P9
   * - ``init_wb_pending``
     - six pages of one metadata set are written, cleaned by the walk, written again and
       evicted while every metadata write is answered 400 cycles late. With ENABLE clear and
       the host idle, INIT is written until it is taken, six rounds. It must not be taken
       while a memory transfer is outstanding in the cycle before its access phase, and the
       entries of the pages must be zero in DRAM once it completes.
     - P8
   * - ``demote_write_incompressible``
     - one random page demoted alone per round, with a write placed after its last frame
       beat, first every 100 cycles until a write no longer abandons the demotion (counter
       12), then by bisection to the last cycle that does, then on each cycle from three
       before to three after it. The write is OKAY, no demotion commits, and after FLUSH
       the page is hot with ``MIG`` 0.
     - P7
   * - ``reject_pair_same_cycle``
     - 160 pairs of a rejected write and a rejected read (one out of range, the other an
       unsupported size or a FIXED burst, addresses with their low bits set), the read handed
       to the port 0 to 3 cycles after the write. The first record is the write's and the last
       the read's when both are accepted in one cycle, and otherwise they follow acceptance
       order. ``ERR_COUNT`` is 2 after each pair and counter 21 counts every request. At least
       one pair in eight must be accepted in one cycle (40 of 160 on seeds 1 to 5).
     - 
   * - ``cmd_after_rejected``
     - With ENABLE clear and ``STATUS.IDLE`` read as set, a read or write is rejected and its
       response held, and FLUSH (INIT in the last of eight rounds) is then written: refused,
       ``IDLE`` clear, the rejection logged first and ``CMD_REFUSED`` last, ``CMD_DONE`` clear.
       Once the response is taken the same command is accepted.
     - 
   * - ``fill_race_exhaust``
     - Twelve rounds with one to four frames above a reserve of 4 and one, three or five
       more new zero pages written at once. The writes bypass the model because the
       specification leaves free which of them is refused. Exactly the frames above the reserve
       are granted, counter 14 counts every refused fill, ``FREE_COUNT`` ends at the reserve
       and ``ALLOC_FAIL`` is set. The granted writes are then given to the model, which checks
       every line of the pages and the DRAM image. Every round must have a refused write
       accepted before the B of a granted one.
     - 
   * - ``demote_read_phase``
     - As ``demote_write_phase``, with a read of the page in place of the write, twelve
       rounds. Every demotion commits and none is abandoned, a read accepted before the first
       extent write counts as a hot read, a second read after the commit as a cold read, and
       the page is cold after FLUSH. On seeds 1 to 5 the reads one cycle after the last
       extent B were still served from the frame and those three or more cycles after it from
       the extent.
     - 
   * - ``disable_mid_migration``
     - ENABLE is cleared 0 to 40 cycles after the first extent write of the demotions of
       eight text pages, held 800 cycles in memory, and again after the first frame write of a
       policy promotion (threshold 0). ``STATUS.IDLE`` is clear right after, and once it is
       set the migrations in flight have committed (six demotions, one promotion), none is
       abandoned, and no counter moves in the next 20,000 cycles with the watermarks still
       open.
     - 
   * - ``fatal_mid_fill``
     - Three rounds in which a zero-page fill has its frame writes held 3,000 cycles in
       memory when the eviction of a dirty entry gets a BRESP error. The write waiting on the
       fill and a read of its line accepted after it must both get SLVERR, the block must
       become idle, and INIT must leave the fatal state.
     - 
   * - ``policy_refused_write``
     - Six cold pages made by demotion, each read once at a promotion threshold of 0 with
       ``FRAME_RESERVE`` one below the free frames and the extent reads held 1,500 cycles.
       0 to 40 cycles after the read a zero-page fill and then a write to the page are
       written. Which of the fill and the policy promotion gets the last frame above the
       reserve is free, and what a write waiting on a refused policy promotion gets is not
       specified, so both writes bypass the model. The fill may be refused only if a
       promotion commits, no migration aborts, and the data of the writes answered OKAY is
       read back. On seeds 1 to 5 the promotion took the frame in every round, even with the
       fill accepted two cycles after the read, so the fill was refused and the write
       waiting on the promotion never met a refusal.
     - 
   * - ``reset_mid_demotion``
     - Three rounds in which reset is asserted for 2 to 6 cycles up to 60 cycles after the
       first extent write of the demotions of six text pages, held 600 cycles in memory,
       with 40 random host requests to the pages outstanding. The environment checks every
       output during reset. A read after reset gets SLVERR with a ``DISABLED`` record, and
       after INIT the pages read as zeros, are written again, demote again and pass the DRAM
       image check and the ownership walk.
     - 
   * - ``read_behind_failed_write``
     - Three rounds of four cases in which a read of one line is accepted two cycles after a
       write of that line whose migration then fails: a fill refused at ``FRAME_RESERVE``, a
       fill whose frame writes fail, a promotion stopped by a broken block elsewhere in the
       page, and a promotion whose extent read fails on beats after block 0, which the read
       covers. Every read must be accepted before the write's B and answered OKAY with the
       data from before the write, ``ERR_COUNT`` must be 2 (the migration's and the write's
       records), and the page reads back unchanged.
     - 
   * - ``disable_pending_write``
     - Four rounds in which a write to a zero page and a write to a cold page are accepted,
       and ENABLE is cleared while their metadata reads are held 300 cycles in memory. Both
       writes must be answered OKAY more than 100 cycles after the clear, with no error
       record, the block must become idle, and the pages read back with the written data.
     - 
   * - ``promotion_meets_offer``
     - Nine cold pages at a promotion threshold of 0 with their extent reads held 600
       cycles. On odd pages one read starts a policy promotion and a write follows, and on
       even pages the write comes first. Six reads of the page follow 40 cycles apart, all
       accepted before the write's B. Counter 10 must rise by exactly one for each page, no
       migration may abort or log an error, and every page is hot after FLUSH.
     - 
   * - ``meta_fill_shared``
     - Four rounds of seven reads and writes of one zero page, one of them to its neighbour
       in the metadata line, accepted while the read of that line is held 200 cycles and then
       fails. Every request gets SLVERR, the first and last records have cause
       ``META_FILL``, ``ERR_COUNT`` lies between 8 and 14 (12 on seed 1), and the pages work
       once the line reads again.
     - 
   * - ``reset_mid_command``
     - Reset asserted for 2 to 6 cycles up to 3,000 cycles into INIT of a 1 MB metadata
       region, and up to 300 cycles into a FLUSH whose metadata writes are held 400 cycles,
       two rounds each. A second INIT written during either command, and a second FLUSH
       written during FLUSH, must be refused with ``CMD_REFUSED``, and a write of
       ``HOST_PAGES`` during FLUSH must be ignored. After reset
       ``STATUS`` reads 0x1 and ``CTRL``, ``IRQ_STATUS``, ``ERR_COUNT``, ``HOST_PAGES`` and
       ``FREE_COUNT(0)`` read zero, and a write is rejected with ``DISABLED``. A new INIT
       then clears the pages, and random traffic passes the DRAM image check.
     - 
   * - ``flush_in_fatal``
     - A write-back error enters the fatal state, and with ENABLE clear and the block idle
       FLUSH is written. It must show ``FLUSH_BUSY`` with ``FATAL``, end with ``IDLE``,
       ``INITIALIZED`` and ``FATAL`` still set, raise ``CMD_DONE`` alone and log nothing.
       Requests then still get SLVERR with cause ``FATAL_STATE``, also once ENABLE has
       been set again, and INIT leaves the fatal state.
     - L5
   * - ``reserve_raised_pending``
     - Six rounds of three writes to new zero pages whose metadata reads are held 300
       cycles. ``FRAME_RESERVE`` is raised to the free count after they are accepted, and
       every write must get SLVERR with cause ``ALLOC``. In the other rounds it is lowered
       from the free count to zero after acceptance, and every write must be answered OKAY.
     - 
   * - ``same_id_write_order``
     - Six rounds of six writes on one ID, accepted back to back while metadata reads are
       held 300 cycles: writes to a broken cold page and to zero pages with no frame above
       the reserve, which end in SLVERR, alternate with hot writes. A B carries no address,
       so the alternating responses show the order. Every B must match the model's response
       for the oldest open write of the ID, come after the B of the write before it, and the
       first hot write must wait more than 200 cycles in every round.
     - 
   * - ``policy_reserve_race``
     - 48 cold pages at a promotion threshold of 0. One read of a page starts its policy
       promotion, ``FRAME_RESERVE`` is raised to the free count 0 to 47 cycles after the
       read is accepted, and a write to the page follows at once. Whether the promotion is
       not started, takes its frame or is refused depends on the delay and is not visible,
       so every case must end the same way: the write OKAY, counter 10 up by exactly one, no
       migration aborted and no error record. The write latencies are printed by delay.
     - 
   * - ``policy_abort_write``
     - Six broken cold pages at a promotion threshold of 0 with their extent reads held 400
       cycles. A read of a good block starts a policy promotion that fails validation, and a
       write of that block follows, once the extent has been read twice (the read's fetch
       and the promotion's), with a read of the written line behind it. The write must get
       SLVERR and the read OKAY with the decoded data, accepted before the write's B. At
       least one migration must abort and ``ERR_COUNT`` must be at least 2.
     - L2
   * - ``demote_filled_zero`` (three seeds)
     - Four rounds in which a zero page is written on lines 0 and 1 while the scanner runs,
       and the DRAM model holds 3,000 to 6,000 cycles the B of that write, replayed into the
       filled frame. The scanner must read the page's metadata line with the page hot before that
       B, and the demotion's first frame read must come after it with no such read between.
       One fill and one demotion commit, a read of line 1 sent after the scan returns the
       write, and the page is cold after FLUSH.
     - 
   * - ``policy_promote_write`` (three seeds)
     - One text page per round is read in block 1 at a promotion threshold of 0 and written
       in block 3 at an offset from the read. The offset is stepped by 8 cycles from -4 until
       the policy admission claims the page first, bisected, and then tried on each cycle
       from two below to two above the change. The first of blocks 0 and 3 fetched from the
       extent shows which request claimed the promotion. Every round has one promotion, one
       frame fewer free and the write OKAY, and a write behind a policy promotion is counted
       as a hot write. Rounds claimed by the write and by the policy admission with write
       acceptances within one cycle of each other must both occur.
     - 
   * - ``full_tags``
     - In three passes the host holds RREADY and BREADY low while 80 reads and up to 80
       writes of 1, 4 or 16 and 1, 2 or 64 beats are offered to eight hot pages. With
       single beats at least 64 reads and 64 writes must be accepted. Random traffic with
       RREADY and BREADY high on 5% of cycles follows.
     - 
   * - ``mem_outstanding`` (three seeds)
     - The DRAM model answers nothing for 1,500 cycles while 80 single-beat reads and 80
       writes to distinct lines of cached hot pages are offered, reads alone, writes alone
       and both. The most reads and writes outstanding on the memory port, and the most of
       both in one cycle, must each reach 64.
     - 

``parked_throughput``, ``parked_migration_throughput``, ``write_queue_latency`` and
``mem_outstanding`` print ``MEASURE`` lines. A figure below its target fails the test.

Registers, errors and statistics
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Expected values in these tests come from the reset values and rules of the specification,
from the model's flat memory and free count, and from the block lengths that liblz4 gave the
preloaded cold pages. The extent lengths of a page demoted by the block are used only after
the image check has decoded the extent with liblz4 to the page's data.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - What is checked
     - Review findings
   * - ``regs_map``
     - All 1,024 word addresses read out of reset: the 111 mapped ones give their reset
       value without PSLVERR, the others PSLVERR and zero. Ones written to every unmapped
       address and every read-only register change nothing and raise no interrupt.
       ``FREE_COUNT`` equals ``POOL_COUNT`` after INIT with ``STACK_DEPTH`` zero, and equals
       ``STACK_DEPTH + CACHED + POOL_COUNT - BUMP`` and the model's count after fills.
     - 
   * - ``regs_unaligned``
     - With the block initialized, disabled and idle, and with an error logged, reads and
       writes of ones at byte offsets 1 to 3 of 27 words (registers of every kind,
       ``CMD``, ``CTRL``, ``ERR_CLEAR``, ``IRQ_STATUS`` and ``STAT_LO`` included, and unmapped
       words). PSLVERR as the model's register map gives it, zero read data with PSLVERR,
       and every word and ``STATUS`` unchanged afterwards.
     - 
   * - ``err_clear_stream``
     - Sixteen streams of 200 out-of-range reads, one a cycle on IDs 0 to 199, with
       ``ERR_CLEAR`` one cycle later in each stream. The last record is request 199, and
       ``ERR_COUNT`` equals the requests from the first record to the last, so an error
       arriving with the clear is never half kept.
     - 
   * - ``layout_lock``
     - While INIT clears 256 KB of metadata, writes to every layout register are ignored,
       ``THRESH`` and ``EPOCH_LEN`` are taken, and setting ``CTRL.ENABLE`` is refused with
       ``CMD_REFUSED`` and ID bit 2. INIT then succeeds with the held layout. Layout writes
       are ignored while ENABLE is set and taken while it is clear. A FLUSH written during
       INIT is refused.
     - L4
   * - ``init_mem_error``
     - INIT with an extent pool past the end of DRAM (``INIT_CFG`` mask bit 5), with two
       failed checks at once (mask 0x9), and with a BRESP error on the metadata clear
       (``INIT_MEM_ERR``, mask bit 15): ``INITIALIZED`` stays clear, one record,
       ``CMD_DONE`` and ``ERROR`` raised, ENABLE refused, requests rejected with
       ``DISABLED``. A good INIT clears both error bits.
     - 
   * - ``irq_decode``
     - A read of a broken block raises ``DECODE`` and ``ERROR``, and ``DECODE`` drives
       ``o_irq`` for every enable value and clears on a write of 1.
     - S3
   * - ``mig_mem_error``
     - A zero-page fill whose frame write fails and a write-triggered promotion whose extent
       read fails: the write gets SLVERR, two ``MIG_MEM`` records (the migration's with the
       page address and a slot below 8, the write's with its own address and ID),
       ``ERROR`` only, counter 13 up by one, the frame returned, the page unchanged, and a
       later write succeeds.
     - L2
   * - ``cold_fetch_error``
     - A host cold read whose extent fetch fails on a beat inside block 1: SLVERR, one
       ``HOST_MEM`` record with the request's ID and first line, ``ERROR`` only, counter 19
       unchanged. Reads of blocks 0 and 2 still succeed, and a whole-page read returns
       SLVERR on every beat of block 1.
     - 
   * - ``fatal_wb_record``
     - The ``FATAL_WB`` record of a failed write-back carries ID 0 and the DRAM address of
       the metadata line, then requests in the fatal state and INIT.
     - L5
   * - ``fatal_stops_migration``, ``fatal_spill_stops_migration``
     - A write-back error (or a spill error at FLUSH) with ``FATAL`` masked leaves ``o_irq`` low until it is enabled.
       With every page eligible for demotion and a promotion threshold of 1, no fill,
       promotion or demotion is committed in 30,000 cycles and the free count stays, while
       every request gets SLVERR with ``FATAL_STATE``. An INIT that fails its layout check
       clears ``STATUS.FATAL``, after which requests are rejected with ``DISABLED``.
       Demotions run again after a good INIT.
     - L5
   * - ``demote_gates``
     - With ENABLE clear and every page eligible, no demotion or promotion starts in 30,000
       cycles. After ENABLE is set with ``CAP.BEATS`` 1 and ``CAP_INTERVAL`` 0, all eight
       text pages are demoted and counter 20 stays within one beat per cycle plus 128.
     - L3
   * - ``wm_high_stop``
     - With free frames one below ``FRAME_LOW_WM`` and ``FRAME_HIGH_WM`` three above it,
       demotions stop with at least ``FRAME_HIGH_WM`` and at most eight more frames free,
       none start in 20,000 cycles between the watermarks, and fills that take the count
       below ``FRAME_LOW_WM`` start them again.
     - 
   * - ``stats_codec_read`` (two seeds)
     - Cold reads of one line in each block, across two blocks, a WRAP and the whole page,
       on every corpus page: counter 17 grows by the beats that hold each block covered and
       counter 18 by 16 per block. A write to a cold page adds the beats of all four blocks
       and 64 lines, and counts once in counter 5. Counters 15 and 16 stay zero.
     - 
   * - ``stats_codec_demote``
     - Nine pages of every corpus and a page of two raw and two zero blocks, demoted once:
       counter 15 grows by 64 per page compressed, counter 16 by the 64-byte lines of every
       extent written, and counter 11 by the pages that left the hot tier. A promotion of one
       of them adds the beats of its four blocks and 64 lines.
     - 
   * - ``stat_clear_increment``
     - Zero-page reads stream one per cycle while ``STAT_LO(0)`` is written at random
       times, twelve trials of 240 reads. Watched through the same counter register as
       ``stat_hi_carry``, the counter must be zero in the cycle after every clear, including
       the clears that land in a cycle in which it counts (at least ten required, about 350
       of 440 on seeds 1 to 5). With the block idle a clear reads back as zero and two reads
       then count two.
     - 
   * - ``stat_hi_carry`` (two seeds)
     - Counter 0 is preset by the testbench to 1 to 24 counts short of a carry out of its
       low word (and, in one trial of eight, of its 48-bit wrap), through its register in the
       register block, the only internal name the testbench uses. 40 zero-page reads then
       stream while ``STAT_LO`` and ``STAT_HI`` are read in ten pairs, 240 trials. Every pair
       must lie between the preset and the preset plus the reads accepted, never below the
       pair before, and the counter must end at the preset plus 40. The test fails unless
       the carry fell in the setup phase and in the access phase of a ``STAT_LO`` read in
       some trials (41 to 63 and 37 to 53 of 240 on seeds 1 to 5).
     - 

Each register field, interrupt and error cause and statistics counter of the specification
is checked by the tests below.

.. list-table::
   :header-rows: 1

   * - Register or case
     - Tests
   * - reset values, unmapped addresses, read-only writes
     - ``regs_map``, ``regs_access``
   * - field widths and byte strobes
     - ``regs_access``
   * - ``CTRL.ENABLE``
     - ``enable_edge``, ``cmd_while_busy``, ``reject_order``, ``regs_access``,
       ``init_bad_layout``, ``layout_lock``, ``demote_gates``
   * - ``CMD.INIT``, ``CMD.FLUSH``
     - ``regs_access``, ``cmd_while_busy``, ``cmd_refused_inflight``, ``irq_causes``,
       ``reset_mid_command``, ``flush_in_fatal``
   * - ``STATUS.IDLE``
     - ``cmd_while_busy``, ``cmd_refused_inflight``
   * - ``STATUS.INITIALIZED``, ``INIT_BUSY``, ``INIT_CFG_ERR``
     - ``init_bad_layout``, ``init_mem_error``, ``layout_lock``
   * - ``STATUS.INIT_MEM_ERR``
     - ``init_mem_error``
   * - ``STATUS.FLUSH_BUSY``
     - the FLUSH at the end of every test
   * - ``STATUS.FATAL``
     - ``fatal_wb``, ``fatal_spill``, ``fatal_refill``, ``fatal_wb_record``,
       ``fatal_stops_migration``, ``fatal_spill_stops_migration``, ``flush_in_fatal``
   * - layout registers held while enabled or busy
     - ``regs_access``, ``layout_lock``, ``reset_mid_command``
   * - ``HOST_PAGES``, ``DRAM_PAGES`` and their limits
     - ``init_bad_layout``, ``init_mem_error``, ``err_burst``, ``demote_one_mb``
   * - ``META_BASE``, ``POOL_BASE``, ``POOL_COUNT``, ``STACK_BASE``
     - ``init_bad_layout``, ``init_mem_error``, ``mem_split``, the image check
   * - ``FRAME_RESERVE``
     - ``frame_exhaust``, ``irq_causes``, ``cold_promote_reserve``, ``policy_promote``,
       ``reserve_raised_pending``
   * - ``FRAME_LOW_WM``
     - ``demote_limits``, ``policy_promote``, ``wm_high_stop``
   * - ``FRAME_HIGH_WM``
     - ``wm_high_stop``
   * - ``EXT_LOW_WM``
     - ``demote_ext_full``, ``demote_limits``
   * - ``EPOCH_LEN``
     - ``epoch_stamp``, ``epoch_idle``, ``epoch_wrap``, ``hot_count_once``
   * - ``THRESH``
     - ``policy_promote``, ``demote_limits``, ``mig_race``
   * - ``CAP``, ``CAP_INTERVAL``
     - ``cap_zero``, ``cap_unlimited``, ``demote_cap``, ``cold_promote_cap``, ``demote_gates``
   * - ``FREE_COUNT``, ``STACK_DEPTH``, ``BUMP``, ``CACHED``
     - ``regs_map``, ``zero_two_writes``, ``frame_exhaust``, the ownership walk
   * - ``STAT_LO`` clear, ``STAT_HI``
     - ``err_log``, ``stats_basic``, ``stats_codec_read``
   * - ``ERR_COUNT``, ``OVERFLOW``, ``ERR_CLEAR``
     - ``err_log``, ``err_storm_ids``, ``err_clear_stream``
   * - first and last record
     - ``err_log``, ``err_storm_ids``, ``meta_invalid``, ``meta_fill_error``
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - ``irq_causes`` (``ALLOC_FAIL``, ``ERROR``, ``CMD_DONE``, ``FATAL``), ``irq_decode``
   * - ``BURST``, ``RANGE``
     - ``err_burst``, ``reject_order``, ``narrow_long``, ``err_log``, ``err_storm_ids``
   * - ``DISABLED``
     - ``cmd_while_busy``, ``reject_order``, ``reset_first_cycle``, ``init_bad_layout``
   * - ``META``, ``META_FILL``
     - ``meta_invalid``, ``meta_fill_error``, ``err_storm_ids``, ``meta_fill_shared``
   * - ``HOST_MEM``
     - ``mem_error``, ``err_storm_ids``, ``cold_fetch_error``
   * - ``STREAM``
     - ``cold_stream_error``, ``cold_promote_corrupt``, ``irq_decode``
   * - ``ALLOC``
     - ``frame_exhaust``, ``irq_causes``, ``cold_promote_reserve``
   * - ``CMD_REFUSED``
     - ``cmd_while_busy``, ``cmd_refused_inflight``, ``regs_access``, ``init_bad_layout``,
       ``layout_lock``
   * - ``INIT_CFG``
     - ``init_bad_layout``, ``init_mem_error``
   * - ``MIG_MEM``
     - ``mig_mem_error``
   * - ``FATAL_WB``, ``FATAL_SPILL``, ``FATAL_REFILL``
     - ``fatal_wb``, ``irq_causes``, ``fatal_wb_record``, ``fatal_stops_migration``,
       ``fatal_spill``, ``fatal_spill_stops_migration``, ``fatal_refill``
   * - ``FATAL_STATE``
     - ``fatal_spill``, ``fatal_refill``, ``fatal_wb_record``, ``fatal_stops_migration``,
       ``fatal_spill_stops_migration``
   * - counters 0, 1, 3, 4, 6 to 9, 14
     - ``stats_basic``, ``frame_exhaust``, ``stress_mixed`` (counter 14)
   * - counters 2, 5, 10
     - ``cold_read_corpus``, ``cold_promote_write``, ``stats_codec_read``
   * - counters 11, 12
     - ``stats_codec_demote``, ``mig_race``, ``demote_write_mid``
   * - counter 13
     - ``stats_basic``, ``cold_promote_corrupt``, ``mig_mem_error``
   * - counters 15 to 18
     - ``stats_codec_read``, ``stats_codec_demote``
   * - counter 19
     - ``cold_stream_error``, ``cold_fetch_error``
   * - counter 20
     - ``demote_cap``, ``demote_gates``
   * - counter 21
     - ``err_burst``, ``err_log``, ``fatal_spill``, ``fatal_refill``

The high bits of a statistics counter, their latch in ``STAT_HI`` and the 48-bit wrap are
reached only by the preset of ``stat_hi_carry``. The cycle in which an
error is logged cannot be seen at the ports, so ``err_clear_stream`` checks that a clear
keeps every error whole but cannot tell a kept error of the clear's own cycle from one
logged the cycle before.

Demotion and policy
~~~~~~~~~~~~~~~~~~~

Pages are written through the host port with the corpus images, and ``EPOCH_LEN`` is 0 so
every count stays where the writes left it. Demotion is started by setting both frame
watermarks to their maximum and the demotion threshold to 63, and the test waits for the
first demotion and then until the demotion counter (statistics counter 11) has not moved
for 6,000 cycles. Except in the first pass of ``demote_corpus``, every entry is flushed to
DRAM before the watermarks are set. Because the timing of migrations is free, the model
takes the tier of every page from the DRAM image after each FLUSH, and its frame count
follows. The expected tier is worked out from the model's image of the page as it is at
that point, packed with liblz4. An all-zero page must become a zero page, a page whose
four blocks liblz4 stores raw must stay hot with ``MIG`` 1, and a page that liblz4 fits
in 2 KB must be cold. Every cold page found after FLUSH is decoded from its extent with
liblz4 and compared with the model.

A write-back round then writes one line of every page. Before it, the free frames are read
from ``FREE_COUNT(0)`` and the pages are taken in order: a zero page needs a free count
above ``FRAME_RESERVE`` and a cold page one free frame. When that count predicts a
refusal, the writes are issued one at a time, so the model's acceptance-order prediction
is exact. Each refused write must get SLVERR, set ``IRQ_STATUS.ALLOC_FAIL``, leave the last
error record with cause ``ALLOC``, its ID and its first line, and leave its page in its
tier and its data unchanged. The number of refusals must equal the prediction, and
counter 14 must rise by at least as many. Every other page must end hot with ``MIG`` 0.
Every test reads every line back against the model and ends with the ownership check.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - What is checked
     - Review findings
   * - ``demote_corpus``
     - three pages of every corpus, demoted with their entries still dirty in the cache,
       then written back to hot, then demoted and written back again, with the tiers
       checked after both passes
     - 
   * - ``demote_write_mid``
     - writes and reads at random delays of up to 120 cycles to 24 pages while they are
       demoted, with busy memory and host timing, then a write to every page once a
       demotion has started its frame read with the host idle, its own page first.
       Counter 12 must have moved.
     - O1, O3, S1
   * - ``demote_evict_pressure``
     - 16 pages 512 apart, so they share a metadata set, demoted while reads and writes to
       them evict entries
     - L3
   * - ``demote_ext_full``
     - one 3 KB extent and two of every other class: no demotion with ``EXT_LOW_WM`` 1, and
       with 0 the demotions that fit, the rest staying hot without a hang
     - L1
   * - ``demote_incompressible``
     - random pages are not demoted and are marked ``MIG`` 1, and a write clears the mark
     - 
   * - ``demote_zero_pages``
     - all-zero pages become zero pages and return their frames (``FREE_COUNT`` up by one
       per page demoted)
     - 
   * - ``demote_small_hot``
     - a hot tier of 16 frames with a reserve of 2, with zero-page fills that need the
       frames demotion frees, then a write-back round in which four promotions find no
       frame and are refused
     - L1
   * - ``demote_one_mb``
     - host space and DRAM of 256 pages each
     - 
   * - ``demote_limits``
     - no demotion with ``FRAME_LOW_WM`` 0, with ``EXT_LOW_WM`` at its maximum, or with a
       threshold of 0 while every count is 1; every page eligible with all at the maximum
     - 
   * - ``demote_cap``
     - no demotion with the cap at zero, demotions under 4 beats per 64 cycles, then an
       unlimited cap
     - L3
   * - ``policy_promote``
     - with a promotion threshold of 4, cold pages read 8 times stay cold while free frames
       are at ``FRAME_RESERVE`` or at ``FRAME_LOW_WM``, and pages read 6 times are promoted
       once free frames are above both
     - L1
   * - ``demote_faults``
     - demotions of text pages and of pages that need the 3 KB class, first with every frame
       read failing, then with every extent write failing (counter 13 up by at least 24 each
       time, every page still hot and readable), then with one extent of each smaller class
       and host writes landing mid-demotion
     - L2
   * - ``cold_faults``
     - reads of text pages with an extent read error (SLVERR, cause ``HOST_MEM``), writes
       whose promotion fails on an extent read or a frame write (SLVERR, counter 13 up by
       one, the frame returned), and six blocks rewritten in DRAM to break the block format
       (a block ending with a match, an offset cut short or of zero after a long literal
       run, a match length extension that never ends or runs past the input, an offset cut
       short after a short literal run), each answered like ``cold_stream_error``
     - L2
   * - ``policy_promote_limits``
     - preloaded cold pages under a promotion threshold of 0 (one read promotes) and of 63
       (62 reads do not, the 63rd does, 70 do), pages never read stay cold; the model's
       image check after every FLUSH
     - 
   * - ``policy_hint_burst``
     - ten text pages (500 to 518, every other page) preloaded cold, ``THRESH.PROMOTE`` 4,
       ``EPOCH_LEN`` 0, the reserve and both frame watermarks 0 and ``EXT_LOW_WM`` at its
       maximum. Four rounds of single-beat reads over the ten pages are queued at once, so
       AR takes one per cycle. Counter 10 must reach 10 within 30,000 cycles of the first
       read, every page must be hot after FLUSH, and every line then reads back as the model
       has it
     - P21
   * - ``policy_hint_burst_epoch``
     - ``policy_hint_burst`` with ``EPOCH_LEN`` 100,000, the reads all within the first
       epoch
     - P21
   * - ``policy_cross_many``
     - 24 text pages (600 to 646, every other page) preloaded cold as in
       ``policy_hint_burst``, ``THRESH.PROMOTE`` 2 and ``FRAME_LOW_WM`` 64. Every page is
       read twice, one read at a time with 50 idle cycles after each response. Counters 10
       and 20 must not move and ``FREE_COUNT(0)`` must stay 64. After ``FRAME_LOW_WM`` is
       written to 0, counter 10 must reach 24 within 30,000 cycles, with the same checks
       after FLUSH
     - P21, P27
   * - ``demote_write_phase``
     - one page demoted at a time (the only count at the threshold of 1), with a write
       placed by the memory port: at the first frame read and 24 cycles into it, at the
       last frame beat and 60 cycles later, at the first extent write and 12 cycles later,
       and accepted 12, 5 and 2 cycles before, at, and 2 and 6 cycles after the last extent
       B, which the DRAM model holds 300 cycles. A write accepted before that B must
       abandon the demotion (counter 12 up by one, counter 11 unchanged). A later one may
       find the page cold and promote it (counters 11 and 10 up by one). The write is OKAY,
       the page ends hot with ``MIG`` 0, and every block written decodes to the frame read.
     - O1, O3
   * - ``demote_watermarks`` (two seeds)
     - both frame watermarks four frames above the free count: 4 to 12 demotions, the free
       count up by exactly the demotions; pages with counts of 1, 2 and 3 under a threshold
       of 2: the first two groups cold, the third hot
     - 
   * - ``demote_repin`` (two seeds)
     - 1,500 single-beat writes at random gaps, of zeros to 20 all-zero pages and of data
       to 4 sparse pages, while the scanner demotes them, so the all-zero pages flip between
       zero pages and frames and are offered again from DRAM lines that the cleaning walk
       has not written back. Every write is OKAY. Once the writes stop, the demotions must
       number at least twice the pages and every all-zero page must end as a zero page.
       The pages are then written back to hot.
     - P6
   * - ``demote_enc_rate``
     - 18 sparse, text and pointer pages demoted back to back: the gap between the frame
       reads of blocks 2 and 3 of each page is the time of one block, and 1,024 bytes over
       its mean must reach 8 bytes per cycle (7.95 allowing for rounding, as in the
       compressor's own testbench); the rate from page to page is printed
     - B2
   * - ``mig_rotation`` (two seeds)
     - demotions of 80 hot pages, 16 pages apart, beside the policy promotions of 12 cold
       pages past the promotion threshold, which start whenever the demotion window is
       closed for a while. AR is held low for 250 to 500 cycles at a time and then ready
       for 4 to 10 cycles, toggled every other cycle (AW on the other cycles), or ready
       at random 35% of the time (AW 60%). While the window is closed only the first
       pattern is used, so promotion fetches and compressor reads queue up together. The
       memory-side monitor tells the scanner (metadata lines in cursor order), the
       compressor (1 KB blocks of frames) and the
       promotion fetch (block starts of the watched extents, a fetch split at 4 KB counted
       once) apart. For blocks 2 and 3 of a page, the cycle by which the burst must be ready
       is bounded from the bursts before it in its stream: the previous burst issued and its
       data in, and the block two before done (for a promotion fetch the block before, since
       the decoder has one input slot for promotion jobs), allowing 192 cycles a block. A read issued two
       places after a read issued at or after that cycle was granted while the burst waited,
       because the port holds at most two granted reads, and at most one such read of each
       other migration source may come before the burst. Not checked: blocks 0 and 1, whose
       readiness depends on when the migration engine hands over the page, the scanner as
       the waiting source, and the write side, whose only migration source is the copy
       writes. The bursts checked and those that met reads of another source are printed,
       and each meeting is sampled in ``rotation_cg``. With AR ready for one or two cycles
       after each stretch, none of 134 to 152 bursts on seeds 1 to 5 met a read of another
       source. With the present patterns, seeds 1 and 2 each give three such bursts, out of
       152 and 154 checked. In the coverage build of seed 1 all three are compressor bursts
       passed by a promotion fetch, and the other pairs of ``rotation_cg.pair`` stay open.
       Planted fault M27 in the rotation pointer survived this test (seed 1) with the old
       patterns and is killed by the memory arbiter's unit testbench.
     - 

Demotion cases
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Test
   * - every corpus class demoted and written back to hot
     - ``demote_corpus``, ``demote_limits``, ``demote_one_mb``, ``refill_many_pools``
   * - a write in the frame read, compression, extent write and commit drain
     - ``demote_write_phase`` (placed), ``demote_write_mid`` (random delays, then placed at a
       frame read), ``demote_write_incompressible`` (each cycle around the end of a
       demotion that marks the page incompressible)
   * - eviction pressure on entries under migration
     - ``demote_evict_pressure``
   * - compressed tier full with demotions pending
     - ``demote_ext_full``
   * - a page over 3 KB stays hot and incompressible until written
     - ``demote_incompressible``, and the random pages of every corpus test
   * - all-zero pages become zero pages
     - ``demote_zero_pages``, and the zero pages of every corpus test
   * - hot tier of 16 frames, with refused promotions
     - ``demote_small_hot``, ``cold_promote_reserve``
   * - host space and DRAM of 1 MB
     - ``demote_one_mb``
   * - watermarks and thresholds at their extremes and at a boundary
     - ``demote_limits``, ``demote_watermarks``, ``policy_promote``,
       ``policy_promote_limits``
   * - cap at zero, small and unlimited
     - ``demote_cap``, ``demote_cap_rate``, ``cold_promote_cap``
   * - more write-triggered promotions than migration slots
     - ``cold_promote_many``
   * - compressor input rate over back-to-back blocks (B2)
     - ``demote_enc_rate``, and the compressor's own testbench
   * - ownership after quiesce and FLUSH, liblz4 decode of every cold extent
     - every test above

liblz4 decodes the extent of every page that is cold at a FLUSH. In ``demote_write_phase``
the testbench also keeps the frame beats returned to the compressor and the extent writes
that follow, and after each round decodes the written bytes with liblz4 against those
beats, taking each block as the shortest stream that decodes to its 1 KB, or else a raw
copy. That covers demotions abandoned after their extent write as well. In the other
tests a block written for a demotion that is later abandoned, or for a page promoted again
before the next FLUSH, is checked only through the data read back after its promotion.

Stress
~~~~~~

``stress_mixed`` runs every kind of traffic and migration at once. The hot tier has 48
frames and ``FRAME_RESERVE`` is 6. The test uses 41 pages (30 corpus pages written hot and
11 zero pages), so with every page hot exactly one frame is left above the reserve. Cold
pages come from demotion only, because a preloaded extent lies above the bump index and
fails the ownership walk once it is freed. Every zero-page fill and every promotion must then be granted,
and the model's responses are exact whatever the timing of the migrations.
``EPOCH_LEN`` is 2,000 cycles, the promotion threshold is 2, and the demotion threshold
alternates between 63 and 8 from phase to phase. The low watermark is drawn from 10 to 16
and the high one 2 to 8 above it, so demotions and policy promotions overlap. The cap is
unlimited or 8 to 64 beats per 1 to 16 cycles, drawn per seed.

Each of four phases issues 1,200 requests with up to 48 outstanding: 20% reads of pages
that were cold at the last FLUSH, and otherwise reads and writes (35% writes) of which
70% go to ten pages drawn for the phase. Writes cover at most four lines of block 0, so
pages keep fitting 3 KB. Every 150 requests the DRAM model's latency (26 cycles, or up to
40 more), added delays, READY rates, R gaps, reordering and interleaving are drawn again,
with the host's VALID gaps and RREADY and BREADY rates. Halfway through each phase a
FLUSH is written while traffic is in flight and must be refused, logged with cause
``CMD_REFUSED`` and ID 2, and leave ``CMD_DONE`` clear. Each phase ends quiesced, flushed
and checked, and the test ends by reading every line of the 41 pages. Every read is
compared with the model, and the 20,000-cycle watchdog stops the test on a hang. At the
end, cold reads, promotions and demotions must each have happened, with no migration error
and ``IRQ_STATUS.ALLOC_FAIL`` clear. Statistics counter 14 must have moved by exactly the
refusals that the model counts for host writes. With every page fitting a frame above the
reserve and 48 extents in every class for 41 pages, no rule of the specification lets the
allocator refuse a policy migration here.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - What is checked
     - Review findings
   * - ``stress_mixed`` (seeds 1 to 8)
     - hot and cold reads, writes, zero-page fills, write-triggered and policy promotions
       and demotions at once with one frame above the reserve, random memory and host
       timing, a refused FLUSH in mid-traffic and a checked FLUSH after every phase
     - O1, O3, O4, L1

Cold-read targets
~~~~~~~~~~~~~~~~~

The first data of a 64-byte cold read is counted from the AR handshake to the first R beat,
after an earlier read of the page has filled its metadata entry. Each corpus is measured at
lines 0, 15, 16, 31, 47 and 63, and the worst figure is printed against the target of 160
cycles. The 4-byte match block and the reads with the cap dropped to zero are held to the
same target.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - What is measured
     - Review findings
   * - ``cold_latency``
     - first data per corpus, and of a hand-made block of 113 sequences of 4 literals and a
       5-byte match at its first and last line in each block position; the decode and
       return rate of whole-block reads per corpus, from the last memory beat of the
       block's fetch to the first R beat, printed and not judged
     - O5, B1, B3, S6
   * - ``cold_latency_promote``
     - first data per corpus while a policy promotion of a text page decodes (the page is
       read three times with a promotion threshold of three, and the read is issued once
       the promotion's fetch has returned); on lines 15, 31 and 63 the cap drops to zero
       after the promotion has started
     - O4, B1
   * - ``cold_latency_urgent``
     - first data per corpus within 160 cycles while the promotion of a text page that a
       host write started decodes (the read is issued 20 cycles after the promotion's first
       fetch beat and goes ahead of the promotion's blocks), and the write OKAY
     - O4, B1, P12
   * - ``cold_latency_match4``
     - first data of a block of 4-byte matches without literals, at its first and last
       line in each block position
     - B1

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Unit
     - What is checked
   * - metadata cache
     - hits and misses, miss merge, eviction with a refill during the write-back, pin
       limits, commit then FLUSH, INIT, epoch decay, the incompressible mark cleared by a
       write and set by a commit, the cleaning walk with and without traffic, fill and
       write-back errors, entry validation, random streams with and without the walk, and
       set reservations: the reservation ended in the fatal state (``reserve_fatal``),
       random streams with write-backs of up to 250 and 3,000 cycles
       (``reserve_slow_wb_71``, ``reserve_slow_wb_72``), the reserved page found within
       2,048 cycles of an unpin while newer misses of other sets take every miss register
       or write-back slot as it frees (``reserve_spare_mshr``, ``reserve_spare_wb``), and
       the reserved page found behind 125 older requests replayed oldest first, its wait
       only printed (``reserve_older_waiters``)
   * - hazard table and pipeline
     - same-line order, read sharing, one claim for two writes to one zero page, the drain
       deadlock case, slot abort, fill errors, sequence wrap, memory error records, random
       traffic with monitors of the conflict and quiet rules, reset
   * - LZ4 decompressor
     - liblz4 streams from every corpus, offsets 1 to 15, longest runs, raw blocks at every
       alignment, preemption, urgent promotions, corrupt streams and memory errors, reset
       in traffic and a job in the first cycle after reset, decode rates. Each
       corrupted stream of the five named kinds is made again from a fresh stream until the
       reference rejects it, and the bench prints how many of each kind liblz4's safe
       decoder and the reference rejected. liblz4 accepts an offset of zero, which only the
       reference rejects. The rates are taken one job at a time with no memory stall on
       four pages of each corpus, on a block of 113 sequences of 4 literals and a 5-byte
       match, and on a block of 250 bare 4-byte matches with offsets of 32 or more. The
       block rate is 1,024 bytes over the cycles from the last input beat to the last
       line. The steady rate leaves out pipeline start-up and is the 960 bytes of lines 2
       to 16 over the cycles from the first line to the last. Both are printed against
       16 bytes per cycle by ``make -C dv/unit/lz4_dec test``, and a steady rate below it
       is marked but does not fail the run. The figures are given in the microarchitecture
       document, section LZ4 decompressor.
   * - LZ4 compressor
     - every block decoded by liblz4, raw fallback, all-zero and over-3 KB pages, end of
       block rules, bank conflicts, reset, input rate per corpus and on a sequence every 5
       or 6 bytes, size against liblz4
   * - policy
     - candidate table against an exact model, both with idle cycles between hints and with
       a hint on every cycle while the engine takes and ends promotions at random, one
       crossing per cycle, a full table, crossing order, watermarks of the scanner, line
       decoding and wrap, offers withheld while each gate is closed, a waiting scan read at
       cap zero, reset
   * - migration copy unit
     - frame and extent data and addresses against the lines and staging data driven,
       promotions interleaved by block, failed jobs of 0 to 15 lines and fetch errors, B in
       random order with errors, credits never above 32 and all returned, one report per
       migration with its ok and cause, request class, one beat per cycle with memory
       ready, reset in mid-traffic with a start and a command in the first cycle after it
   * - memory port arbiter
     - six sources with held requests, against the rules of the specification: one grant
       at most, only with issue allowed and never leaving a request waiting then, the
       granted payload, no migration-class grant while a host-class request waits, and no
       waiting migration source passed over twice by another before it is granted. Two
       migration sources always ready with issue allowed every other cycle, then mixed
       classes with issue allowed half the time, then migration sources only with issue
       allowed 15% of the time

Gate-level test
---------------

``make gl`` runs the netlist of ``make synth SYNTH_HIERARCHICAL=1`` with the ASAP7 cell
models and the macro models of ``dv/macros`` in Icarus Verilog 13. Icarus has no DPI, so
a C program (``dv/gl/bic_gl_gen.c``) built from the reference model, the corpus generator
and liblz4 first writes the inputs and expected values of the test to ``build/gl/files``,
and the testbench reads them with ``$readmemh``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dram.hex``
     - DRAM image before INIT: the seeded background of the model's DRAM and the extent
       of one cold page
   * - ``meta.hex``
     - metadata line of the cold page, placed in the DRAM model once INIT has cleared the
       region
   * - ``apb.hex``
     - register writes and polls: layout of 256 host pages, 16 frames and 4 extents per
       class with migrations held off, INIT, ``CTRL.ENABLE``
   * - ``ops.hex``
     - host bursts with their expected response
   * - ``beats.hex``
     - write data and strobes, and expected read data with the bytes to compare

The netlist runs twice. In the first run every flop and RAM bit starts unknown, with the
library's flop model, and the run ends after the reset check. Reset is held for 16 cycles.
Every READY, VALID, ``o_host_rlast``, ``o_mem_wlast``, ``o_irq`` and the APB ``pready``
and ``pslverr`` must be known from the first reset edge to the end of the run, and every
READY, VALID, ``o_irq`` and ``pready`` must be low during reset. The ``ID`` register is
read in the first cycle after reset, and 64 idle cycles follow.

The second run replaces the library's flop model with a two-state model
(``dv/gl/bic_gl_dff.v``) whose flops start at random values, and RAM bits still start
unknown. Synthesis folds a synchronous reset into the logic in front of the flop, and
where that logic reads the flop itself, three-valued simulation cannot clear it. The host
write engine's beat counter is an example: its upper bits take ``~Q & Q`` in reset, which
is 0 on silicon but stays unknown in simulation, and the first write then made WREADY
unknown. The second run repeats the reset check and goes on with traffic.

After reset the block is configured and initialized, and the host sends one burst at a
time:

#. a read of a page never written, which must return zeros;
#. a first write to that kind of page, which fills a frame with zeros, then a 4-beat
   write and a write with a partial strobe to the same page;
#. a 16-beat read over written and zero-filled lines, and writes and a read at the end
   of a second page;
#. reads of a text page packed by liblz4 into a 3 KB extent, one line of block 2 first,
   then every block as one 16-beat burst;
#. the hot lines again.

The memory model answers reads in order 26 cycles after AR, applies writes with their
strobes and checks burst type, size and WLAST. Every response ID, RESP and RLAST and
every compared byte must match the files. Each operation prints a PASS or FAIL line. An
operation fails on any check that fails while it runs, including an unknown control
output and a response missing after 4,000 cycles. The run ends with ``GL PASS`` or
``GL FAIL``, and ``make gl`` fails unless both runs end with ``GL PASS``. The recipe
prints the Icarus version, the compile time and the wall time of each run. The same
testbench passes on the RTL in Verilator 5.052 in 1,551 cycles, 1,288 of them in the
traffic phase.

An unknown value is traced with a waveform of one scope over a window of cycles.
``GL_DUMP_SCOPE`` names the scope below the testbench (``u_top`` by default) and
``GL_ARGS`` passes ``+gl_dump=FILE``, ``+gl_dump_from=N``, ``+gl_dump_to=M`` and, for a
compact file, ``-fst``. The run stops at cycle M and is then reported as failed.

Coverage
--------

``make coverage`` builds the top-level testbench a second time in ``build/cov`` with
Verilator line coverage, runs the top-level test list on that build in parallel, merges
the data files of the tests with ``verilator_coverage`` and prints the line and branch
coverage of the files under ``rtl/``, per folder and in total. Each figure is marked PASS
when it reaches 90% and MISS otherwise. A point counts as covered when it was reached
once. Verilator counts an arm of an ``if`` or ``case`` that holds statements as a line
point, and an implied ``else`` or one side of a conditional operator as a branch point,
so every arm of every decision is in one of the two figures. A module that is built with
several parameter sets is counted once per set.

The target fails when a test fails or writes no data, when a figure cannot be read or has
no points, and when a figure misses 90% without a ``coverage`` line in
``dv/tests/known_issues.txt``. The unit testbenches are not counted.

Code between ```ifndef SYNTHESIS`` and its ```endif`` is left out, because it is built
only for simulation to check the design. Every other exclusion is a range of
lines in ``dv/coverage/exclusions.txt`` with its reason beside it.

The figures of the last ``make coverage`` run are given in Butternut-IMC, section Measured
results. The points it missed have not been sorted by cause.

Cover points
~~~~~~~~~~~~

The testbench samples cover groups (``dv/tb/bic_cover.svh``) on the ports of ``bic_top`` and
on the reference model, never on signals inside the design. A case that cannot be seen at
the ports is a cover property at the end of the design module that holds the state, named
after the module and its label, with the single bin ``hit``. A request is sampled with the
tier that the model holds for its page just before the request is accepted, and a response
when its last beat or its B is taken. ``make coverage`` builds with Verilator's user
coverage as well, merges the bins of every test and prints each cover point with its bins
hit and its bins in total. The target fails when a point marked required below has a bin
that no test hit, or has no data at all. A bin that cannot be hit is listed in
``dv/coverage/cover_exclusions.txt`` with its reason and is left out of the total. Points
not marked required are printed as reported.

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Cover point
     - Required
     - Bins
   * - ``host_request_cg.shape_x_tier``
     - yes
     - accepted request shape (INCR of 1, 2 to 4, 5 to 16 and 17 to 64 beats, WRAP of 2,
       4, 8 and 16 beats) against the tier of the page (zero, hot, cold)
   * - ``host_request_cg.direction_x_tier``
     - yes
     - read or write against the tier of the page
   * - ``same_id_cg.split``
     - yes
     - a read accepted while an earlier read of its ID to a page of another tier is still
       unanswered, for each ordered pair of tiers
   * - ``migration_access_cg.access``
     - yes
     - a read or a write accepted to a page while an earlier write that started its
       zero-page fill or its promotion is still unanswered
   * - ``response_cg.response``
     - yes
     - OKAY, SLVERR and DECERR on reads and on writes
   * - ``error_cause_cg.cause``
     - yes
     - every cause code read from ``ERR_FIRST_INFO`` or ``ERR_LAST_INFO`` with its valid
       bit set
   * - ``interrupt_cg.cause``
     - yes
     - every ``IRQ_STATUS`` bit read as set
   * - ``error_log_cg.count``
     - yes
     - ``ERR_COUNT`` read as zero, counting, at 65,535 and with ``OVERFLOW`` set
   * - ``memory_cg.channel``
     - yes
     - a cycle with AR, AW or W valid and not ready on the memory port, and a read or
       write error response from the DRAM model
   * - ``cap_cg.beats``
     - yes
     - ``CAP`` written with ``BEATS`` of 0, 1, 2 to 127 and 128 or more, and with
       ``UNLIMITED``
   * - ``cap_cg.interval``
     - yes
     - ``CAP_INTERVAL`` of 0 or 1, and longer
   * - ``corner_cg.corner``
     - yes
     - the corner cases of the requirements, as listed below
   * - ``bic_host_axi.read_passes_write``
     - yes
     - a read is accepted while the last W beat of an earlier write waits for a tag, buffer
       space or intake room
   * - ``bic_host_axi.read_waits_for_write``
     - yes
     - a read of the page of such a write is taken on AR and waits for the write
   * - ``bic_host_axi_alloc.reserve_while_ar_waits``
     - no
     - a cold read takes its block from the top 16 beats of the read buffer while a read on
       AR waits for a block
   * - ``bic_host_pipe.backlog_tag_reused``
     - yes
     - a request waits at the head of the intake queue with a tag whose error record still
       waits in the backlog of the error log, so the record's ID cannot come from the front
       end
   * - ``rotation_cg.met``
     - yes
     - in ``mig_rotation``, a compressor or promotion-fetch burst that was ready while a read
       of another migration source was granted, as that test infers readiness from the
       memory port
   * - ``rotation_cg.pair``
     - no
     - the same, for each pair of waiting and granted source (compressor or promotion fetch
       waiting, scanner, compressor or promotion fetch granted)
   * - ``bic_meta_decide.miss_blocked_by_pins``
     - no
     - a miss finds every way of its set pinned or filling and waits
   * - ``bic_meta_decide.refused_page_after_unpin``
     - no
     - a page whose miss was refused is looked up again after a migration of its set ends
   * - ``bic_meta_decide.reservation_ended_in_fatal_state``
     - no
     - a host request to the reserved page is answered in the fatal state
   * - ``bic_meta_decide.reservation_without_pins``
     - no
     - a set is reserved while none of its ways is pinned
   * - ``bic_meta_decide.checked_wait_ended``
     - no
     - a reserved page's wait that the wait assertion checks ends with its entry found or
       its request answered in the fatal state
   * - ``meet_cg.meeting``
     - no
     - in the tests of the meeting cases, each meeting placed as intended: a rejected write
       and read in one cycle, a command with a rejected request unanswered, a refused fill
       beside a granted one in flight, a read during a demotion, ENABLE cleared during a
       demotion and during a policy promotion, the fatal state during a fill, a statistics
       clear in a counting cycle, reset with an extent write outstanding, a write to a
       page under a policy promotion answered with an error (not reached on seeds 1 to 5),
       a demotion of a filled zero page offered while the write into its frame has no B,
       and writes claiming a cold page within one cycle of its policy admission.
       Each test except ``policy_refused_write`` also fails by itself when its meeting did
       not occur often enough.

The corner bins are sampled as follows.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Bin
     - Sampled when
   * - ``write_mid_demotion``
     - statistics counter 12 (demotions abandoned) is read as nonzero
   * - ``offset_one_match``
     - a cold read is accepted whose blocks, as stored in the DRAM image, hold an LZ4
       match of offset 1
   * - ``evict_under_fill_or_promotion``
     - a metadata line is read or written back outside a command while a page of one of
       its sets, not in the line, is being filled or promoted for a write
   * - ``evict_while_demoting``
     - a metadata line is read or written back outside a command while ``FRAME_LOW_WM``
       is nonzero
   * - ``corrupt_stream_read``, ``corrupt_stream_write``
     - a read or a write of a cold page with a corrupted block is answered with SLVERR
   * - ``extent_pool_empty``
     - the free count of an extent pool is read as zero after demotions have been enabled
       since INIT
   * - ``reset_in_traffic``
     - reset is asserted with host requests outstanding
   * - ``access_after_reset``
     - a host AR or AW is valid at the first or second edge after reset is released
