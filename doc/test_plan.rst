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
   * - a corrupt cold block read before validation ends (case 3)
     - corrupt an early literal length so the first broken rule is near byte 1,024, read
       line 2: SLVERR whatever the timing
   * - capped promotions and host cold reads (case 4)
     - cap one beat per 1,000 cycles with a policy promotion running, then a host cold
       read of another page: first data within the cold-read target
   * - text-like block of 113 sequences (case 6)
     - cold read of its last line on a metadata hit: first data within 160 cycles
   * - cold reads of every line of every corpus page, with and without a promotion
       decoding
     - first data within 160 cycles, printed per corpus and line
   * - same-ID reads split between hot and cold pages
     - responses in acceptance order per ID
   * - writes to a cold page, two of them one cycle apart
     - one promotion, the extent freed once, both writes read back
   * - a write to a page whose stream is corrupt
     - SLVERR with cause ``STREAM``, never retried
   * - demotion of every corpus class and back, a write at each demotion phase, eviction
       pressure on pinned entries, the compressed tier full with demotions pending
     - data and ownership checks after FLUSH
