# Butternut-IMC

Butternut-IMC is an inline memory compression and tiering controller for one DDR5
subchannel of a CXL Type-3 memory expander. It presents up to 256 GB of host space over up
to 64 GB of DRAM. Every 4 KB host page is a zero page, a hot page in a 4 KB frame, or a cold
page stored as four LZ4 blocks in one extent, and a 16-byte metadata entry per page in DRAM
says which. The block is written in SystemVerilog for one clock at 320 MHz in ASAP7.

The `ID` register reads 0x42494310 (part "BIC", version 1.0). Every feature below works in
`bic_top` and is tested at the top level, and no hang or data corruption is known. The
release is not signed off, because the layout of most units and the gate-level test on
the synthesized netlist have not passed (see Known issues).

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
one and prints a table of their results. These three take the OpenROAD flow folder from
`FLOW_HOME` and stop when it is not set.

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
| hot reads and writes beside 24 open cold reads, with a write parked on a policy promotion | reported | 87% to 96% of the port (seeds 1 to 8) | `make test` (parked_migration_throughput) |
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
| setup slack at 320 MHz, slow corner, before placement | at least 0 | +673.1 ps, 807,585 cells, 139,427 um2, on the tree before the metadata set reservation and the read buffer change | `make synth SYNTH_HIERARCHICAL=1` |
| layout of `bic_mig_copy`, routed, at 320 MHz | no DRC, no unrouted net, setup and hold slack at least 0 at WC and BC | 5,890 cells, 1,779.5 um2, setup 1,560.3 / 1,729.7 ps, hold 34.6 / 9.3 ps (WC / BC), 0 DRC, 0 unrouted | `make pnr` |
| layout of the window planner `bic_lz4_dec_plan`, a sub-unit of the decompressor | as above | 7,013 cells, 812.3 um2, setup 160.8 / 1,107.7 ps, hold 61.5 / 50.0 ps, 0 DRC, 0 unrouted | `make pnr` |
| layout of `bic_mem_port` and `bic_migrate` | as above | stopped in detailed routing, unfinished (missed) | `make pnr` |
| layout of `bic_csr` | as above | 23,633 cells, setup 1,253.2 / 1,945.3 ps, hold 45.0 / 30.6 ps, 0 DRC, 0 unrouted, with the ports timed from the bare clock edge of an earlier `syn/constraint.sdc` | `make pnr` |
| layout of the other rows of `syn/pnr_units.txt` | as above | not run (missed) | `make pnr` |
| control outputs of the netlist after reset from unknown state | all known | all known (16 cycles in reset and 67 after it), on the netlist of the tree before the metadata set reservation and the read buffer change, in Icarus Verilog 13 | `make gl` |
| host traffic on the synthesized netlist against the reference model | pass | fails (missed). Configuration, INIT, a zero-page read and fill and hot writes and reads pass (9 operations). In the first cold read host RVALID and RLAST become unknown at cycle 913 and ARREADY at 915, and the cold reads time out. Icarus Verilog 13 took about 90 minutes to cycle 17,000 | `make gl` |
| planted faults | killed, at most two waived | 35 rows: 34 killed, 1 waived (M36) | `make mutants` |
| line coverage of `rtl/`, top-level tests | at least 90% | 96.0% (93.0% to 100% per folder) | `make coverage` |
| branch coverage of `rtl/`, top-level tests | at least 90% | 97.3% (95.1% to 100% per folder) | `make coverage` |
| cover points of the test plan, top-level tests | every bin of a required point hit | 18 of 18 required points, 94 of 94 bins; 13 reported points with 36 of 40 bins | `make coverage` |
| bounded proofs, allocator to 16 cycles and per-ID order to 9 | pass | 4 of 4 tasks pass (the allocator proof took 1,167 s of its 1,800 s limit on a loaded machine) | `make formal` |
| `.ci/run` on a clean clone, 8 cores | aim of 30 minutes | 40 minutes 51 seconds with layouts, a whole-block synthesis and seed sweeps beside it (518 passed, 0 failed); 22 minutes 6 seconds on an earlier tree on an unloaded machine | `.ci/run` |

