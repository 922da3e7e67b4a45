# Butternut-IMC

Butternut-IMC is an inline memory compression and tiering controller for one DDR5
subchannel of a CXL Type-3 memory expander. It presents up to 256 GB of host space over up
to 64 GB of DRAM. Every 4 KB host page is a zero page, a hot page in a 4 KB frame, or a cold
page stored as four LZ4 blocks in one extent, and a 16-byte metadata entry per page in DRAM
says which. The block is written in SystemVerilog for one clock at 320 MHz in ASAP7.

The `ID` register reads 0x42494310 (part "BIC", version 1.0). Every feature below works in
`bic_top` and is tested at the top level, and no hang or data corruption is known. The
release is not signed off, because not every one of the 34 layout rows has passed `make pnr`
(see Known issues). In synthesis the whole block meets 320 MHz on every path, the reset
paths included with an estimated reset tree, and its netlist passes the gate-level test.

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

The interface specification, the microarchitecture, the design review, the test plan, the
page protocol model and the formal verification notes are in `doc/`.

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
netlist in Icarus Verilog, and `make pnr` lays out the rows of `syn/pnr_units.txt` one by
one and prints a table of their results. The last three take the OpenROAD flow folder from
`FLOW_HOME` and stop when it is not set. One top-level test runs with
`make -C dv run TEST=name SEED=n`, and the unit testbenches with `make -C dv units`.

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
| hot read hit, added latency over the DRAM model's 26 cycles, overlapping no line of an earlier request still waiting for memory | at most 6 | 6 | `make test` (perf_latency) |
| hot write hit, added latency, without such an overlap | at most 6 | 6 | `make test` (perf_latency) |
| hot writes a few cycles apart, without such an overlap, added latency | at most 6 | 6 | `make test` (perf_write_queue) |
| single-beat hot writes queued back to back, without such an overlap, added latency | at most 6 | 6 | `make test` (write_queue_latency) |
| random 64 B hot reads and writes, 2,048 pages, share of one 64-byte beat per cycle, reads and writes together | at least 90% | 99.98% | `make test` (perf_hot_random) |
| random 64 B hot reads and writes, 4,096 pages, twice the metadata cache, the same share | at least 90% | 49.3% (missed) | `make test` (perf_hot_large) |
| the same with a write parked on a slow zero-page fill | at least 90% | 100.00% | `make test` (parked_throughput) |
| hot reads with every write tag busy, read beats as a share of one 64-byte beat per cycle | reported | 89.25% | `make test` (perf_write_tags_full) |
| host requests accepted with every response held back, single beats | 64 reads and 64 writes | 68 reads and 66 writes | `make test` (full_tags) |
| memory requests outstanding with every DRAM response held 1,500 cycles | 64 reads and 64 writes | 64 reads and 64 writes, alone and at once (seeds 1 to 3) | `make test` (mem_outstanding) |
| hot reads and writes beside 24 open cold reads, with a write parked on a policy promotion, share of one 64-byte beat per cycle, reads and writes together | reported | 87% to 96% (seeds 1 to 8) | `make test` (parked_migration_throughput) |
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
| setup slack at 320 MHz, slow corner, before placement | at least 0 | +462.4 ps, 785,657 cells, 136,541 um2; every unit has at least 300 ps | `make synth SYNTH_HIERARCHICAL=1` |
| the same, paths from the reset port with the estimated reset tree | at least 0 | +1,162.7 ps | `make synth SYNTH_HIERARCHICAL=1` |
| layout of each row of `syn/pnr_units.txt`, routed, at 320 MHz | no DRC, no unrouted net, setup and hold slack at least 0 at WC and BC | 27 of 34 rows pass, 7 missed (see Layout by unit) | `make pnr` |
| control outputs of the synthesized netlist from every flop and RAM bit unknown, in and after reset | all known | all known (16 cycles in reset and 67 after it), Icarus Verilog 13, compiled in 76 s and run in 60 s | `make gl` |
| host traffic on the synthesized netlist against the reference model and liblz4: hot writes and reads, a zero-page read and fill, a cold read of each block of a liblz4 page | pass | pass, 16 operations and 105 beats checked in 1,551 cycles, flops from a random start, Icarus Verilog 13, compiled in 27 minutes and run in 3 on a loaded machine | `make gl` |
| Verilator `-Wall` and slang lint of the four file lists, simulation and synthesis views | 0 errors, 0 warnings, every waiver with a reason | 0 errors, 0 warnings in Verilator and in slang on each of the eight builds | `make lint` |
| elaboration of the four file lists in Yosys: latches, combinational loops, undriven and multiply driven nets, paths from an input to an output of `bic_top` | none | none on the four builds, and no path from an input to an output | `make elab` |
| Murphi models of the page protocol, checking ownership, data, order and deadlock | pass, each within 5 minutes | messages: pass, 2,100,987 states in 106 s; pipeline: pass, 3,818,786 states in 69 s; each of the four variants with one review fix switched off gives a counterexample | `make model` |
| planted faults | 30 one-line faults, half in control logic, each killed, at most two waived | 34 rows (17 in control logic, 17 in data): 33 killed, none timed out, 1 survived and waived (M36) | `make mutants` |
| line coverage of `rtl/`, top-level tests | at least 90% | 96.5% (94.1% to 100% per folder, see Coverage by folder) | `make coverage` |
| branch coverage of `rtl/`, top-level tests | at least 90% | 97.4% (95.1% to 100% per folder) | `make coverage` |
| cover points of the test plan, top-level tests | every bin of a required point hit | 16 of 16 required points, 95 of 95 bins; 16 reported points with 41 of 45 bins | `make coverage` |
| bounded proofs, allocator to 16 cycles and per-ID order to 9, and the same properties in Verilator | pass | 4 of 4 tasks pass (the allocator proof took 623 s of its 1,800 s limit on a loaded machine), 6 of 6 Verilator runs pass | `make formal` |
| `.ci/run` on a clean clone, 8 cores, empty HOME | aim of 30 minutes | 13 minutes 6 seconds (560 passed, 1 failed, the listed `perf_hot_large`; mutants 34 run, 33 killed, M36 waived; coverage 96.5% lines, 97.4% branches; formal 4 of 4) | `.ci/run` |

