# Butternut-IMC

Butternut-IMC is an inline memory compression and tiering controller for one DDR5
subchannel of a CXL Type-3 memory expander. It presents up to 256 GB of host space over up
to 64 GB of DRAM. Every 4 KB host page is a zero page, a hot page in a 4 KB frame, or a cold
page stored as four LZ4 blocks in one extent, and a 16-byte metadata entry per page in DRAM
says which. The block is written in SystemVerilog for one clock at 320 MHz in ASAP7.

```
             host AXI4 (512 b)                               APB4       irq
                    |                                          |          ^
   +----------------v-----------------+                 +------v----------+------+
   | bic_host_port                    |                 | bic_csr                |
   |  bic_host_axi: tags, buffers,    |<--- cfg --------|  registers, INIT clear,|
   |    per-ID order                  |                 |  statistics, error log |
   |  bic_host_pipe: 3-stage pipeline,|                 +------------------------+
   |    hazard table, slots           |
   +--+-----------+----------+--------+
      |           |          |  claims, ops     +--------------+     +-----------+
      |   +-------v------+   +----------------->| bic_migrate  |<--->| bic_alloc |
      |   |bic_meta_cache|                      | eight slots  |     | 6 pools   |
      |   | 2048 x 4-way |                      +------+-------+     +-----+-----+
      |   +-------+------+                             |                   |
   +--v-----------v------------------------------------v-------------------v--+
   | bic_mem_port: host class before migration class, cap, 64 + 64 IDs       |
   +------------------------------------+-------------------------------------+
                                        |
                               memory AXI4 (512 b)

   built and tested alone, not yet in bic_top: bic_lz4_dec, bic_lz4_enc, bic_policy
```

## Features

Working in `bic_top` and tested at the top level:

- AXI4 host subordinate (512-bit, 38-bit address, INCR and WRAP) with 64 read and 64 write
  tags, 128-beat read and write buffers, per-ID response order, and rejection of
  unsupported bursts, out-of-range addresses and requests while disabled.
- Acceptance-order memory semantics: every read returns the latest write accepted before
  it. A hazard table of 128 tag entries and 8 migration entries parks and replays
  conflicting requests.
- Metadata cache of 2,048 entries (4 ways, write-back, 16 misses in flight, pinning).
- Zero pages: reads return zeros without a memory access, and the first write gives the
  page a frame through a zero-page fill, refused with SLVERR and an interrupt when no frame
  is free above the reserve.
- Space allocator with free stacks in DRAM for frames and five extent classes.
- AXI4 memory manager with 64 reads and 64 writes outstanding, two traffic classes, a
  bandwidth cap for migration traffic and 4 KB splitting.
- APB4 registers for layout, commands (INIT, FLUSH, ENABLE), pool status, 48-bit
  statistics, an error log of the first and last error, interrupts and the fatal state.
  The register header is `sw/bic_regs.h`.

Built and tested alone with testbenches of their own, not yet connected in `bic_top`: the
LZ4 decompressor (16 output bytes per cycle, two history contexts, full stream
validation), the LZ4 compressor (8 input bytes per cycle, banked hash table, raw
fallback) and the hotness and policy unit (candidate table, pipelined minimum search,
demotion scanner).

The interface is specified in `doc/interface.rst`, the units in
`doc/microarchitecture.rst`, the review findings in `doc/design_review.rst`, the Murphi
models in `doc/protocol_model.rst` and the proofs in `doc/formal.rst`.

## Running

```
make lint test elab mutants coverage formal
```

This is the test command that CI runs, after `.ci/run` has installed the packages it uses.
`make test` prints every measurement and ends with a line `N passed, N failed`. Tests
listed in `dv/tests/known_issues.txt` run and are reported without failing the target.
`make coverage` runs the top-level tests again on a coverage build and prints line and
branch coverage of `rtl/` per folder, and `make formal` runs the SymbiYosys proofs and the
same properties in Verilator. Outside CI, `make model` runs the Murphi models with rumur,
`make synth` synthesizes and times the design in the OpenROAD flow for ASAP7, and
`make pnr` runs the whole flow.

Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys, Icarus Verilog 13 and
Verible come with the machine image. liblz4 comes from Debian's `liblz4-dev` and rumur
from Debian's `rumur`.

## Layout