The cold read latency counts from the AR handshake to the first R beat. The steady
decompressor rate counts the 960 bytes of lines 2 to 16 of a block over the cycles from its
first line to its last, and the rate per block every cycle from the last input beat of a
block to its last output line.

The synthesis (`make synth SYNTH_HIERARCHICAL=1`, stock OpenROAD flow for ASAP7 with the
slang frontend, `syn/config.mk` and `syn/constraint.sdc`, slow corner before placement,
data pins only) of the whole block was run on the tree before the metadata cache's set reservation
and the read buffer change of the cold read path. It met setup with 673.1 ps to spare, on a
path of the decompressor from a parser's input position to its run queue, and every unit
has at least that much (see Size by unit in the microarchitecture). The logic those two
changes added, a page compare on the metadata cache's lookup decision and a path from the
cold sequencer's fetch tag through the read buffer allocator to the AR ready register, has
not been synthesized. The decompressor, compressor and policy unit synthesized alone
give +641.5 ps, +1,027.0 ps and +1,246.4 ps (`make synth BIC_FILE_LIST=rtl/lz4dec.f
DESIGN_NAME=bic_lz4_dec SYNTH_HIERARCHICAL=1`, and the same with `lz4enc.f` and
`policy.f`).

`make pnr` lays out each row of `syn/pnr_units.txt` on its own from `syn/config.mk` and
`syn/constraint.sdc` in the stock flow, at the row's core utilization and parameters,
times the routed result at WC and BC in OpenROAD, and prints cells, area, setup and hold
slack per corner, router DRC violations and unrouted nets. It fails on a missing report
or figure and on any miss. The register block, copy unit, migration engine and memory
port are laid out whole. The decompressor, host port, metadata cache, allocator, policy
unit and compressor are laid out by their sub-units at the parameters they have in the
block. The ports of every layout are timed from the clock pin of one of its flops, because
the flops that drive and capture them in the neighbouring unit sit at the leaves of the
same clock tree. The copy unit stopped in clock tree synthesis while its
ports were timed from the bare clock edge, because the write-data pins of its promotion
buffer macro are driven straight from its input ports and their hold repair needed more
buffers than the flow allows. Its layout took 1 hour 20 minutes and the planner's 35
minutes, with four cores each on a shared machine, from the tree before the metadata set
reservation and the read buffer change, neither of which touches them.

`make gl` builds a C program from the reference model, the corpus generator and liblz4
that writes the DRAM image, register script, host bursts and expected data of one test,
and runs the netlist with the ASAP7 cell models and `dv/macros` in Icarus Verilog 13. It
first checks that every READY, VALID, `o_irq` and the APB `pready` and `pslverr` are known
from the first reset edge and low during reset, then configures the block, runs INIT, and
checks a zero-page read and fill, full and partial-strobe hot writes and reads, and reads
of all four blocks of a text page packed by liblz4. The run on the netlist was stopped after four cold reads had timed out.

The planted faults were run with `make mutants` on this tree. Rows leave the table only
when their line is gone, and rows whose line moved follow it.

## Known issues

- Layout: only `bic_mig_copy` and the decompressor's window planner have passed `make pnr`
  with the present port timing. The layouts of `bic_mem_port` and `bic_migrate` reached
  detailed routing (the memory port with setup slack of 780.7 ps and hold met after clock
  tree synthesis) and were stopped unfinished.
  `bic_csr` passed with the ports timed from the bare clock edge and was not laid out
  again. The other rows of `syn/pnr_units.txt` were not run. Four sub-units are past
  40,000 cells and have no parameter that sets a count, so `make pnr` cannot take them:
  `bic_lz4_dec_exec` (48,717 cells), `bic_hazard_table` (74,722), `bic_meta_store`
  (59,995) and `bic_policy_cand` (75,305). A layout by sub-units leaves out the logic of
  each parent module around them. The utilization rules of the table (about 8 port bits
  per micron of die edge, 20% for units that are mostly macros) rest on two units. The
  copy unit's hold slack at BC is 9.3 ps.