The cold read latency counts from the AR handshake to the first R beat. The steady
decompressor rate counts the 960 bytes of lines 2 to 16 of a block over the cycles from its
first line to its last, and the rate per block every cycle from the last input beat of a
block to its last output line.

`make synth` times every path at the slow corner before placement. The reset port
drives its loads as an ideal input until placement builds its buffer tree, so its net is
given the delay and leaf slew of an estimated tree over the whole block (`RESET_TREE_DELAY`
and `RESET_TREE_SLEW` in `syn/config.mk`), on top of its 625 ps input delay. The timing
script fails when either figure is missing or no timed path starts at the reset port. The
microarchitecture, section Reset timing, gives the estimate.

The synthesis of the whole block (`make synth SYNTH_HIERARCHICAL=1`, stock OpenROAD flow
for ASAP7 with the slang frontend, `syn/config.mk` and `syn/constraint.sdc`) took 78
minutes and its timing report 4 more, on a machine shared with layouts. Its worst path,
+462.4 ps, runs from the read pointer of the host write address queue through the write
engine's buffer allocator to the slot members of the host pipeline. The worst reset path
has +1,162.7 ps, and the table Size by unit in the microarchitecture gives every unit.

`make pnr` lays out each row of `syn/pnr_units.txt` on its own from `syn/config.mk` and
`syn/constraint.sdc` in the stock flow, at the row's core utilization and parameters,
times the routed result at WC and BC in OpenROAD, and prints cells, area, setup and hold
slack per corner, router DRC violations and unrouted nets. It fails on a missing report
or figure and on any miss. The register block, copy unit, migration engine and memory
port are laid out whole. The decompressor, host port, metadata cache, allocator, policy
unit and compressor are laid out by their sub-units, at the parameters they have in the
block, except the hazard table (16 entries), metadata store (256 sets) and candidate
table (64 entries), which are past 40,000 cells at full size. The ports of every layout
are timed from the clock pin of one of its flops, because the flops that drive and
capture them in the neighbouring unit sit at the leaves of the same clock tree. Every input
is held for 30 ps after that edge, below the fastest clock-to-output of the library's flops
at BC, and every output is checked against the edge itself, so no layout counts on more
hold margin at its inputs than its neighbours give. Hold is repaired with 30 ps to spare,
with up to half the instances of a layout as buffers, and with the library's hold buffer
`HB4xp67` open to the repair (`syn/pre_cts.tcl`).

