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
outstanding ID. After each test the block is quiesced and flushed, and the model checks
the DRAM image: metadata entries, frame contents and the ownership of every frame and
extent by exactly one page or one free list.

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
       ``epoch_stamp``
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
     - ``perf_latency``, ``perf_hot_random``, ``perf_hot_large``
   * - demotion race
     - ``demote_write_race`` (passes without checking anything until demotion exists)

Cold reads and promotion
~~~~~~~~~~~~~~~~~~~~~~~~

These tests run in the suite and are listed as known issues until the cold read path and
promotion are in ``bic_top``. Until then a cold page is answered with SLVERR (cause
``META``).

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
   * - ``cold_hot_same_id``
     - a 16-beat cold read followed on one ID by hot, zero and cold reads, accepted back to
       back, answered in acceptance order; random same-ID mixes on one and two IDs
     - 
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
   * - ``cold_random_promote``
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
       lines while the promotion copies, with the frame writes held back 300 cycles
     - 
   * - ``cold_promote_cap``
     - write-triggered promotions with reads beside them under a cap of zero, of one beat
       per 1,000 cycles and unlimited
     - O4, L3
   * - ``cold_promote_starve``
     - sixteen writes to cold pages, 400 cycles apart, under a steady stream of host cold
       reads of one and sixteen beats: every write OKAY within 4,000 cycles
     - O4
   * - ``cold_reset`` (two seeds)
     - reset with cold reads in flight, a read and a write in the first cycle after reset
       (SLVERR, cause ``DISABLED``), then INIT and cold traffic
     - 

Cold-read targets
~~~~~~~~~~~~~~~~~

The first data of a 64-byte cold read is counted from the AR handshake to the first R beat,
after an earlier read of the page has filled its metadata entry. Each corpus is measured at
lines 0, 15, 16, 31, 47 and 63, and the worst figure is printed against the target of 160
cycles.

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
       limits, commit then FLUSH, INIT, epoch decay, fill and write-back errors, entry
       validation, random streams
   * - hazard table and pipeline
     - same-line order, read sharing, one claim for two writes to one zero page, the drain
       deadlock case, slot abort, fill errors, sequence wrap, memory error records, random
       traffic with monitors of the conflict and quiet rules, reset
   * - LZ4 decompressor
     - liblz4 streams from every corpus, offsets 1 to 15, longest runs, raw blocks at every
       alignment, preemption, urgent promotions, corrupt streams and memory errors, reset
       in traffic and a job in the first cycle after reset, decode rate per corpus
   * - LZ4 compressor
     - every block decoded by liblz4, raw fallback, all-zero and over-3 KB pages, end of
       block rules, bank conflicts, reset, input rate per corpus and on a sequence every 5
       or 6 bytes, size against liblz4
   * - policy
     - candidate table against an exact model, minimum replacement, crossing order,
       watermarks of the scanner, line decoding and wrap, offers withheld while each gate
       is closed, a waiting scan read at cap zero, reset
   * - migration copy unit
     - frame and extent data and addresses against the lines and staging data driven,
       promotions interleaved by block, failed jobs of 0 to 15 lines and fetch errors, B in
       random order with errors, credits never above 32 and all returned, one report per
       migration with its ok and cause, request class, one beat per cycle with memory
       ready, reset in mid-traffic with a start and a command in the first cycle after it

Planned tests
-------------

These cases belong to parts that are not yet in ``bic_top``. Their rules are in the
specification, and each becomes a top-level test when its part is connected.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - a write issued just before a demotion is admitted (second review, case 1)
     - hold the write's B, admit the demotion, read the line back: the data is the
       write's and the page does not become a zero page
   * - capped promotions and host cold reads (case 4)
     - cap one beat per 1,000 cycles with a policy promotion running, then a host cold
       read of another page: first data within the cold-read target
   * - demotion of every corpus class and back, a write at each demotion phase, eviction
       pressure on pinned entries, the compressed tier full with demotions pending
     - data and ownership checks after FLUSH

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
``dv/tests/known_issues.txt``. The unit testbenches are not counted, and the units that
are not yet in ``bic_top`` (the LZ4 units and the policy unit) are not measured.

Code between ```ifndef SYNTHESIS`` and its ```endif`` is left out, because it is built
only for simulation to check the design (79 points). Every other exclusion is a range of
lines in ``dv/coverage/exclusions.txt`` with its reason beside it. The testbench has no
cover points yet, so user coverage is not collected.

The figures below were measured with ``make coverage`` over the 54 top-level tests, which
all passed. The target took 5 min 51 s on the shared eight-core machine, of which the
build took about 3 min 45 s.

.. list-table::
   :header-rows: 1

   * - Folder
     - Lines
     - Branches
   * - ``rtl/alloc``
     - 73.6% (81 of 110)
     - 65.8% (171 of 260)
   * - ``rtl/common``
     - 100.0% (64 of 64)
     - 99.0% (204 of 206)
   * - ``rtl/csr``
     - 96.0% (119 of 124)
     - 91.9% (114 of 124)
   * - ``rtl/host``
     - 98.3% (289 of 294)
     - 95.9% (349 of 364)
   * - ``rtl/mem``
     - 97.6% (41 of 42)
     - 89.2% (107 of 120)
   * - ``rtl/meta``
     - 95.5% (107 of 112)
     - 94.5% (121 of 128)
   * - ``rtl/migrate``
     - 87.8% (36 of 41)
     - 97.1% (68 of 70)
   * - total
     - 93.6% (737 of 787)
     - 89.2% (1,134 of 1,272)

Most of the points missed in ``rtl/alloc`` belong to the five extent pools, which allocate,
free, spill and refill only once demotion is connected. The misses in ``rtl/mem`` are
mostly in the split of a burst that crosses 4 KB and in the bandwidth cap, and those in
``rtl/migrate`` are the promotion and demotion kinds, which are not yet connected.