- The gate-level test of `make gl` fails on the synthesized netlist in Icarus Verilog. The
  reset check, configuration, INIT and the hot and zero-page operations pass, but at the
  first cold read host RVALID and RLAST become unknown at cycle 913, the cycle its R beat
  would issue, ARREADY follows, and the cold reads get no data. The same testbench passes
  on the RTL in Verilator with flops and RAMs starting all zero, all one and from 200
  random states, and no control of the read path was found to depend on power-up
  contents there, so X pessimism of the cell models is the likely cause. The carrier in
  the netlist has not been found. The netlist is of the tree before the metadata set
  reservation and the read buffer change.
- The decompressor's steady rate misses 16 bytes per cycle on three kinds of block: 13.76
  on bare 4-byte matches, 15.10 on text and 15.72 on pointer tables. Three matches of one
  window often need the same history bank, and two read ports cannot serve them. Counting
  start-up, the rate per block is 12.41 to 14.22. The cold read target is met on every
  corpus.
- The seed sweep of the cold, migration, demotion, reset and stress tests, outside CI, ran
  each seed from 1 to 50 once, on several trees: seeds 1 to 27 on earlier trees, seeds 28
  to 45 (and part of 46) of 76 tests on the tree before the metadata set reservation and
  the read buffer change, seed 50 (and part of 49) of 81 tests on the tree with the
  reservation only, and the rest of seeds 46 to 49 of 81 tests on this tree. Every failure
  was traced: the first phase of `parked_migration_throughput` (fixed by the read buffer
  change, design review P17), the metadata cache's wait assertion on 7 seeds of
  `meta_pinned_set` and `demote_evict_pressure` (fixed by the set reservation, P19, and
  now in the test list), `meta_pinned_set` seed 40, whose own check of three frames
  written at once saw two before the reservation and passes with it, one wall-clock
  time-out under load (`demote_limits` seed 42), which passed when run alone, and
  `reset_mid_demotion` seed 48, whose reset fell where no extent write was outstanding
  (the test now waits for one). The check of three frames at once in `meta_pinned_set`
  asks for more than the specification promises and has no margin on the seeds that
  pass.
- Cold reads of more than 16 beats, and cold reads behind an open read of their ID that is
  not queued for decoding, hold their read buffer block from acceptance until their decode
  ends (design review P17). A 16-beat cold read waits on AR for a free aligned block before
  it is known to be cold, and the reads behind it wait too: without a parked write, hot
  responses in the first phase of `parked_migration_throughput` pause for up to 654
  cycles, and seed 6 reaches 45% of port bandwidth.
- Reads accepted on AR use at most 112 of the 128 read buffer beats, because the top 16
  are kept for cold reads, so only one 64-beat read can be open at a time. Long hot bursts
  were not measured beyond `perf_hot_large`.
- The testbench's check of unanswered read beats leaves out reads of up to 16 beats to
  pages the model holds cold. The model does not follow policy migrations, so the check is
  weaker there.
- The bounded proof of per-ID order ties the cold read buffer inputs (give-back and late
  allocation) to zero, so they are checked only by simulation assertions.
- The metadata cache's wait bound for a miss to a set held by migrations (1,024 cycles
  after an unpin) covers only the page that holds the set's reservation, and it is checked
  by a simulation assertion, not proved. Requests to other pages of that set have no bound
  of their own, and a newer request can take the set ahead of older waiters once the
  reservation ends. The reservation holds the set's ways, not the 16 miss registers or the
  write-back buffers, so the reserved page can still wait while misses of other sets hold
  them. In the fatal state a reserved page whose request ends with SLVERR keeps the
  reservation until INIT or its next access, and the wait assertion could then fire after
  an unpin of that set.
- The metadata cache unit testbench accepts any pin refusal in a set that holds a
  reservation, and does not check that other pages never take a way of a reserved set.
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
  read is held on AR. No test holds back a read of another page behind such a write.
- Planted fault M36 is waived with its reason in `dv/mutants/waived.txt`. M27 is killed by
  the memory arbiter's unit testbench only. `mig_rotation` makes a compressor burst wait
  while another migration source is granted, but no promotion fetch is seen waiting.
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
- The RTL is about 21,000 lines, against a size guide of 8,000 to 9,500.