### Layout by unit

The rows below were laid out by `make pnr` on copies of this tree's RTL (a row's unit is
the same in both). Every row ran with the port delays of `syn/constraint.sdc`. Rows marked
* passed with 10 ps of hold margin instead of the 30 ps of `syn/config.mk`, which was raised
again after the host fetch of the decompressor lost 20 ps of BC hold in routing, and except
the promotion fetch they ran without `syn/pre_cts.tcl`. The first two runs of the copy unit and
the first runs of the register block, migration engine, memory port and the compressor's
block buffer also had 10 ps of hold margin. `syn/pre_cts.tcl` as it stands, which opens the
library's hold buffer `HB4xp67` to hold repair, was used by the host write engine and by the
last runs of the copy unit, the cold read path and the metadata store. These four runs also
had a global routing hook that is not in `syn/config.mk`: where an incremental route after
the repairs stopped on congestion, it routed the nets again in full. It acted only in the
copy unit's and cold read path's runs, and did not get either through. Every other run had the
hold buffer limit of `syn/pre_cts.tcl` without that buffer, or no `syn/pre_cts.tcl` where
said. The detailed router's memory grows with the wire it has routed, past 14 GB within
the first pass for the metadata store at 256 sets, so the largest rows were routed one
at a time beside smaller ones. A row that missed is listed under Known issues.

