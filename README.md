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
| cold 64 B read on a metadata hit, first data, worst of lines 0 to 63 per corpus | at most 160 cycles | 116 to 132 | `make test` (cold_latency) |
| the same while a policy promotion decodes | at most 160 cycles | 116 to 133 | `make test` (cold_latency_promote) |
| the same, block of 113 short sequences, and block of bare 4-byte matches | at most 160 cycles | 130, 138 | `make test` (cold_latency, cold_latency_match4) |
| decompressor output rate per block, from last input beat to last line | 16 B per cycle | 13.4 to 14.2 (12.4 on bare 4-byte matches) | `make test` (unit lz4_dec) |
| compressor input rate, back-to-back pages of each corpus and of dense sequences | 8 B per cycle | 8.0 | `make test` (unit lz4_enc) |
| compressed size against liblz4 default, per corpus | at most 1.15 | 0.949 to 1.063 | `make test` (unit lz4_enc) |
| compressor input rate per 1 KB block during demotions at the top level | 8 B per cycle | 8.00 | `make test` (demote_enc_rate) |
| setup slack at 320 MHz, slow corner, before placement | at least 0 | -45.9 ps (missed) | `make synth SYNTH_HIERARCHICAL=1` |
| cells, flops, area of `bic_top` | reported | 795,635 cells, 90,234 flops, 174 macros, 138,036 um2 | `make synth SYNTH_HIERARCHICAL=1` |
| control outputs of the netlist after reset from unknown state | all known | all known | `make gl` |
| planted faults | killed, at most two waived | 35 rows: 34 killed, 1 waived | `make mutants` |
| line coverage of `rtl/`, top-level tests | at least 90% | 95.7% (91.7% to 100% per folder) | `make coverage` |
| branch coverage of `rtl/`, top-level tests | at least 90% | 97.2% (94.2% to 100% per folder) | `make coverage` |
| cover points of the test plan, top-level tests | every bin of a required point hit | 12 of 12 required points, 90 of 90 bins (1 excluded), 7 reported points with 22 of 22 bins | `make coverage` |
| bounded proofs, allocator to 16 cycles and per-ID order to 9 | pass | 4 of 4 tasks pass | `make formal` |

The synthesis figures come from `make synth SYNTH_HIERARCHICAL=1` on the whole block, in
the stock OpenROAD flow for ASAP7 with the slang frontend, `syn/config.mk` and
`syn/constraint.sdc`. Every RAM over 4,096 bits is on an ASAP7 macro, and so are the
decompressor's history banks. Setup was timed at the slow corner before placement, on data
pins only, because the reset has no buffer tree until placement. No input reaches an
output combinationally. The worst path runs in the decompressor, from the read position of
one context's run queue through the window planner to the entry count of the other
context's run queue, and misses by 45.9 ps (13 endpoints fail, 153 ps in total). Every
other unit has at least 872 ps of slack. The hold check, the fast corner and the layout
were not run. The run was made on the tree of this landing before the W hold register of
the host port was added.

`make gl` compiles the netlist of that run with the ASAP7 cell models and the macro models
in `dv/macros` in Icarus Verilog 13. It starts from unknown state, holds reset for 16
cycles, reads the `ID` register in the first cycle after reset and runs 66 more cycles
with the ports idle. Every READY, VALID, `o_host_rlast`, `o_mem_wlast`, `o_irq` and the
APB `pready` and `pslverr` must be known from the first reset edge on, and every READY,
VALID, `o_irq` and `pready` must be low during reset. It passed in 3 minutes 40 seconds,
most of it to compile the netlist.

The cold read latency counts from the AR handshake to the first R beat. The decompressor
rate counts every cycle from the last input beat of a block to its last output line.

The planted faults were run with `make mutants` on the tree of this landing. Rows leave
the table only when their line is gone. Rows M11 to M15 left after the lines of the
migration engine they were drawn on had been rewritten, and row M23 when the grant order
queue of the host write stream was removed. That queue only gave a hint for the first beat
of the next write, and the hint never decided whether a write met 6 cycles, so its removal
left every latency figure unchanged (`write_queue_latency`, `perf_write_queue`,
`perf_latency`).

## Known issues

- `parked_migration_throughput` fails and is listed in `dv/tests/known_issues.txt`. With a
  host write parked on a policy promotion whose frame writes are delayed 4,000 cycles, the
  write waits 8,772 cycles while hot traffic never stalls more than 330 cycles, so intake
  does not stop. The hot rate beside 24 open cold reads is 39.2%, below the test's own floor
  of 50% (not a figure of the requirements), and no baseline without the parked write was
  measured. In the demotion phase no demotion wrote an extent within 100,000 cycles. Neither
  cause is traced.
- `demote_watermarks` seed 1 hung once on an earlier tree (a write to a cold page got no B).
  It has passed on seeds 1 to 7 since, but the cause was never traced.
- The decompressor produces 12.4 bytes per cycle on a block of bare 4-byte matches against
  16, because two matches in one window often need the same history bank of both read
  ports. The corpus blocks measure 13.4 to 14.2 with about 8 cycles of start-up counted per
  block. The cold read target is met on both (`cold_latency_match4`, 138 cycles).
- Writes to cold pages among a steady stream of cold reads take up to 5,239 cycles
  (printed by `cold_promote_starve`), because each promotion block waits behind the host
  jobs already queued in the decompressor. The specification sets no bound.
- Planted fault M36 is waived with its reason in `dv/mutants/waived.txt`. M27 is killed by
  the memory arbiter's unit testbench only. The top-level test `mig_rotation` never had a
  burst meet a read of another migration source while it waited, so the rotation rule is
  not under stress at the top level.
- `err_storm_ids` checks every logged ID against the model, but nothing shows that its
  storm makes an error record wait in the backlog while its tag is reused, which is the
  case the test was written for.
- While the last W beat of a write waits in the W hold register for a tag, a buffer block
  or intake room, every read taken on AR waits as well, not only reads of the same page.
  Its cost under mixed traffic was not measured.
- Setup at 320 MHz misses by 45.9 ps before placement (13 endpoints, 153 ps in total), on a
  path of the decompressor from one context's run queue read position through the window
  planner to the other context's run queue count. The same planner logic had +131.3 ps in
  the previous run, whose worst path ended at the read position, and holding the run queue
  heads in flops gave -46.3 ps. The path has not been cut in the RTL yet.
- Timing has been checked only before placement. The hold check, the fast corner and the
  layout (`make pnr`) have not been run. The synthesized netlist has not run a top-level
  test.
- The block is far past the 40,000 cells at which layout goes unit by unit. The hazard
  table's compared fields, the valid, dirty and pin bits of every metadata cache entry, the
  decompressor's run queues and the policy unit's candidate table stay in flops, for the
  reasons given in `doc/microarchitecture.rst`.
- The bounded proofs reach 16 cycles for the allocator and 9 for per-ID order, and an
  unbounded allocator proof did not close in 23 minutes.
- The metadata cache has no proof of forward progress when three ways of a set are pinned
  and misses to that set keep evicting fresh fills. The random tests always progressed.
- The specification does not define an APB access whose `PADDR` bits 1:0 are not zero,
  and no test makes one.
- In the fatal state, up to three R beats and one B already queued at the host port are
  sent as they were, and requests already past the pipeline get SLVERR without an error
  record of their own.
- `stress_mixed` prints statistics counter 14 (allocation refusals) but does not check it
  against the model.
