# Butternut-IMC

Butternut-IMC is an inline memory compression and tiering controller for one DDR5
subchannel of a CXL Type-3 memory expander. It presents up to 256 GB of host space over up
to 64 GB of DRAM. Every 4 KB host page is a zero page, a hot page in a 4 KB frame, or a cold
page stored as four LZ4 blocks in one extent, and a 16-byte metadata entry per page in DRAM
says which. The block is written in SystemVerilog for one clock at 320 MHz in ASAP7.

```
          host AXI4 (512 b)                                     APB4        irq
                 |                                                |           ^
   +-------------v--------------------+                  +--------v-----------+----+
   | bic_host_port                    |                  | bic_csr                 |
   |  bic_host_axi: tags, buffers,    |<---- cfg --------|  registers, INIT clear, |
   |    per-ID order                  |                  |  statistics, error log  |
   |  bic_host_pipe: 3-stage pipeline,|                  +-------------------------+
   |    hazard table, slots           |   hotness  +------------+
   |  bic_host_cold: cold read jobs   |----------->| bic_policy |
   +--+---------+-----------+-------+-+            +-----+------+
      |         |           |       | claims, ops        | offers
      |  +------v-------+   |       +--------------+-----v--------+   +-----------+
      |  |bic_meta_cache|   |                      | bic_migrate  |<->| bic_alloc |
      |  | 2048 x 4-way |   | host jobs            | eight slots  |   | 6 pools   |
      |  +------+-------+   |      promotion jobs  +--+--------+--+   +-----+-----+
      |         |        +--v-----------+<------------+        |            |
      |         |        | bic_lz4_dec  |----lines--->+--------v-----+      |
      |         |        +------+-------+             | bic_mig_copy |      |
      |         |        +--------------+   staging   +------+-------+      |
      |         |        | bic_lz4_enc  |------------------->|              |
      |         |        +------+-------+                    |              |
   +--v---------v---------------v----------------------------v--------------v--+
   | bic_mem_port: host class before migration class, cap, 64 + 64 IDs       |
   +------------------------------------+-------------------------------------+
                                        |
                               memory AXI4 (512 b)
```

## Features

Working in `bic_top` and tested at the top level:

- AXI4 host subordinate (512-bit, 38-bit address, INCR and WRAP) with 64 read and 64 write
  tags, 128-beat read and write buffers, per-ID response order, and rejection of
  unsupported bursts, out-of-range addresses and requests while disabled. Every READY,
  VALID and payload output comes from a register, with no path from an input to an output.
- Acceptance-order memory semantics across tiers and migrations: every read returns the
  latest write accepted before it. A hazard table of 128 tag entries and 8 migration
  entries parks and replays conflicting requests.
- Metadata cache of 2,048 entries (4 ways, write-back, 16 misses in flight, pinning), which
  cleans its dirty entries while the demotion scanner runs, in free cycles or in a
  one-cycle bubble taken after 15 cycles without one.
- Zero pages: reads return zeros without a memory access, and the first write gives the
  page a frame through a zero-page fill.
- Cold reads: one decompressor job per 1 KB block the burst covers, critical block first,
  with full stream validation. A failed block answers the read with SLVERR and is logged.
- LZ4 decompressor with a 16-byte output window, two sequences per cycle (four bare
  matches), and separate host and promotion contexts, so a host job preempts a promotion.
  A promotion that a host write waits on goes first once eight host jobs have passed it,
  which bounds the wait of that write.
- LZ4 compressor at 8 input bytes per cycle with a banked hash table, raw fallback and a
  3 KB staging buffer per page.
- Promotion on a host write to a cold page and on the policy's hotness threshold, and
  demotion under the frame watermarks (exact extent class or the 3 KB token, all-zero
  pages to zero pages, pages over 3 KB kept hot). A host write abandons a demotion in
  flight. Every migration ends in one metadata write.
- Hotness counts with lazy epoch decay (16-bit stamps), a 256-entry candidate table and a
  demotion scanner.
- Space allocator with free stacks in DRAM for frames and five extent classes, pointer
  caches, the frame reserve and 3 KB demotion tokens.
- AXI4 memory manager with 64 reads and 64 writes outstanding, two traffic classes, a
  token-bucket bandwidth cap for migration traffic and 4 KB splitting.
- APB4 registers for layout, commands (INIT, FLUSH, ENABLE), pool status, 48-bit
  statistics, an error log of the first and last error, interrupts and the fatal state.
  The register header is `sw/bic_regs.h`.

The interface is specified in `doc/interface.rst`, the units in
`doc/microarchitecture.rst`, the review findings in `doc/design_review.rst`, the tests in
`doc/test_plan.rst`, the Murphi models in `doc/protocol_model.rst` and the proofs in
`doc/formal.rst`.