| layout | parameters | utilization (%) | cells | area (um2) | setup WC / BC (ps) | hold WC / BC (ps) | DRC | unrouted | result |
|---|---|---|---|---|---|---|---|---|---|
| `bic_csr` | none | 40 | 22,839 | 2,965.2 | 1,168.8 / 1,892.1 | 69.9 / 33.8 | 0 | 0 | pass (second run: the first, with 10 ps of hold margin, was stopped by the machine's memory limit in detailed routing) |
| `bic_mig_copy` | none | 20 | | | | | | | missed four times: with 10 ps of hold margin CTS reached the flow's hold buffer limit at -14.1 ps of BC hold slack at the write-data pins of its macros (best figure); with the limit raised (`syn/pre_cts.tcl`) global routing stopped on congestion at 20 % and, with 30 ps of margin and 2,427 hold buffers, at 12 %; with the library's hold buffer open to hold repair CTS inserted 975 hold buffers at 20 %, and the incremental global route after the repairs stopped on congestion (GRT-0232) |
| `bic_migrate` | none | 40 | 20,765 | 2,522.5 | 947.9 / 1,674.4 | 44.6 / 37.9 | 0 | 0 | pass (second run, resumed at detailed routing after it was stopped there to free memory; the first, with 10 ps of hold margin, was stopped by the machine's memory limit at 90% of detailed routing) |
| `bic_mem_port` | none | 10 | | | | | | | missed: stopped by the machine's memory limit in detailed routing twice, at 17 GB, and at 12.4 GB in the first tenth of its first pass with two other rows routing |
| `bic_lz4_dec_fetch_host` | `INPUT_SLOTS=2`, `QUEUE_DEPTH=4`, `PROMO=0` | 20 | 6,976 | 2,474.8 | 1,623.7 / 1,757.1 | 69.2 / 27.6 | 0 | 0 | pass (second run: the first, with 10 ps of hold margin, missed BC hold by 7.9 ps after routing) |
| `bic_lz4_dec_fetch_promo` * | `INPUT_SLOTS=1`, `QUEUE_DEPTH=4`, `SRC=6`, `PROMO=1` | 20 | 5,794 | 1,720.9 | 1,503.1 / 1,699.5 | 48.3 / 12.8 | 0 | 0 | pass |
| `bic_lz4_dec_plan` * | `QUEUE_DEPTH=16` | 15 | 7,013 | 812.3 | 160.8 / 1,107.7 | 41.5 / 30.0 | 0 | 0 | pass |
| `bic_lz4_dec_parse` | none | 40 | 25,605 | 2,880.4 | 18.8 / 1,331.5 | 38.9 / 31.2 | 0 | 0 | pass |
| `bic_lz4_dec_runq` | `DEPTH=16` | 40 | | | | | | | missed twice: stopped in the first pass of detailed routing at 40 % (9.4 GB, 13,247 violations) to keep the machine within its memory, and in global routing at 25 % to end the runs in time |
| `bic_lz4_dec_out` | none | 40 | 10,000 | 1,330.4 | 1,372.7 / 1,621.5 | 44.4 / 37.7 | 0 | 0 | pass |
| `bic_host_axi_rd` | `ID_W=8` | 40 | | | | | | | missed: stopped in the first pass of detailed routing at 40 % (11.7 GB, 6,373 violations) and at 25 % (12.7 GB, 2,889 violations) to keep the machine within its memory |
| `bic_host_axi_wr` | `ID_W=8` | 40 | 41,795 | 7,933.6 | 606.3 / 1,458.1 | 67.4 / 12.8 | 0 | 0 | pass (first run, with the library's hold buffer open to hold repair) |
| `bic_host_cold` | `LINE_CREDITS=32` | 20 | | | | | | | missed twice: global routing stopped on congestion (226 overflows) after CTS inserted 3,104 hold buffers; with the library's hold buffer open to hold repair CTS inserted 1,101, global routing left 247 overflows and its incremental route stopped on them (GRT-0232), and the run was stopped in global routing to end the runs in time |
| `bic_hazard_slots` | none | 40 | 8,720 | 1,204.8 | 1,553.5 / 1,723.2 | 75.0 / 48.7 | 0 | 0 | pass (second run: the first was stopped in detailed routing to free memory) |
| `bic_host_pipe_decide` * | `DISPATCH_DEPTH=8` | 17 | 4,983 | 634.6 | 1,348.9 / 1,627.4 | 15.6 / 21.7 | 0 | 0 | pass |
| `bic_host_pipe_load` * | `DISPATCH_DEPTH=8` | 40 | 1,929 | 195.5 | 1,246.8 / 1,608.8 | 91.9 / 59.7 | 0 | 0 | pass |
| `bic_host_pipe_log` | none | 40 | 7,149 | 899.9 | 1,101.7 / 1,530.8 | 30.0 / 30.0 | 0 | 0 | pass |
| `bic_meta_decide` * | none | 19 | 4,383 | 458.1 | 894.5 / 1,429.8 | 20.8 / 24.0 | 0 | 0 | pass |
| `bic_meta_fill` | none | 40 | 15,645 | 2,014.0 | 1,406.3 / 1,786.1 | 43.1 / 37.6 | 0 | 0 | pass |
| `bic_meta_mshr` | none | 40 | 6,437 | 835.1 | 1,155.7 / 1,516.6 | 56.7 / 42.5 | 0 | 0 | pass (second run: the first was stopped in detailed routing to free memory) |
| `bic_meta_wb` | none | 40 | 21,411 | 2,911.3 | 1,122.1 / 1,535.5 | 61.8 / 39.4 | 0 | 0 | pass |
| `bic_meta_flush` * | none | 40 | 223 | 22.2 | 1,619.7 / 1,757.6 | 57.7 / 47.1 | 0 | 0 | pass |
| `bic_alloc_pool` | none | 40 | 10,705 | 1,250.6 | 928.7 / 1,450.9 | 45.5 / 34.2 | 0 | 0 | pass |
| `bic_policy_scan` * | none | 40 | 4,233 | 509.0 | 1,530.2 / 1,848.7 | 66.7 / 47.2 | 0 | 0 | pass |
| `bic_lz4_enc_fetch` * | none | 14 | 2,754 | 279.8 | 1,676.2 / 1,785.8 | 30.0 / 30.0 | 0 | 0 | pass |
| `bic_lz4_enc_buf` | `PORTS=3` | 20 | | | | | | | missed: stopped in placement in its first run, and in the third pass of detailed routing (3,845 violations) in its second to end the runs in time |
| `bic_lz4_enc_hash` | none | 40 | 36,464 | 6,492.5 | 1,392.6 / 1,645.5 | 68.2 / 33.3 | 0 | 0 | pass |
| `bic_lz4_enc_match` | none | 40 | 16,633 | 1,618.8 | 1,089.1 / 1,689.7 | 79.0 / 49.9 | 0 | 0 | pass |
| `bic_lz4_enc_emit` | none | 40 | 23,584 | 2,483.3 | 1,070.2 / 1,516.3 | 58.0 / 38.3 | 0 | 0 | pass (second run: the first was stopped before detailed routing to end the runs in time) |
| `bic_lz4_enc_stage` | none | 20 | 10,159 | 3,376.9 | 1,576.7 / 2,014.2 | 59.6 / 23.6 | 0 | 0 | pass |
| `bic_lz4_enc_seqq` | none | 40 | 6,665 | 804.2 | 1,456.3 / 1,995.5 | 66.8 / 45.5 | 0 | 0 | pass |
| `bic_hazard_table` | `ENTRIES=16` | 40 | 13,707 | 1,840.6 | 870.0 / 1,408.2 | 76.2 / 47.4 | 0 | 0 | pass |
| `bic_meta_store` | `SETS=256` | 20 | | | | | | | missed: stopped by the machine's memory limit in the first pass of detailed routing (14.4 GB); a trial at 128 sets, whose tag RAMs are flops (56,815 instances), was stopped in detailed routing at 13.8 GB |
| `bic_policy_cand` * | `ENTRIES=64` | 40 | 12,614 | 1,890.6 | 1,877.0 / 2,224.3 | 70.3 / 46.9 | 0 | 0 | pass (second run: the first was stopped by the machine's memory limit in detailed routing) |

`make gl` builds a C program from the reference model, the corpus generator and liblz4
that writes the DRAM image, register script, host bursts and expected data of one test,
and runs the netlist of `make synth` with the ASAP7 cell models and `dv/macros` in Icarus
Verilog 13, twice. The first run starts every flop and RAM bit unknown and checks that
every READY, VALID, `o_irq` and the APB `pready` and `pslverr` are known from the first
reset edge and low during reset. The second run starts the flops at random values, because
synthesis folds the synchronous reset of some flops into logic that reads the flop itself,
which three-valued simulation cannot clear (the host write engine's beat counter stayed
unknown through reset and made WREADY unknown at the first write). It configures the
block, runs INIT, and checks a zero-page read and fill, full and partial-strobe hot writes
and reads, and reads of all four blocks of a text page packed by liblz4. Both passed on
the netlist of this tree.

The planted faults were run with `make mutants` on this tree. Rows leave the table only
when their line is gone, and rows whose line moved follow it. A row is killed only when its
test fails a check, the cycle watchdog or an assertion. A top-level run stopped by the
wall-clock limit that `scripts/mutants.sh` sets, or one whose log has no `RESULT` line, is
counted as timed out with the survivors and fails the target. The last run was that of
`.ci/run` on this tree, beside `make coverage`.

### Coverage by folder

The figures below come from the `make coverage` run of `.ci/run` on this tree.

| folder | line | branch |
|---|---|---|
| rtl/alloc | 98.4% (120/122) | 96.2% (227/236) |
| rtl/common | 100% (108/108) | 100% (330/330) |
| rtl/csr | 96.1% (122/127) | 95.5% (107/112) |
| rtl/host | 98.8% (326/330) | 98.1% (457/466) |
| rtl/lz4dec | 94.9% (131/138) | 98.3% (169/172) |
| rtl/lz4enc | 99.3% (151/152) | 99.5% (207/208) |
| rtl/mem | 100% (37/37) | 99.1% (105/106) |
| rtl/meta | 96.1% (122/127) | 99.3% (145/146) |
| rtl/migrate | 94.1% (681/724) | 95.1% (706/742) |
| rtl/policy | 100% (62/62) | 98.6% (69/70) |
| total | 96.5% (1,860/1,927) | 97.4% (2,522/2,588) |

## Known issues

The list below and `dv/tests/known_issues.txt` agree. That file names the one test that
fails and does not fail `make test`.

- Layout: 27 of the 34 rows of `syn/pnr_units.txt` pass `make pnr` with this tree's port
  hold budgets (see Layout by unit); 7 missed after two or more attempts each. The copy unit
  (four runs) and the host port's cold read path (two) missed for one cause: the write-data
  pins of their macros, fed straight from their ports and holding for 50 ps, need several
  hold buffers each, and the buffers crowd the routing around the macros. With 10 ps of hold
  margin the copy unit reached the flow's hold buffer limit with -14.1 ps of BC hold left,
  its best figure. With the library's hold buffer `HB4xp67` open to hold repair the
  buffers fell to 975 and 1,101, but the incremental global route after the repairs still
  stopped on congestion in both. The detailed router of the largest rows needs more memory
  than the machine's 24 GB leaves: the metadata store at 256 sets was stopped by the memory
  limit at 14.4 GB in its first pass, and at 128 sets its tag RAMs become flops (56,815
  instances); the memory port was stopped twice by the memory limit (17 GB, and 12.4 GB
  with two other rows routing); the host read engine was stopped twice within the first
  pass (11.7 GB at 40 % and 12.7 GB at 25 %), and the decompressor's run queue once in its
  first pass at 40 % (9.4 GB, 13,247 violations) and once in global routing at 25 %, to keep
  the machine within its memory or end the runs in time. The compressor's block buffer was
  stopped in placement once and in the third pass of detailed routing with 3,845
  violations once. None of these has a figure after routing. Nine of the passing rows ran
  with 10 ps of hold margin instead of 30 ps, and only the host write engine ran with
  `syn/pre_cts.tcl` as it stands. The hazard table is laid out at 16 entries, its smallest
  count. The decompressor's executor `bic_lz4_dec_exec` (48,717 cells) has no row, because
  it is past 40,000 cells and its lanes and history banks are set by the 16-byte window
  rather than by a count. A layout by sub-units leaves out the logic of each parent module
  around them.
- The gate-level traffic run uses a two-state flop model that starts at random values
  instead of the library's flop model, because three-valued simulation keeps a flop whose
  synthesized reset reads the flop itself unknown through reset. Only the reset check runs
  with every flop unknown, and the traffic run has one random start. Its compile took 33
  minutes in Icarus on a loaded machine.
- The decompressor's steady rate misses 16 bytes per cycle on bare 4-byte matches
  (13.76), text (15.10) and pointer tables (15.72), because three matches of one window
  often need the same history bank and two read ports cannot serve them. Counting
  start-up, the rate per block is 12.41 to 14.22. The cold read target is met on every
  corpus.
- Random 64-byte hot traffic over 4,096 pages reaches 49.3% of port bandwidth against 90%
  (`perf_hot_large`, listed in `dv/tests/known_issues.txt`), because every access dirties
  its hotness field and the footprint is twice the metadata cache (design review B5).
- Host space of 256 GB and DRAM of 64 GB are not run, because INIT clears 16 bytes of
  metadata per host page, 1 GB at 256 GB. The largest runs are 16,384 host pages and about
  17 MB of DRAM, and `init_bad_layout` checks only the lower limits.
- Cold reads of more than 16 beats, and cold reads behind an open read of their ID that is
  not yet queued for decoding, hold their read buffer block until their decode ends,
  because only short cold reads give their block back (design review P17). A 16-beat cold
  read waits on AR for a free aligned block before it is known to be cold, and the reads
  behind it wait too. Without a parked write, hot responses in the first phase of
  `parked_migration_throughput` pause for up to 654 cycles, and seed 6 reaches 45% of port
  bandwidth.
- Reads accepted on AR use at most 112 of the 128 read buffer beats, because the top 16
  are kept for cold reads, so only one 64-beat read can be open at a time. Long hot bursts
  were not measured beyond `perf_hot_large`.
- The testbench's check of unanswered read beats leaves out reads of up to 16 beats to
  pages the model holds cold, because the model does not follow policy migrations.
- The bounded proof of per-ID order ties the cold read buffer inputs (give-back and late
  allocation) to zero, so they are checked only by simulation assertions.
- The wait bound of the reserved page of a metadata set (interface specification,
  Metadata sets under migration) comes from a hand count, not a proof, and the count
  assumes that an older request's freshly filled entry is not evicted before its replay.
  The need for keeping the last miss register and write-back slot for the reserved page is
  shown only by the unit tests `reserve_spare_mshr` and `reserve_spare_wb`. The unit test
  `reserve_older_waiters` (oldest-first replays) does not reproduce the starvation by older
  waiters, because the unit testbench cannot give the fourth way's read a longer latency
  than the others.
- The reserved page's wait bound cannot be seen at the ports, so only the metadata cache's
  own assertion checks it. `meta_reserve_fatal` and `meta_reserve_slow_wb` check that every
  request completes, the data and the DRAM image after FLUSH.
- The specification gives no time from a threshold crossing to the start of its policy
  promotion, and no time from a write-back or spill error to the fatal state, so
  `policy_hint_burst`, `policy_cross_many` and `meta_reserve_fatal` use limits of their own
  (30,000 cycles, and four cycles after `STATUS.FATAL` is read as set).
- The metadata cache unit testbench accepts any pin refusal in a set that holds a
  reservation, and does not check that other pages never take a way of a reserved set.
- `meta_pinned_set` checks that three frames are written at once, which asks for more
  than the specification promises and has no margin on the seeds that pass.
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
  read is held on AR, because the front end compares pages only. No test holds back a read
  of another page behind such a write.
- Planted fault M36 is waived with its reason in `dv/mutants/waived.txt`. M27 is killed by
  the memory arbiter's unit testbench only, because `mig_rotation` sees no promotion fetch
  waiting.
- When several writes wait on one refused zero-page fill, statistics counter 14 rises once.
  `stress_mixed` checks the counter exactly only where refused writes are serialized or
  absent.
- `policy_refused_write` checks what the specification states for a host write that waits
  on a policy promotion whose frame request is refused, but the case was not reached: the
  promotion took its frame within two cycles of the read that started it. `fatal_mid_fill`
  covers only a fill that already has its frame. No monitor checks that two writes of one
  metadata entry are never in flight at once, and which source is recorded when several
  errors arrive in one cycle cannot be placed from the ports.
- Tests that preload cold pages place them in extents that the allocator still counts as
  free, so a later allocation could hand out an extent in use. The allocator does not check
  that a freed pointer was allocated.
- The bounded proofs reach 16 cycles for the allocator and 9 for per-ID order, and an
  unbounded allocator proof did not close in 23 minutes. The proofs have a wall-clock
  limit of 30 minutes, so a heavily loaded machine can fail `make formal`.
- In the fatal state, up to three R beats and one B already queued at the host port are
  sent as they were, and requests already past the pipeline get SLVERR without an error
  record of their own.
- The range of the host ID width `ID_W` is not specified, and error records keep 16 ID
  bits. The block does not refuse `CTRL.ENABLE` after a layout register is written without
  a new INIT, which the specification makes a software error.
- The RTL is about 20,800 lines, against a size guide of 8,000 to 9,500.