| folder | contents |
|---|---|
| rtl/ | design; file lists `bic.f` (the block), `lz4dec.f`, `lz4enc.f`, `policy.f` |
| dv/tb, dv/model | top-level testbench and C reference model |
| dv/unit | testbenches of the metadata cache, hazard table, LZ4 units and policy unit |
| dv/tests | test list, known issues, corpus generators |
| dv/protocol, dv/formal | Murphi models, SymbiYosys proofs |
| dv/mutants | table of planted faults |
| dv/coverage | coverage exclusions |
| doc/ | specification and design notes |
| syn/ | OpenROAD flow configuration and constraints |
| sw/ | register header |
| scripts/ | elaboration, timing, mutant and coverage scripts |

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| hot read hit, added latency over the DRAM model's 26 cycles | at most 6 | 6 | `make test` (perf_latency) |
| hot write hit, added latency | at most 6 | 6 | `make test` (perf_latency) |
| random 64 B hot reads and writes, 2,048 pages | at least 90% | 99.98% | `make test` (perf_hot_random) |
| random 64 B hot reads and writes, 4,096 pages | reported | 49.4% | `make test` (perf_hot_large) |
| compressor input rate, back-to-back pages of each corpus and of dense sequences | 8 B per cycle | 8.0 | `make test` (unit lz4_enc) |
| compressed size against liblz4 default, per corpus | at most 1.15 | 0.949 to 1.063 | `make test` (unit lz4_enc) |
| decompressor output rate, corpus blocks | 16 B per cycle | 13.4 to 14.2 | `make test` (unit lz4_dec) |
| decompressor output rate, 250 bare 4-byte matches | 16 B per cycle | 12.4 | `make test` (unit lz4_dec) |
| cold 64 B read, first data | at most 160 cycles | not measured | cold tier not in `bic_top` |
| setup slack at 320 MHz, slow corner, before placement | at least 0 | +1,132 ps | `make synth` |
| cells, flops, area of `bic_top` | reported | 385,383 cells, 56,474 flops, 69,737 um2 | `make synth` |
| planted faults killed | 30, at most two waived | 25 killed, 2 waived, 3 survive | `make mutants` |
| line coverage of `rtl/`, top-level tests | at least 90% | 93.6% | `make coverage` |
| branch coverage of `rtl/`, top-level tests | at least 90% | 89.2% | `make coverage` |
| bounded proofs, allocator to 16 cycles and per-ID order to 9 | pass | 4 of 4 tasks pass | `make formal` |

The synthesis figures come from `bic_top` as integrated before the last host port changes
(the first-beat write prefetch and the fatal-state responses) and without the LZ4 and
policy units, with every RAM over 4,096 bits on ASAP7 macros (8 fakeram_256x128, 12
fakeram_512x8, 21 fakeregfile_128x64). They were taken before placement on data pins only.

The decompressor rate counts every cycle from the last input beat to the last output
line, including about 8 cycles of pipeline start-up per block. Its window produces 16
bytes per cycle in steady state.

## Known issues

- The cold tier is not yet in `bic_top`. The LZ4 decompressor, the LZ4 compressor and the
  policy unit are built and pass their own testbenches, but cold reads, promotion,
  demotion and policy migrations are not connected, and an access to a cold page is
  answered with SLVERR (cause `META`). The cold-read latency target is therefore not
  measured.
- A block made only of 4-byte matches decodes at 12.4 bytes per cycle, 131.0 cycles from
  job submission to the last line in the unit testbench, because two of its matches often
  need the same history bank on both read ports.
- The decompressor was synthesized alone (`make synth` on its own file list) before
  `i_promo_urgent` was registered. Before placement its worst setup path ran from that
  input through the window planner at -52 ps, and with the input timed as a register
  output the worst slack was +61 ps, from the parser position to its read beat counter.
  The current decompressor RTL has not been synthesized.
- Timing has been checked only before placement, on a tree older than the last host port
  changes, and without the LZ4 and policy units. The narrowest margins are the
  combinational path from the AR inputs to `o_host_arready` and into the hazard table, and
  the tag compare and victim choice in stage 2 of the metadata cache.
- After reset from unknown state, the synthesized netlist drives every VALID, READY and
  `o_irq` known, but `o_host_rlast` and `o_mem_wlast` stay unknown while their VALID is low,
  because they come from payload flops without reset.
- Three planted faults survive their tests (M08 in the allocator's refill selection, M12 in
  the migration engine's operation arbitration, M23 in the write prefetch hint), each
  listed with its reason in `dv/mutants/survivors.txt`. M27 and M28 act only on the
  migration traffic class, which has no source in this build, and are waived.
- The bounded proofs reach 16 cycles for the allocator and 9 for per-ID order, and an
  unbounded allocator proof did not close in 23 minutes.
- A pipeline error record that waits in the record backlog during a sustained error storm
  can carry the AXI ID of the tag's next owner.
- The request pipeline stops intake while a live request is 126 loads old, so a request
  parked on a very slow migration throttles intake until it completes.
- The metadata cache has no proof of forward progress when three ways of a set are pinned
  and misses to that set keep evicting fresh fills. The random tests always progressed.
- A request that parks in stage 2 and later replays updates its page's hotness twice, and
  the 8-bit epoch stamp wraps after 256 epochs.
- In the fatal state, up to three R beats and one B already queued at the host port are
  sent as they were, and requests already past the pipeline get SLVERR without an error
  record of their own.
- The gate-level check of the synthesized netlist and the layout (`make pnr`) have not
  been run.
- Branch coverage of `rtl/` is 89.2% against 90%, and `rtl/alloc`, the branches of
  `rtl/mem` and the lines of `rtl/migrate` miss 90%, mostly in paths that only the cold
  tier uses. The LZ4 and policy units are not measured until they are in `bic_top`.
- The testbench has no cover points of the test plan yet, so user coverage is not
  collected.