## Running

```
make lint test elab mutants coverage formal
```

This is the test command that CI runs. `.ci/run` installs the packages it uses and runs
these targets in groups to save time: `formal` first, with `lint` and `elab` beside it,
then `test`, then `mutants` beside `coverage`. Every target fails the run when its check
fails. `make test` prints every measurement and ends with a line `N passed, N failed`.
Tests listed in `dv/tests/known_issues.txt` run and are reported without failing the
target. `make coverage` runs the top-level tests again on a coverage build and prints line
and branch coverage of `rtl/` per folder and the bins hit of every cover point of the test
plan, and `make formal` runs the SymbiYosys proofs and the same properties in Verilator.
Outside CI, `make model` runs the Murphi models with rumur, `make synth` synthesizes and
times the whole block in the OpenROAD flow for ASAP7, `make gl` runs the synthesized
netlist in Icarus Verilog, and `make pnr` lays out the units of `PNR_UNITS` one by one and
prints a table of their results.

Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys, Icarus Verilog 13 and
Verible come with the machine image. liblz4 comes from Debian's `liblz4-dev`, ccache from
Debian's `ccache` and rumur from Debian's `rumur`.

## Layout

| folder | contents |
|---|---|
| rtl/ | design; file lists `bic.f` (the block), `lz4dec.f`, `lz4enc.f`, `policy.f` |
| dv/tb, dv/model | top-level testbench and C reference model (with liblz4 for cold pages) |
| dv/unit | testbenches of the metadata cache, hazard table, LZ4 units, policy unit, copy unit and memory arbiter |
| dv/tests | test list, known issues, corpus generators |
| dv/protocol, dv/formal | Murphi models, SymbiYosys proofs |
| dv/mutants | table of planted faults |
| dv/coverage | coverage exclusions |
| dv/gl, dv/macros | gate-level testbench with its input generator, simulation models of the RAM macros |
| doc/ | specification and design notes |
| syn/ | OpenROAD flow configuration and constraints |
| sw/ | register header |
| scripts/ | elaboration, timing, layout report, mutant and coverage scripts |

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| hot read hit, added latency over the DRAM model's 26 cycles | at most 6 | 6 | `make test` (perf_latency) |
| hot write hit, added latency | at most 6 | 6 | `make test` (perf_latency) |
| hot writes a few cycles apart, added latency | at most 6 | 6 | `make test` (perf_write_queue) |
| single-beat hot writes queued back to back, added latency | at most 6 | 6 | `make test` (write_queue_latency) |
| random 64 B hot reads and writes, 2,048 pages | at least 90% | 99.98% | `make test` (perf_hot_random) |
| random 64 B hot reads and writes, 4,096 pages | reported | 49.3% | `make test` (perf_hot_large) |
| the same with a write parked on a slow zero-page fill | at least 90% | 100.00% | `make test` (parked_throughput) |
| hot reads with every write tag busy, share of port | reported | 89.25% | `make test` (perf_write_tags_full) |
| cold 64 B read on a metadata hit, first data, worst of lines 0 to 63 per corpus | at most 160 cycles | 116 to 132 | `make test` (cold_latency) |
| the same while a policy promotion decodes | at most 160 cycles | 116 to 133 | `make test` (cold_latency_promote) |
| the same while a promotion that a host write waits on decodes | at most 160 cycles | 116 to 133 | `make test` (cold_latency_urgent) |
| the same, block of 113 short sequences, and block of bare 4-byte matches | at most 160 cycles | 130, 138 | `make test` (cold_latency, cold_latency_match4) |
| write to a cold page among steady cold reads, B after acceptance | the specification's bound (7,400 cycles for the worst write of the test) | 1,483 cycles | `make test` (cold_promote_starve) |
| decompressor steady output rate (lines 2 to 16 of a block) | 16 B per cycle | 16.00 on the zero, sparse, float and random corpora and on short sequences; 15.72 pointer, 15.10 text, 13.76 bare 4-byte matches (missed) | `make test` (unit lz4_dec) |
| decompressor rate per block, from last input beat to last line | reported | 13.45 to 14.22 (12.41 on bare 4-byte matches) | `make test` (unit lz4_dec) |
| compressor input rate, back-to-back pages of each corpus and of dense sequences | 8 B per cycle | 8.0 | `make test` (unit lz4_enc) |
| compressed size against liblz4 default, per corpus | at most 1.15 | 0.949 to 1.063 | `make test` (unit lz4_enc) |
| compressor input rate per 1 KB block during demotions at the top level | 8 B per cycle | 8.00 | `make test` (demote_enc_rate) |
| setup slack at 320 MHz, slow corner, before placement | at least 0 | -45.9 ps on the tree before the planner rebuild (missed); not run since | `make synth SYNTH_HIERARCHICAL=1` |
| layout of `bic_csr`, routed, at 320 MHz | no DRC, no unrouted net, setup and hold slack at least 0 at WC and BC | 23,633 cells, 3,016.7 um2, setup 1,253.2 / 1,945.3 ps, hold 45.0 / 30.6 ps (WC / BC), 0 DRC, 0 unrouted | `make pnr` |
| layout of `bic_mig_copy` | as above | stopped in clock tree synthesis (1,012 hold buffers, limit reached, worst hold -102.8 ps) (missed) | `make pnr` |
| layout of the other units | as above | not run | `make pnr` |
| control outputs of the netlist after reset from unknown state | all known | not run on this tree (all known on the netlist of the previous landing) | `make gl` |
| host traffic on the synthesized netlist against the reference model | pass | not run on a netlist; the same testbench passed on the RTL in Verilator, outside the make targets (1,551 cycles, 105 beats) | `make gl` |
| planted faults | killed, at most two waived | 35 rows: 34 killed, 1 waived | `make mutants` |
| line coverage of `rtl/`, top-level tests | at least 90% | 95.6% (91.7% to 100% per folder) | `make coverage` |
| branch coverage of `rtl/`, top-level tests | at least 90% | 97.2% (94.2% to 100% per folder) | `make coverage` |
| cover points of the test plan, top-level tests | every bin of a required point hit | 16 of 16 required points, 94 of 94 bins (1 excluded), 10 reported points with 26 of 28 bins | `make coverage` |
| bounded proofs, allocator to 16 cycles and per-ID order to 9 | pass | 4 of 4 tasks pass | `make formal` |
| `.ci/run` on a clean clone, 8 cores | aim of 30 minutes | 27 minutes 6 seconds, with a low-priority seed sweep beside it (497 passed, 1 failed as listed) | `.ci/run` |

The cold read latency counts from the AR handshake to the first R beat. The steady
decompressor rate counts the 960 bytes of lines 2 to 16 of a block over the cycles from its
first line to its last, and the rate per block every cycle from the last input beat of a
block to its last output line.

The last synthesis of the whole block (`make synth SYNTH_HIERARCHICAL=1`, stock OpenROAD
flow for ASAP7 with the slang frontend, `syn/config.mk` and `syn/constraint.sdc`, slow
corner before placement, data pins only) was made before the decompressor's window planner
was rebuilt, and missed setup by 45.9 ps on the planner. The rebuilt planner has been timed
only in parts, outside the make targets: the two run queues with the planner gave +1,424 ps
and the parser with a run queue +855.9 ps. A synthesis of the whole block on this tree was
started but did not finish within the time of this landing, so the per-unit table in
`doc/microarchitecture.rst` still gives the earlier run.

`make pnr` lays out each unit of `PNR_UNITS` on its own from `syn/config.mk` and
`syn/constraint.sdc` in the stock flow, times the routed result at WC and BC in OpenROAD,
and prints cells, area, setup and hold slack per corner, router DRC violations and
unrouted nets. It fails on a missing report or figure and on any miss. The default list is
`bic_csr`, `bic_mig_copy`, `bic_migrate` and `bic_mem_port`, the units under about 40,000
cells. `bic_csr` was laid out on the tree at the start of this landing's work and took 2
hours 29 minutes on a shared machine.

`make gl` builds a C program from the reference model, the corpus generator and liblz4
that writes the DRAM image, register script, host bursts and expected data of one test,
and runs the netlist with the ASAP7 cell models and `dv/macros` in Icarus Verilog 13. It
first checks that every READY, VALID, `o_irq` and the APB `pready` and `pslverr` are known
from the first reset edge and low during reset, then configures the block, runs INIT, and
checks a zero-page read and fill, full and partial-strobe hot writes and reads, and reads
of all four blocks of a text page packed by liblz4.

The planted faults were run with `make mutants` on the tree of this landing. Rows leave
the table only when their line is gone, and rows whose line moved follow it.

## Known issues

- `parked_migration_throughput` fails and is listed in `dv/tests/known_issues.txt`. Its
  first phase reaches a hot rate of 29% to 44% beside 24 open cold reads (seeds 1 to 16 of
  an earlier tree), against the test's own floor of 50%, which is not a figure of the
  requirements. On seed 1 the rate is 35.2% with the parked write and 41.9% without it,
  so the parked write is not the main cause. Open
  cold reads hold their read buffer blocks from acceptance until their decode ends, and a
  read that waits for a block holds AR, so hot reads wait behind it (design review P17).
  Reserving a cold read's buffer space when its decode job is admitted would remove this
  and has not been built. The second phase passes.
- `meta_pinned_set` seeds 18, 22, 23 and 25 and `demote_evict_pressure` seed 25 fail and are
  listed in `dv/tests/known_issues.txt`. The metadata cache's progress assertion fires: a
  miss to a set is refused 1,025 to 1,061 cycles after a migration of that set unpinned,
  against the 1,024 cycles of the specification. The miss then proceeds, so no hang was
  seen, but whether the bound or the cache is wrong has not been traced. These seeds were
  found by the seed sweep after the last full CI run.
- The decompressor's steady rate misses 16 bytes per cycle on three kinds of block: 13.76
  on bare 4-byte matches, 15.10 on text and 15.72 on pointer tables. Three matches of one
  window often need the same history bank, and two read ports cannot serve them. Counting
  start-up, the rate per block is 12.41 to 14.22. The cold read target is met on every
  corpus.
- Setup at 320 MHz missed by 45.9 ps before placement in the last synthesis of the whole
  block, which was made before the decompressor's window planner was rebuilt. The rebuilt
  planner met timing with more than 800 ps in partial runs, but the whole block has not
  been synthesized again, and the hold check and the fast corner have been run only on the
  layout of `bic_csr`.
- Layout: only `bic_csr` has been laid out, on the tree at the start of this landing's
  work, before its error log and interrupt status changes. It met every check. The layout
  of `bic_mig_copy` stops in clock tree synthesis because hold repair at the write data
  pins of its promotion buffer macros reaches the flow's buffer limit (1,012 buffers,
  worst hold slack -102.8 ps). The units past 40,000 cells (host port, metadata cache,
  allocator, policy unit, decompressor, compressor) need reduced parameters or their
  sub-units before `make pnr` can take them, and `bic_migrate` and `bic_mem_port` were not
  run. A release needs all of them.
- The gate-level test of `make gl` with host traffic has passed only on the RTL in
  Verilator. It has not run on a synthesized netlist. It sends one burst at a time, with no
  backpressure or memory errors.
- The seed sweep of the cold, migration, demotion, reset and stress tests, outside CI, ran
  seeds 1 to 16 of 66 tests on the tree at the start of this landing's work, and seeds 17
  to 27 of 69 tests (without `parked_migration_throughput`) on this tree. Its only new
  failures are the five seeds above. Seeds 28 to 50 were not run.
- A host request that waits on a migration for more than 24,577 later requests still
  stops intake, because the 16-bit sequence number could not otherwise order it. The
  specified wait of a write behind a promotion can exceed that with many migrations and
  writes ahead of it.
- A host cold read that arrives after eight host jobs have passed an urgent promotion waits
  for that promotion's remaining blocks, and can miss 160 cycles. No test measures it.
  Write-triggered promotions decode one after another, so writes to cold pages arriving
  faster than about one per 450 cycles queue up (within the specification's bound).
- While the scanner is active, the metadata cache's cleaning walk may take one lookup cycle
  in sixteen from hot traffic. The cost was not measured.
- A read of the page of a write whose last W beat waits for a tag waits for it even when
  their lines do not overlap, and while a write that will be rejected waits, every later
  read is held on AR.
- Planted fault M36 is waived with its reason in `dv/mutants/waived.txt`. M27 is killed by
  the memory arbiter's unit testbench only. `mig_rotation` now makes a compressor burst
  wait while another migration source is granted, but no promotion fetch is seen waiting.
- The fix of the `STAT_HI` latch (design review P14) has no test, because a carry out of
  the low word needs 2^32 events.
- When several writes wait on one refused zero-page fill, statistics counter 14 rises once.
  `stress_mixed` checks the counter exactly only where refused writes are serialized or
  absent.
- The metadata cache's wait bound for a miss to a set held by migrations (1,024 cycles
  after an unpin) is checked by a simulation assertion, not proved.
- Tests that preload cold pages place them in extents that the allocator still counts as
  free, so a later allocation could hand out an extent in use. The allocator does not check
  that a freed pointer was allocated.
- The bounded proofs reach 16 cycles for the allocator and 9 for per-ID order, and an
  unbounded allocator proof did not close in 23 minutes. The proofs have a wall-clock
  limit of 30 minutes, so a heavily loaded machine can fail `make formal`.
- In the fatal state, up to three R beats and one B already queued at the host port are
  sent as they were, and requests already past the pipeline get SLVERR without an error
  record of their own.
