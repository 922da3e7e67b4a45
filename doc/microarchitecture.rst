Butternut-IMC microarchitecture
===============================

``bic_top`` holds the host port, the metadata cache, the tiering units, the memory port and
the register block. The tiering units are placed in one wrapper, ``bic_tier``, and are the
hotness and policy unit, the migration engine with its copy unit, the space allocator, the
LZ4 decompressor and the LZ4 compressor. The wrapper holds no logic of its own apart from
combining the idle and statistics outputs of its units. Shared types, field layouts and
widths are in ``bic_pkg``.

Request pipeline
----------------

Every host request takes a tag at acceptance and enters one intake queue in acceptance
order. The request pipeline in ``bic_host_pipe`` takes one operation per cycle from three
sources, highest first: replays from the hazard table, metadata operations of the
migration engine, and the intake queue. It has three stages. The source choice and the
operation loaded into stage 1 are in ``bic_host_pipe_load``, the stage 3 decision and the
memory dispatch in ``bic_host_pipe_decide``, and the error records of the pipeline in
``bic_host_pipe_log``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Host port
     - Metadata cache
   * - 1
     - hazard compare of page, line range, direction and age against the 128 tag entries
       and the 8 migration entries, registered as conflict and page-match vectors
     - tag RAM read
   * - 2
     - park target chosen, conflicting requests parked
     - way select, entry RAM read (or write for a migration commit), hotness read
   * - 3
     - decision, slot claim, dispatch to the memory port or the cold read unit
     - response, hotness update, miss allocation

A table entry is written as its operation enters stage 1, so the stage 1 compare covers
the operations in stages 2 and 3 without extra paths. A request counts as issued from the
cycle it leaves stage 1. Stage 3 compares the page against every migration slot again,
including a slot claimed in the previous cycle, and parks on a match instead of claiming.

The hot-hit path is timed as follows. The host AR handshake is cycle 0, stage 1 is cycle 1,
stage 3 drives the memory port request in cycle 3, and the memory port drives AR from its
output register in cycle 4. The read data broadcast of the memory port is registered once,
and the host port moves a beat from that register to its R output register in the next
cycle, so read data reaches the host two cycles after the memory returns it. A hot write
follows the same path to the memory AW in cycle 4. While the W stream is idle, the write
buffer keeps the first beat of a write that has not been granted yet in its output
register, so when that write is granted its first W beat leaves together with its AW. The
held beat belongs to the host write in pipeline stage 2, because that write is granted in
the next cycle. With no beat held, the buffer reads at the write tag that stage 3 or its
dispatch queue offers to the memory port, and a write granted then sends its first W beat
one cycle after its AW. Writes queued back to back each reach W three cycles after
acceptance.
The memory port takes such a beat whenever no granted burst waits for data, even while
its W output register still holds the previous beat. A memory B moves from the memory port's broadcast register to the host B output
register in the next cycle, two cycles after the memory B.

A host request sets the count flag of its cache lookup until one lookup hits, and a hit
counts even when stage 2 parks the request, so every accepted request updates its page's
hotness exactly once. Each counted hit is reported on ``o_hot_*`` one cycle after stage 3.
The host ID of a tag is read from the front end in stage 1 and kept with the tag, so an
error record that waits in the pipeline's backlog carries its own request's ID after the
front end has given the tag to a new request.

Cold reads
~~~~~~~~~~

A read that finds a cold page in stage 3 is handed to ``bic_host_cold``. This includes a
page under promotion, whose extent stays valid until the commit. Stage 3 writes the extent
pointer, the block lengths and the line range into a record indexed by the read tag and
queues the tag. The job sequencer takes the tags in order, reads the record and issues one
decoder job per 1 KB block that the burst covers, from the block of ``line_lo`` upwards. A
register stage adds the lengths of the earlier blocks before the job address is formed. At
most eight cold reads are open between the sequencer and the end of their last job.

Stage 3 also reports every cold read to the front end. A cold read of at most 16 beats
gives its read buffer block back there when every older open read of its ID was queued
before it, which ``bic_host_axi_order`` tracks with one chain bit per tag. The sequencer
asks the front end for a block for the read at its head before it takes that read, and
this request goes ahead of AR. AR never takes the top 16 beats of the buffer. The
sequencer takes other blocks only while no read on AR waits for one, and takes the top 16
beats whenever they are empty. This cannot deadlock, because every read that holds those
16 beats has all older reads of its ID already started with space of their own, so it is
decoded and answered in bounded time and the read at the head of the sequencer then gets
them.

Host jobs complete in the order they were issued, so every decoded line and completion of
the host class belongs to the oldest open read. A line inside the read's line range enters
a line queue, and a line outside it is dropped. The queue is a 1R1W RAM of 32 lines, the
decoder's host credits, plus eight end markers. One credit goes back to the decoder for
each dropped line and for each line that leaves the queue. The completion of the last job
of a read adds an end marker that carries the read's error state.

The queue drains into the read buffer in every cycle without a host memory beat, through
the same write port and at the same slot (base plus page line minus ``line_lo``) as a hot
beat. Decoded lines reach the front end as read beats whose context has its top bit set.
The end marker marks the read as arrived, or as an error completion with zero data, and is
its access done in the hazard table. The front end starts a cold burst on R only after its
end marker, so a slow decode never holds R while another ID is ready, and per-ID order
follows the same tag chain as for hot reads. A read with a failed job is answered with
SLVERR on every beat and logged once at the address of ``line_lo``, with cause ``STREAM``,
or ``HOST_MEM`` when the fetch of the block returned a memory error.

Parking and replay
~~~~~~~~~~~~~~~~~~

A parked request waits on exactly one event: another tag reaching access done, a metadata
fill, a migration slot release, or a retry wake from the cache or the migration engine.
Every park checks whether its event fires in the same cycle, so no wake-up is lost.
Requests woken by one event are replayed oldest first through a two-level age selection.
Same-line order does not depend on that choice, because every replay repeats the age-based
compare against every entry that is not access done, parked entries included.

The age is a 16-bit sequence number taken at intake and compared modulo its range. The
intake stop subtracts only the top four bits of each live request's number from those of
the next number and stops loads when the difference reaches seven. For a request numbered
s this happens 28,672 minus (s modulo 4,096) loads later, so between 24,577 and 28,672
later loads. The stop is registered, so one more load can follow it. A live request is
then at most 28,673 loads behind, below half the range of 32,768, and the compare never
mistakes an old entry for a young one.

The width is set by requests that wait on a migration. A write to a compressed page parks
on the promotion it starts, and a promotion whose extent fetches are slow can take tens of
thousands of cycles, while hot requests to other pages keep loading at up to one per
cycle. They need nothing the parked write holds, so the range should outlast the
promotion. With 14 bits, a write parked for about 16,600 cycles in
``parked_migration_throughput`` stopped intake after 6,145 later loads, and no host request
was taken for 9,269 cycles. With 16 bits a request can wait 24,577 cycles at the full load
rate before intake stops. That covers the specified wait of a write on a promotion with up
to 12 migrations or host writes ahead of it (23,600 cycles), though not the 128,000 cycles
of the worst case of seven migrations and 63 writes.

The two extra bits cost 294 flops (128 entries, 16 group winners of the replay pick, the
pick, the next number and the stage 1 copy). They add no carry level to the compares of
the replay pick, because the sign of a 16-bit difference takes the same four levels of a
prefix tree as a 14-bit one. The depth was reasoned from the RTL and not measured. A run
of Yosys ``synth -noabc`` on ``bic_host_pipe`` alone, outside the make targets, counted 294
more flop bits and 3,234 more generic cells at 16 bits (98,691 against 95,457).
Relative compares against the oldest live request would not help, because the stop is
already bounded by the oldest live request alone, which here is the parked write itself.

Access done is the point at which the memory access of a request has finished: the last
read beat delivered by the memory port, the end marker of a cold read, the memory B of a
write, or the stage 3 completion of a zero read or an error. Replays and the commit drain wait for access done only, never
for a response, because responses wait on per-ID order.

Migration entries
~~~~~~~~~~~~~~~~~

Each of the eight migration slots has an entry in the hazard table with its page and a
member set. When the slot becomes visible, the member set is every issued request of the
page that is not access done, taken from the stage 1 page-match vector of the claiming
operation and from direct compares for the operations in stages 1 and 2. Later requests
of the page join the set as they leave stage 1. The migration engine sees the set empty on
``quiet``. While the engine raises ``drain`` for the slot, new requests to the page park on
the slot. A release wakes them, either to replay or to complete with SLVERR.

The page protocol models settled the following rules, which the design follows.

* A request that conflicts with several older requests may park on any one of them,
  because its replay repeats the compare.
* A parked request is ready to replay in any cycle in which its target is access done or
  its slot has been released, checked against the target's state, so a park and a
  completion in one cycle cannot miss each other.
* Stage 3 decides from its own slot compare. A write to a page under a zero-page fill or a
  promotion parks on it, a write to a page under demotion goes to the frame and abandons
  the demotion, a read uses the old location, and a policy admission that finds a slot for
  its page is dropped.
* A demotion reads its frame only when the slot's member set is empty, so every write to
  the page issued before the slot became visible reaches memory first.
* The commit drain is complete when no request of the page is in stage 2 or 3 or has a
  memory access outstanding. Queued, parked and ready requests do not count.
* The old location of a migration is freed at commit, or at the B of its last write if a
  copy write is still outstanding. An abandoned demotion issues no further copy operations
  and frees its extent after the B of its last extent write.
* A demotion that finds an all-zero frame writes no extent and commits a zero page.

Host AXI front end
------------------

``bic_host_axi`` takes AW into a four-entry queue before its W data, and takes W beats for
the write at the head of that queue. The write and read buffers (128 beats each) are
handed out in aligned blocks of the next power of two at or above the beat count, from a
free bitmap whose lowest and highest free block of every size are registered each cycle.
The top 16 beats of the read buffer are kept for cold reads (see Cold reads).
Blocks are freed out of order, so a parked request never blocks the others. Per-ID order
is kept by linking each new tag to the youngest busy tag of the same ID at acceptance. Both
halves take their free tag, this chain, the ID of each tag and the round-robin choice of the
next response from one ``bic_host_axi_order`` instance each. The request checks, the buffer
block allocator and the block type and masks are shared by the two halves as well. A
hot read beat that arrives for the tag at the head of R goes straight from the memory
port's broadcast register to the R output register. Rejected requests take a tag for
ordering but no buffer space, and their beats are generated or discarded on the fly.

AR READY is a register. A request taken on AR goes straight into the read half in the same
cycle when the read half can take it, so the hot-hit latency is unchanged. Otherwise it is
kept in a held register with the value of ``CTRL.ENABLE`` at its handshake, and AR READY
stays low until the read half has taken it. The register is loaded only when a read tag
is certain to be free, because AR READY also counts the reads that are open at the port
against the 64 tags and the four reads released early. The held read may be waiting for
read buffer space, which only R progress frees, so it does not stop W. A write to another
page is accepted as usual. The last beat of a write to the same page is taken and the
write is deferred until the read has gone in, and AR stays low while a write is deferred,
so acceptance order is the order of the handshakes.

AWREADY is the ready register of the AW queue. WREADY is a register as well, set for the
next cycle when an AW will be at the queue head, no write is deferred and the W hold
register is empty. A beat that the head can take goes past the hold register, so a write is
accepted in the cycle of its last W handshake and the hot-hit latency is unchanged. A beat
that the head cannot take at once, for lack of a buffer block, a write tag or intake room,
is kept in the hold register with the value of ``CTRL.ENABLE`` at its handshake, and WREADY
falls. A read taken on AR while a last beat waits there is younger than that write, and the
write is not deferred for it. When the read is to the same page, it goes to the held
register and stays there until the beat is taken, so it is placed after the write. A read
of another page goes into the read half at once, because the two can meet only through
data of one page. The exception is a write that will be rejected, which holds back every
later read, so that the error log keeps acceptance order. A write waits there for a write
tag when BREADY is held low, and reads then keep their full rate (``perf_write_tags_full``).

The write data path toward the memory port (grant queue, first-beat prefetch and output
queue) is in ``bic_host_axi_stream``. The pipeline names its stage 2
write to the stream (``o_next_write_valid``, ``o_next_write_tag``). A beat held for
another write is replaced by that write's beat, and a grant for the replaced write in the
same cycle takes its beat at once or else streams the burst from its first beat. A held beat
is offered to the memory port only in the cycle of a grant with its own tag, so a beat left
behind by a write that parks or fails is dropped when its tag is released.

Metadata cache
--------------

``bic_meta_cache`` holds 2,048 entries in 512 sets of 4 ways. Entries and tags are in
one-port RAMs, one per way, because the macros have no write mask. Hotness fields are in a
separate 1R1W array with a bypass for back-to-back updates of one set. Valid, dirty and pin
bits are flops. The bad flag of an entry is kept beside its tag, and the pending ways of a
set are found by comparing the set with the 16 miss registers. A miss invalidates its
victim, records the victim way in its miss register, writes back a dirty victim as one beat
with a 16-byte strobe, and reads the 64-byte line that holds the entry once any write-back
of the same page has its B. Entries are validated when they are filled, so validation is
never on the stage 3 path. Fills and tag writes use bubbles that the cache requests on
``hold``. The stage 1 and stage 2 registers are in ``bic_meta_cache``. The tag, entry and
hotness arrays and the valid, dirty and pin flops are in ``bic_meta_store``, which also
checks the pin limits of every set that stage 2 writes. The stage 2 decision, the victim
choice and the stage 3 response are in ``bic_meta_decide``, and the FLUSH walk over the
sets is in ``bic_meta_flush``. The victim choice of stage 2 masks the way that stage 3 pins
in the same cycle when both work on one set, because that pin is not yet in the flops.

A host miss that finds no way to take records its page in the reservation register of
``bic_meta_decide`` when that register is free. While it is held, stage 2 refuses every
other page an allocation or a pin in that set. A host hit on the page or a failed fill of
it clears the register and sends a retry wake. Without the register a replay woken by an
unpin or a fill reached stage 2 several cycles after newer requests, which took the freed
way first, so the oldest miss of a contested set could wait without bound.

The same replay delay applies to miss registers and write-back slots, which misses of
every set share. While the register is held, stage 2 lets another page allocate only when
``bic_meta_mshr`` reports a second free register (``o_spare_ok``), and take a dirty victim
only when two write-back slots are free. The cleaning walk of ``bic_meta_flush`` then starts
a step only while three slots are free, because it checks the count in stage 1 and two of
its steps can be in flight. In the fatal state the host pipeline answers a request in stage
3 whatever the lookup returned, so a host op of the reserved page in stage 3 also clears
the register. Stage 3 is used rather than stage 2 because the fatal state can begin
between the two.

The wait bounds of the specification are checked by a simulation assertion in
``bic_meta_decide``. It counts from the first unpin in the reserved set, or from the
reservation when stage 2 saw no pinned way in the set (stage 3 pins included), until the
register clears. Simulation counters in ``bic_meta_cache`` keep the age of every metadata
read (by miss register) and write-back (by slot) from its first request cycle at the cache's
memory ports to its response. A wait is not checked once one of them passes 256 cycles
(``i_memory_late``), or once stage 3 answers a host op of another page with a retry, or
with a hit of a zero or cold page that a write does not pin, outside the fatal state. Two
further assertions check that an allocation by another page while the register is held
leaves a miss register and a write-back slot free in the next cycle.

The 2,048-cycle figure comes from this sum after an unpin. The wake and the first replay
take a few cycles, and requests accepted earlier are replayed ahead of the reserved page at
most twice each (before their fill and after it), which is 254 replays, plus one bubble per
fill and one cleaning bubble in 16, about 420 cycles. The reserved page's read waits for up
to two write-backs of its own entry (a cleaning write-back and the eviction, 2 x 272), is
issued within 16 cycles and answered within 256, and its fill waits behind at most 15
others. That is about 1,300 cycles. A reservation made with no pin in the set first waits
for a pending way's fill or a write-back slot, up to about 850 cycles by the same terms,
which gives about 2,150 against 4,096.

Each hotness field also holds a written flag, which every host write hit sets (a replay
that is not counted too, which also dirties the entry) and a fill or a migration commit
clears. The entry RAM cannot be written in the cycle of a host hit, so
stage 3 and the write-back path present ``MIG`` incompressible as none while the flag is
set.

While the policy's demotion scanner is active (``i_clean``), ``bic_meta_flush`` also runs a
cleaning walk. It takes a stage 1 slot in a cycle without a request, or in a hold cycle
without a fill, and injects the same flush step that FLUSH uses, which writes back one
dirty way and clears its dirty bit but leaves it valid. A set without dirty ways is passed
in any cycle. Host lookups at one per cycle leave no such slot, so after 15 cycles without
one the walk raises hold for a single cycle. Without that bubble an entry dirtied under
full-rate traffic never reached DRAM, and the scanner never saw its page. The walk wraps
over the sets and starts a step only while two write-back slots are free, because the op
in stage 2 may take one for a dirty victim. An entry cleaned this way can be dirtied and written back again before the
first write has its B. ``bic_meta_wb`` therefore records, for each slot, the older slots of
the same page and holds its request until all of them have their B, because the memory
port may reorder two writes to one address. A slot waiting this way is busy, so the
block is not idle and INIT or FLUSH is refused until the last write-back has its B.

Memory port
-----------

``bic_mem_port`` arbitrates one AR and one AW per cycle. Requests are not registered on
entry: arbitration feeds a skid buffer whose output register drives the channel. The host
class always goes first, and round robin applies within a class. The migration class is
limited by a token bucket of 128 tokens, except while the cap is zero. Each direction has 64 IDs with registered lowest
and highest free IDs. A request that crosses a 4 KB DRAM boundary takes two IDs and goes
out as two bursts, and its sources see one request. The arbiter, the ID pool, the second
part of a split request, the per-ID table and the address channel's skid buffer are in
``bic_mem_split``, which both directions use. W beats follow AW order through a queue of granted sources. The R and B
inputs only address the ID table and load the broadcast registers, so no memory input
reaches an output in the same cycle. ``o_mem_wlast`` is masked with ``o_mem_wvalid``
because the W payload registers have no reset.

.. list-table::
   :header-rows: 1

   * - Read source
     - Write source
     - Class
   * - host port (hot reads)
     - host port (hot writes)
     - host
   * - metadata cache (fills)
     - metadata cache (write-backs)
     - host
   * - allocator (stack refills)
     - allocator (stack spills)
     - host
   * - decoder host class (cold reads)
     - migration engine (zero-page fill)
     - host
   * - decoder promotion class (promotion fetches)
     - copy unit (promoted frames)
     - host when the promotion is host class or urgent, else migration
   * - compressor (frame reads)
     - copy unit (demotion extents)
     - host while the cap is zero, else migration (extent writes follow the slot's class)
   * - policy unit (scanner)
     - register block (INIT clear)
     - migration, host

Space allocator
---------------

``bic_alloc`` has one pool unit per pool. Each caches 32 free pointers in flops as two
rows of 16, one DRAM stack line per row. Stack position ``i`` is held in row
``(i / 16) mod 2`` at item ``i mod 16``. A refill writes into one row, a spill reads one row,
and an allocation reads the top item through a row select and a 16:1 item select. Every
slot decodes its own write enable from the free and refill commands. A pool spills a line
at 24 cached pointers and refills below 8. Each pool has one line operation in flight, and
a spill holds the pool until its B, so a refill can never read a line before its spill has
landed. Items never allocated come from a bump index. A refused request is answered in the
next cycle without a pointer. Only refusals of zero-page fills and write-triggered promotions
are counted in statistics counter 14, because the others depend on the policy's timing.

Migration engine
----------------

``bic_migrate`` holds eight slots, each a state machine in ``bic_migrate_slot``. The slots
share seven ports toward the other units (allocation, zero-fill write, metadata operation,
free, promotion jobs, compressor jobs and staging commands). Each port is a
``bic_migrate_port``, a round-robin arbiter feeding an output register that is reloaded
only once its request has been taken. A slot makes at most one request at a time apart
from its frees, and waits for the answer of each before its next phase. Allocator
responses return in request order and are matched to slots through a queue of slot
numbers. Releases go out through their own arbiter in the cycle they are requested.
``bic_migrate_ports`` holds the seven ports, the zero data of fills, the release arbiter,
the error record and the statistics register, and ``bic_migrate_dec`` turns a promotion
into its copy start and decoder jobs. The requests and payloads of a slot are decoded from
its phase and state in ``bic_migrate_request``.

The pipeline claims zero-page fills and write-triggered promotions in the lowest free slot
that the engine offers, so their allocations follow claim order. Policy offers are admitted
into another free slot, the last one counted from a start that advances every cycle, one per
cycle and alternating between promotions and demotions, and only while more than two slots
are free, so the last two always remain for host writes. Admission also needs ENABLE, no
fatal state and a nonzero bandwidth cap. The slot for policy offers is never the slot
offered to the pipeline in the same cycle, so the two never claim one slot.

.. list-table::
   :header-rows: 1

   * - Phase
     - Zero-page fill
     - Promotion
     - Demotion
   * - pin
     - (claimed pinned)
     - policy offers only: ``OP_MIG_PIN``, the page must still be cold
     - ``OP_MIG_PIN``, the page must be hot with migration state none
   * - alloc
     - frame, ``ALLOC_ZFILL``
     - frame, ``ALLOC_HOST`` or ``ALLOC_POLICY``
     - 3 KB token, ``ALLOC_EXTENT``
   * - copy
     - 64 zero beats, up to their B
     - copy start and four decoder jobs, up to the copy unit's done
     - wait for the member set to empty, compress, take an extent, stage, up to the
       staging done
   * - commit
     - hot, the new frame
     - hot, the new frame, then free the extent
     - cold (or zero, or hot and incompressible), then free the frame

Every kind drains before its commit: ``drain`` is raised, and the commit is sent once
``quiet`` has been seen a cycle after. The commit is one ``OP_MIG_WRITE`` of the whole
entry. The cache keeps its own hotness fields, so the hot count and epoch of the entry
survive the commit. Frees follow the commit or the unpin, and the slot is released last.

A pin that misses in the metadata cache or finds no MSHR is sent again at the next tick of
a 16-cycle counter, so a policy admission never floods the pipeline, whose migration
operations go ahead of the intake queue. A pin that is refused, or that finds the page in
the wrong tier, ends the offer without a migration. A policy promotion is answered with a
done whose ok bit says whether it was committed.

Promotion
~~~~~~~~~

A promotion keeps the entry's extent, class and lengths from the claim or the pin. Its
promotion-port request is held in the port register while ``bic_migrate_dec`` sends the
copy start and then the four decoder jobs. The critical block (the block of the claiming
write's first line, block 0 for a policy promotion) goes first, then the others in
ascending order modulo four. A job's address is the extent address plus the lengths of the
blocks before it. A copy done that is not ok aborts the promotion: the slot unpins, frees
its new frame (the copy unit has already seen the B of every frame write) and releases with
the copy's cause, so parked writes complete with SLVERR.

Demotion
~~~~~~~~

The scanner reads entries from DRAM. While it runs (``o_scan_active`` of the policy
unit), the metadata cache cleans its dirty entries in free pipeline cycles, so a page
whose entry is dirty in the cache is offered once its set has been cleaned and the
scanner reaches its line again. A demotion waits until the member set of its slot is empty without raising ``drain``, so
every write accepted before the slot became visible has reached the frame, and then sends
the frame to the compressor with the slot as tag. The result decides the rest.

.. list-table::
   :header-rows: 1

   * - Result
     - Extent
     - Staging command
     - Commit
   * - all zero
     - token returned
     - zero lines (release only)
     - zero page, frame freed
   * - over 3 KB
     - token returned
     - zero lines
     - hot, same frame, migration state incompressible
   * - fits a class below 3 KB
     - exact class if free and the token returned, else the token's extent
     - ``ceil(sum / 64)`` lines
     - cold, frame freed
   * - fits 3 KB only
     - the token's extent
     - ``ceil(sum / 64)`` lines
     - cold, frame freed

A host write to the page (``i_host_write``) abandons the demotion in any phase before its
commit. Nothing more is issued. A compressor job already sent is waited for, its staging
slot is released with a zero-line command, and an extent write already sent is waited for
through its staging done. The extent and the token are freed only then, the page stays
hot, and the release counts ``STAT_ABORT_WRITE``. A memory error on the frame read or on an
extent write aborts the same way with cause ``MIG_MEM``.

Traffic class
~~~~~~~~~~~~~

A slot's traffic is host class when the slot is a zero-page fill or a write-triggered
promotion, when the pipeline has reported a host write on it, or when the bandwidth cap is
zero. Otherwise it is migration class. The copy unit samples the per-slot class for each
write it issues, and the compressor's frame reads follow the cap alone, because a host
write ends a demotion. A promotion that a host write waits on is urgent: its decoder jobs
carry the urgent flag, and ``o_dec_urgent`` is raised while it is in its copy phase, so
the decoder puts it ahead of host jobs after a fixed number of them and fetches its blocks
in the host class. A cap of zero alone does not make a promotion urgent.

Errors and statistics
~~~~~~~~~~~~~~~~~~~~~

A slot released with a cause other than none is logged once, with the page address and the
slot as ID. Allocation refusals of host kinds release with ``ALLOC`` and of policy kinds
with no cause, so a write parked on a policy promotion replays and claims its own. The
engine counts committed fills, promotions and demotions (an incompressible result is not
a demotion), demotions abandoned by a host write, and migrations aborted by ``MIG_MEM`` or
``STREAM``.

Register block
--------------

``bic_csr`` decodes APB with no wait state and registers the read data. The INIT clear
engine writes the metadata region in bursts of up to 64 beats that never cross 4 KB. The
error log and the 48-bit statistics counters are in ``bic_csr_log``, and the INIT and FLUSH
commands with the layout checks and ``STATUS`` are in ``bic_csr_cmd``.

Migration copy unit
-------------------

``bic_mig_copy`` carries migration data between the LZ4 units and memory. Its promotion
half takes decoder lines of the promotion class into a buffer of two 1 KB blocks, a 32-line
``bic_ram_1r1w``. A block takes the lower free half of the buffer at its first line. When
its completion is good, the block is queued and written as one 16-beat burst to
``frame x 512 + block x 1024``. A failed block is dropped. A line slot is returned to the
decoder when its line is read out of the buffer toward memory, and the lines of a dropped
block are returned when its completion arrives, one credit pulse per cycle. Because a job
starts only on 16 credits, a new block always finds a free half.

Each promotion slot counts its completions and its frame writes that still wait for a B,
and keeps its first error: ``STREAM`` for a failed stream check, ``MIG_MEM`` for a fetch
error or an error B. Good blocks of a slot that has already failed are dropped as well. A
slot reports once, after four completions and the B of every write it issued. Slots that
become ready together report one per cycle, lowest slot first.

The demotion half takes one stage command at a time. It reads the staging lines in order,
one per cycle, and writes them as one burst of ``lines`` beats to ``ptr x 512``, which the
memory port splits at 4 KB. The staging slot is released in the cycle after its last line
is read, and the report follows the B. A zero-line command releases and reports at once.
The next command is accepted when the previous one has read its last line and had its
request granted, so only its B is still outstanding.

Both halves drive W straight from the output register of the RAM they read. The next line
is read in the cycle the current beat leaves, so a burst moves at one beat per cycle with
no buffer of its own. Every write carries the migration slot as ``ctx``. The traffic class
is taken from ``i_host_cls`` of the slot in the first cycle of a request and held while it
waits, because the memory port requires a waiting request to stay unchanged. Migration
beats are counted by the memory port.

Reset timing
------------

The reset reaches the logic only through the synchronous clear of flops. No handshake,
enable or READY term reads ``i_rst_n``. In the first cycle with ``i_rst_n`` low the flops
still hold their state, so a handshake inside the block can complete in that cycle, but the
edge that samples the reset clears every valid bit, count, pointer and token that the
handshake changed. What it writes elsewhere has no reset and is written again before it is
read, for example the ID table of the memory port, a row of an allocator pointer cache and
the command registers of the copy unit. From that edge on, the handshakes of the memory
port, allocator, metadata cache and copy unit stay idle, because their own registers hold
READY low or, in the allocator, the VALID registers of its requests are clear. Every output
of the block comes from registers, so the reset behaviour at the ports does not depend on
this.

ASAP7 has no flop with a synchronous clear, so synthesis folds the clear into the logic in
front of each flop, and abc buffers the reset with a fanout of about 10. Before placement
the reset port drives its net as an ideal input with no wire. ``scripts/synth_timing.tcl``
gives that net the delay and leaf slew of a reset tree over the whole block at the slow
corner (``RESET_TREE_DELAY`` and ``RESET_TREE_SLEW`` in ``syn/config.mk``), added to the
625 ps input delay. No path from the reset port is left out. Each unit layout times its own
reset port as data with the same input delay and builds its own tree after placement, so
the distribution of the reset between layouts is covered only by this estimate.

The estimate assumes a tree to every one of the 87,760 flops of the block, on a die of about
585 um a side (136,541 um2 of cells at 40 % utilization). Its longest branch runs about
880 um, from a port in the middle of one edge to a far corner. Repeated every 100 um with
``BUFx12f_ASAP7_75t_R``, a segment takes about 51 ps in the buffer and 26 ps in the wire,
with the platform's signal wire RC of 32 ohm and 0.17 fF per um. That gives about 680 ps for
the branch. Three levels of ``BUFx4f_ASAP7_75t_R`` with a fanout of 10 near the flops add
about 52 ps each. The sum of about 840 ps is rounded up to 900 ps. A buffer of the last
level, driving ten gates and 30 um of wire, gives about 46 ps of slew, rounded up to 50 ps.
The buffers that abc already placed on the reset are timed on top of the estimate.

The memory port was synthesized alone (``make synth DESIGN_NAME=bic_mem_port``) flat and
with ``SYNTH_HIERARCHICAL=1``, and timed at the slow corner before placement. Its worst
reset path ends at the token count of the bandwidth cap in the flat run and at a done bit
of the write ID table in the hierarchical run, where the reset port drives 47 pins directly.

.. list-table::
   :header-rows: 1

   * - Setup slack (ps)
     - Flat
     - Hierarchical
   * - worst path from the reset port
     - 1,350.1
     - 1,331.0
   * - the same, with the reset as an ideal input and no tree estimate
     - 2,268.4
     - not run
   * - worst path of any kind
     - 1,118.1
     - 926.8

Size by unit
------------

The table gives the ASAP7 cells, flops and RAM macros of each unit of ``bic_top``, with
everything below it, and the worst setup slack at the unit's flops, macros and outputs. It
is printed by ``make synth SYNTH_HIERARCHICAL=1`` after synthesis, at the slow corner
before placement, with the reset paths timed against the estimated reset tree. A cell is
counted in the unit whose instance name it carries, below ``bic_top`` or below
``bic_tier``. The combinational cells of the host port, decompressor, compressor and copy
unit wrappers are flattened into ``bic_top`` and lose their names, so the top-level row
holds them along with the glue of ``bic_top``. ``make size`` gives a similar split in
generic gates, without technology mapping. The block's area is 136,541 um2, and no path has
less than 300 ps of setup slack. The worst path (+462.4 ps) runs from the read pointer of
the host write address queue through the write engine's buffer allocator to the slot
members of the host pipeline. The worst reset path (+1,162.7 ps) ends at a pin flop of the
metadata store.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Cells
     - Flops
     - Macros
     - Setup slack (ps)
   * - host port
     - ``bic_host_port``
     - 192,186
     - 27,026
     - 30
     - 462.4
   * - metadata cache
     - ``bic_meta_cache``
     - 108,358
     - 15,525
     - 28
     - 1,162.7
   * - space allocator
     - ``bic_alloc``
     - 65,951
     - 7,071
     - 0
     - 1,354.1
   * - memory port
     - ``bic_mem_port``
     - 40,657
     - 6,342
     - 0
     - 1,211.5
   * - register block
     - ``bic_csr``
     - 22,682
     - 2,719
     - 0
     - 1,028.1
   * - migration engine
     - ``bic_migrate``
     - 27,939
     - 2,171
     - 0
     - 747.0
   * - copy unit
     - ``bic_mig_copy``
     - 2,151
     - 454
     - 12
     - 1,307.9
   * - policy unit
     - ``bic_policy``
     - 54,141
     - 7,675
     - 0
     - 1,286.1
   * - LZ4 decompressor
     - ``bic_lz4_dec``
     - 174,750
     - 12,767
     - 52
     - 517.7
   * - LZ4 compressor
     - ``bic_lz4_enc``
     - 94,996
     - 6,010
     - 52
     - 1,180.9
   * - top-level logic
     - ``bic_top``
     - 1,846
     - 0
     - 0
     - 2,180.5
   * - whole block
     - ``bic_top``
     - 785,657
     - 87,760
     - 174
     - 462.4

The block uses 174 macros. The decompressor's history banks are on macros although each
holds only 1,024 bits, and every other array on a macro is over 4,096 bits.

.. list-table::
   :header-rows: 1

   * - Array
     - Macro
     - Count
   * - host read and write buffers
     - ``fakeregfile_128x64``
     - 17
   * - host cold read queue and records
     - ``fakeregfile_64x64``
     - 11
   * - hazard table request field copies
     - ``fakeregfile_128x64``
     - 2
   * - metadata cache entries
     - ``fakeram_256x128``
     - 8
   * - metadata cache tags
     - ``fakeram_512x8``
     - 12
   * - metadata cache hotness fields
     - ``fakeregfile_128x64``
     - 8
   * - decompressor host input buffer
     - ``fakeregfile_64x64``
     - 8
   * - decompressor promotion input buffer
     - ``fakeregfile_32x46``
     - 12
   * - decompressor history banks
     - ``fakeregfile_32x46``
     - 32
   * - compressor block buffer
     - ``fakeregfile_32x46``
     - 36
   * - compressor hash banks
     - ``fakeregfile_128x64``
     - 8
   * - compressor staging buffer
     - ``fakeregfile_128x64``
     - 8
   * - copy unit promotion buffer
     - ``fakeregfile_32x46``
     - 12

The decompressor holds its two 1 KB history contexts in 32 ``fakeregfile_32x46`` macros
(see the LZ4 decompressor section). Held in flops, once for each of its two read ports, as
32 banks of 1,024 bits, they took 179,104 cells and 33,024 flops in a run of ``make synth
SYNTH_HIERARCHICAL=1`` in which the decompressor had 352,071 cells, 45,552 flops and 20
macros, and the worst path of the block had +131.3 ps from the read pointer of a context's
block information queue to the read position of its run queue. With the macros the
decompressor has 174,750 cells and 12,767 flops and the block 785,657 cells, and the worst
path of the decompressor has +517.7 ps (see Size by unit). Yosys generic synthesis of the decompressor
alone (``read_slang`` of ``rtl/lz4dec.f`` with ``SYNTHESIS`` defined and the macros as
black boxes, then ``proc``, ``flatten``, ``opt -fast``, ``memory``, ``techmap`` and ``stat``) gave the figures below.
Yosys merges the two port copies of the flop history, because both are written alike, so
the flop bits fall by about 16,000 here rather than 33,000.

.. list-table::
   :header-rows: 1

   * - Tree
     - Generic cells
     - Flop bits
     - Macros
   * - history in flops
     - 489,344
     - 29,183
     - 20
   * - history in macros
     - 436,384
     - 12,607
     - 52

Each run queue holds 16 runs of 166 bits (kind, length, end position, offset, code and
16 literal bytes). Up to four runs are written per cycle at any entry, and four heads are read
through 16-way selects, so every bit has a four-way write select and feeds four read
trees. The queues stay in flops. The planner computes the pop count from the heads in the
same cycle, so the next heads are known only at the end of the cycle that uses them, and
a RAM read has no cycle to take. A depth of 8 was tried in the decompressor unit test,
with the window planner that preceded the present one, and lowered the decode rate as
follows, so the depth stays 16.

.. list-table::
   :header-rows: 1

   * - Blocks
     - Bytes per cycle at depth 16
     - Bytes per cycle at depth 8
   * - text corpus
     - 13.45
     - 12.53
   * - pointer corpus
     - 13.88
     - 13.40
   * - 113 sequences of 4 literals and a 5-byte match
     - 14.03
     - 11.01
   * - 250 bare 4-byte matches with offsets of 32 or more
     - 12.37
     - 10.95

The candidate table of the policy unit holds its 256 entries in flops (49,256 cells and
7,238 flops).

The host port is large because of the hazard table. It keeps the page, line range,
direction and age of all 128 tags in flops and compares each of them with every request in
stage 1. These fields stay in flops because they are compared. The error fields are read
only at the picked tag, but a fill error or a slot release writes them in every entry it
wakes, so they do not fit a RAM with one write port either.

The other reads of the request fields by tag are served from RAM. At intake the page,
first line and last line of a request are also written into two 1R1W copies of 128 words
of 38 bits, each one ``fakeregfile_128x64`` in synthesis. The replay pick reads the first
copy at the tag it registers, so the fields arrive together with the pick and a replay leaves
in the same cycle as before. The error log chooses its record first and reads the second
copy at the record's tag. The address is taken from the copy as the record leaves, which
is the cycle in which the record left before. Neither copy can be overwritten before it is
read, because a ready entry is never loaded and intake stops while the log's backlog holds
a record.

``make size`` was run on the tree before and after the copies were added. A separate
run of the same passes, made outside ``make size``, read ``bic_host_port`` alone and kept
its children as modules. The
figures are generic gates (every cell other than a macro) and flop bits.

.. list-table::
   :header-rows: 1

   * - Part
     - Module
     - Gates before
     - Gates after
     - Flop bits before
     - Flop bits after
   * - host port
     - ``bic_host_port``
     - 192,499
     - 170,893
     - 26,626
     - 26,593
   * - host port, run alone
     - ``bic_host_port``
     - 192,463
     - 170,857
     - 26,614
     - 26,581
   * - hazard table
     - ``bic_hazard_table``
     - 98,980
     - 77,900
     - 9,160
     - 9,160
   * - error log
     - ``bic_host_pipe_log``
     - 8,891
     - 8,365
     - 878
     - 845

The rest of the host port did not change. In the run of the host port alone, the read half
of the front end (``bic_host_axi_rd``), which includes its 64-entry tag table read at
several tags in every cycle, has 29,027 gates and 5,225 flop bits, and the write half
(``bic_host_axi_wr``) has 27,667 gates and 5,567 flop bits. The migration entries
(``bic_hazard_slots``) have 12,001 and 1,240, the stage registers, host ID table and
decision of the pipeline 9,840 and 3,088, the cold read unit with its queues 2,390 and 763,
and the intake and error queues of the front end 2,864 and 623.

Each of the six allocator pools caches 32 pointers of 27 bits in flops. While the cache was
one packed vector written at computed slots, the writes turned into shifters across all 864
bits, and 20,431 of the 23,586 generic gates of a pool were multiplexers. Held as two rows
with a write enable per slot, a pool has 6,552 gates and the same 1,048 flop bits.

``make size`` was run before and after the allocator and the hazard table were reduced.
The figures are generic gates and flop bits without technology mapping. The whole block
includes the decompressor and the compressor, which ``make size`` does not split out.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Gates before
     - Gates after
     - Flop bits before
     - Flop bits after
   * - host port
     - ``bic_host_port``
     - 214,912
     - 192,371
     - 26,612
     - 26,626
   * - space allocator
     - ``bic_alloc``
     - 148,632
     - 46,428
     - 7,087
     - 7,087
   * - whole block
     - ``bic_top``
     - 1,217,724
     - 1,092,983
     - 128,048
     - 128,062

The hazard table alone, read with the port counts of ``bic_host_pipe`` and run through the
same passes, went from 121,466 to 98,980 generic gates and from 9,146 to 9,160 flop bits.
The changes are listed below with the gates each one removed.

.. list-table::
   :header-rows: 1

   * - Change
     - Gates
   * - A request parked on a tag is woken by comparing its index with the four access-done
       tags, instead of reading a 128-bit decoded vector at that index.
     - 8,192
   * - The intake stop subtracts the top four bits of the sequence numbers instead of all
       fourteen.
     - 10,752
   * - The replay pick carries the sequence number of its entry (14 flops) instead of
       reading it at the picked tag.
     - 1,750
   * - A load leaves the error fields as they are, because only a park makes them readable.
     - 1,792

The metadata cache holds the valid, dirty, pin and host-pin bits of all 2,048 entries in
flops. A lookup reads the bits of one set of 512 through wide multiplexers. Moving the
pending bits into the miss registers and the bad flags into the tag RAMs took the cache
from 74,255 to 62,444 generic cells in ``make size`` (flops from 19,589 to 15,493, with the
same macros). The other bits stay in flops because INIT clears every valid bit at once,
the walks read the valid and dirty bits of a set in stage 1 to choose their steps, and a
pin is set from stage 3 in the same cycle as stage 2 writes its own set.

Layout
------

``make pnr`` lays out the block unit by unit in the stock OpenROAD flow for ASAP7, from
``syn/config.mk`` and ``syn/constraint.sdc``, because the flow takes a block whole only up
to about 40,000 cells. Each layout is a row of ``syn/pnr_units.txt``, which gives its name,
module, core utilization and module parameters. The parameters are passed to the flow as
``VERILOG_TOP_PARAMS`` and are those of the instance in the block, except in the rows at a
reduced size. A unit past 40,000 cells is laid out by its sub-units, and the logic of the
unit's own module around them is not laid out. A sub-unit past 40,000 cells is laid out
with a smaller count (entries or sets), which the table below gives.

After routing, ``scripts/pnr_corners.tcl`` times each layout at WC and BC on its own from
the extracted parasitics, and counts unrouted nets, cells (filler cells left out) and area.
``scripts/pnr_report.sh`` prints one line per layout from these figures and the router's
DRC count. A layout passes when every net is routed, the router reports no DRC violation
and the setup and hold slack is at least 0 at both corners. The script fails when a report
is missing, a figure is missing or a line cannot be read. The flow's own timing reports
after each stage are switched off (``SKIP_REPORT_METRICS``), because they trace every path
from the inputs, which took about ten minutes per stage on the memory port and decides
nothing.

The input and output delays are given from the clock pin of one flop of the layout
(``-reference_pin``), because the flops that drive and capture the ports in the neighbouring
unit sit at the leaves of the same clock tree. Before CTS the clock is ideal and the ports
see the clock edge. Timed against the bare edge after CTS, an input that goes straight to a
flop or macro pin misses hold by the whole insertion delay of the tree. The write data of
the copy unit's promotion buffer comes straight from ``i_dec_line``, and the macros have a
hold time of 50 ps, more than the minimum delay of an input, so these pins need hold
buffers in layout (see Butternut-IMC, Known issues).

Global routing may leave a few overflows to the detailed router, whose DRC count decides
the layout, and hold is repaired with 30 ps to spare, because routing took up to 20 ps of BC hold
slack from a layout repaired with 10 ps. Hold repair after CTS may insert buffers up to half
the instance count of a layout (``syn/pre_cts.tcl``), instead of the flow's 20 %, because
the write-data pins of the macros hold for 50 ps and a layout whose area is mostly macros
has few instances. The platform keeps the library's hold buffer ``HB4xp67`` (about 34 ps at BC,
against 13 ps for ``BUFx2`` in about 1.4 times the area) out of every step. The same script
opens it to the repair after CTS, which picks the buffer of most delay per area, so such a
pin takes one or two buffers instead of about four.

Every layout gives its inputs a minimum delay of 30 ps and checks its outputs against the
reference edge itself. An input changes no earlier than a flop of the neighbouring layout
can change its output, and the fastest clock-to-output of the library's flops at BC is
32 ps (``DFFHQNx1`` at its smallest slew and load). A receiving layout therefore never
counts on more hold margin at its inputs than the driving layout provides.

A unit with many port bits for its cells is bound by its pins. Its utilization is lowered
until the die edge holds no more than about 8 port bits per micron, the density at which the
register block routed. At 40 % the 7,544 port bits of the memory port did not fit on the
die edge, and the copy unit (2,463 port bits on 3,295 cells) failed global routing with
3,559 overflows around its pins and macros. A unit whose area is mostly macros is laid out
at 20 %.

The table gives the layouts with the cells, port bits and area (macros included) of the
flow's synthesis of each module alone.

.. list-table::
   :header-rows: 1

   * - Layout
     - Parameters
     - Cells
     - Port bits
     - Area (um2)
     - Utilization (%)
   * - ``bic_csr``
     - none
     - 20,585
     - 2,690
     - 2,783
     - 40
   * - ``bic_mig_copy``
     - none
     - 3,295
     - 2,463
     - 1,403
     - 20
   * - ``bic_migrate``
     - none
     - 20,102
     - 2,570
     - 2,470
     - 40
   * - ``bic_mem_port``
     - none
     - 40,546
     - 7,544
     - 5,502
     - 10
   * - ``bic_lz4_dec_fetch_host``
     - ``INPUT_SLOTS=2``, ``QUEUE_DEPTH=4``, ``PROMO=0``
     - 2,178
     - 1,245
     - 2,145
     - 20
   * - ``bic_lz4_dec_fetch_promo``
     - ``INPUT_SLOTS=1``, ``QUEUE_DEPTH=4``, ``SRC=6``, ``PROMO=1``
     - 1,634
     - 1,245
     - 1,222
     - 20
   * - ``bic_lz4_dec_plan``
     - ``QUEUE_DEPTH=16``
     - 4,519
     - 2,068
     - 640
     - 15
   * - ``bic_lz4_dec_parse``
     - none
     - 24,832
     - 1,217
     - 2,822
     - 40
   * - ``bic_lz4_dec_runq``
     - ``DEPTH=16``
     - 29,449
     - 1,342
     - 3,822
     - 40
   * - ``bic_lz4_dec_out``
     - none
     - 8,954
     - 853
     - 1,236
     - 40
   * - ``bic_host_axi_rd``
     - ``ID_W=8``
     - 36,721
     - 2,185
     - 6,986
     - 40
   * - ``bic_host_axi_wr``
     - ``ID_W=8``
     - 37,413
     - 2,373
     - 7,468
     - 40
   * - ``bic_host_cold``
     - ``LINE_CREDITS=32``
     - 4,324
     - 1,242
     - 3,118
     - 20
   * - ``bic_hazard_slots``
     - none
     - 7,407
     - 1,416
     - 1,104
     - 40
   * - ``bic_host_pipe_decide``
     - ``DISPATCH_DEPTH=8``
     - 4,324
     - 1,881
     - 596
     - 17
   * - ``bic_host_pipe_load``
     - ``DISPATCH_DEPTH=8``
     - 1,325
     - 527
     - 154
     - 40
   * - ``bic_host_pipe_log``
     - none
     - 6,946
     - 164
     - 879
     - 40
   * - ``bic_meta_decide``
     - none
     - 2,992
     - 1,379
     - 361
     - 19
   * - ``bic_meta_fill``
     - none
     - 14,862
     - 1,611
     - 1,923
     - 40
   * - ``bic_meta_mshr``
     - none
     - 5,574
     - 1,167
     - 760
     - 40
   * - ``bic_meta_wb``
     - none
     - 20,984
     - 1,862
     - 2,835
     - 40
   * - ``bic_meta_flush``
     - none
     - 149
     - 35
     - 20
     - 40
   * - ``bic_alloc_pool``
     - none
     - 9,519
     - 1,490
     - 1,161
     - 40
   * - ``bic_policy_scan``
     - none
     - 3,829
     - 699
     - 486
     - 40
   * - ``bic_lz4_enc_fetch``
     - none
     - 1,764
     - 1,245
     - 220
     - 14
   * - ``bic_lz4_enc_buf``
     - ``PORTS=3``
     - 3,482
     - 2,076
     - 3,302
     - 20
   * - ``bic_lz4_enc_hash``
     - none
     - 36,878
     - 785
     - 6,461
     - 40
   * - ``bic_lz4_enc_match``
     - none
     - 15,849
     - 1,387
     - 1,578
     - 40
   * - ``bic_lz4_enc_emit``
     - none
     - 24,148
     - 838
     - 2,534
     - 40
   * - ``bic_lz4_enc_stage``
     - none
     - 6,355
     - 773
     - 3,112
     - 20
   * - ``bic_lz4_enc_seqq``
     - none
     - 6,557
     - 189
     - 792
     - 40
   * - ``bic_hazard_table``
     - ``ENTRIES=16``
     - 13,289
     - 385
     - 1,788
     - 40
   * - ``bic_meta_store``
     - ``SETS=256``
     - 29,593
     - 1,001
     - 11,336
     - 20
   * - ``bic_policy_cand``
     - ``ENTRIES=64``
     - 12,381
     - 99
     - 1,848
     - 40

Four sub-units are past 40,000 cells. Three of them have a count parameter whose default is
the size in the block, so they can be laid out at a reduced count. The cells are those of
``make synth`` of the module alone with ``SYNTH_HIERARCHICAL=1``, at the default and at the
reduced count, and differ by up to 4 % from the cells given elsewhere in this section.
The candidate table's default figure is that of its instance in the synthesis of the policy
unit, and the hazard table's reduced figure that of the flow's synthesis in its ``make pnr``
run. The RAM wrappers place a RAM below 4,096 bits in flops, which limits how far a count
can usefully be reduced. At 32 entries and below the two field copies of the hazard table
are flops, and below 256 sets the tag RAMs of the metadata store would be flops too (at 128
sets the layout had 56,815 instances).

.. list-table::
   :header-rows: 1

   * - Sub-unit
     - Unit
     - Parameter
     - Cells
     - Reduced count
     - Cells at reduced count
   * - ``bic_hazard_table``
     - host port
     - ``ENTRIES`` (128)
     - 72,770
     - 16
     - 13,289
   * - ``bic_meta_store``
     - metadata cache
     - ``SETS`` (512)
     - 59,381
     - 256
     - 29,593
   * - ``bic_policy_cand``
     - policy unit
     - ``ENTRIES`` (256)
     - 49,256
     - 64
     - 12,381

Each count must be a power of two. The hazard table needs at least 16 entries, so that an
entry index holds a miss or slot number. The tags of the metadata store keep the widths of
the full-size block. A reduced build is synthesized and
laid out only, and no test runs it.

The executor of the decompressor (``bic_lz4_dec_exec``, 48,717 cells) has no such count.
Its 16 lanes and its 16 history banks per read port are set by the 16-byte window, and its
four runs and two read ports by ``RUNS`` and ``PORTS`` of ``bic_lz4_dec_pkg``.

Cold tier connections
---------------------

The decompressor, the compressor and the policy unit connect to the other units as
follows. Every group is a valid/ready handshake unless the table says otherwise, and the
names are those of the ports on the unit that drives them.

Decompressor tags
~~~~~~~~~~~~~~~~~

A decoder job carries an 8-bit tag that comes back with every line and with the job's
completion. Host jobs use ``{block[1:0], rtag[5:0]}``, where ``rtag`` is the read tag of the
request. Promotion jobs use ``{block[1:0], 3'b000, slot[2:0]}``. The block is the 1 KB block of
the page, so the page line of a decoded line is ``{block, line}``. The job address is the
byte address of the block's first stored byte, ``LOC x 512`` plus the lengths of the blocks
before it, and the raw flag is set exactly when the stored length is 1,024.

Host class
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Group
     - From, to
     - Contents
   * - ``o_dec_job_*``
     - host port, decoder host job port
     - ``dec_job_t`` with ``urgent`` clear
   * - ``i_dec_line_*``, ``i_dec_done_*``
     - decoder, host port and copy unit
     - one line or completion per cycle, no ready; each unit takes its own class
   * - ``o_dec_credit``
     - host port, decoder ``i_credit[DEC_HOST]``
     - one pulse per line slot freed in the host port's cold line queue, which holds the
       decoder's ``HOST_CREDITS`` lines
   * - ``o_hot_*``
     - host port, policy ``i_hot_*``
     - page, tier and updated hotness count of every host request that hits in stage 3,
       once per accepted request, no ready

A cold read covers blocks ``line_lo / 16`` to ``line_hi / 16`` and issues one job per block in
ascending order, which is critical block first because every burst starts at ``line_lo``
(a WRAP window lies inside one block). Lines outside the request's line range are
dropped. The request is access done, and may start on R, once the completion of its last
job has been taken after all of its lines. A failed job makes the whole request SLVERR
with zero data, and the request is logged once with cause ``STREAM``, or ``HOST_MEM`` when
the job's fetch returned a memory error.

Migration engine
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Group
     - From, to
     - Contents
   * - ``o_mg_claim_block``
     - host port, migration engine ``i_claim_block``
     - block of ``line_lo`` of the write that claims a promotion
   * - ``o_promo_*``, ``i_promo_done_*``
     - policy, migration engine
     - page offered for promotion; the engine answers every offer it takes with a done
       (page, ok)
   * - ``o_demote_*``
     - policy, migration engine
     - page offered for demotion
   * - ``o_dec_job_*``, ``o_dec_urgent``
     - migration engine, decoder promotion job port and ``i_promo_urgent``
     - four jobs per promotion, critical block first and then in ascending order modulo
       four; ``urgent`` set for a promotion that a host write waits on
   * - ``o_copy_start_*``
     - migration engine, copy unit
     - slot and frame pointer of a promotion, sent before its first job
   * - ``o_copy_done_*``
     - copy unit, migration engine
     - slot, ok and cause, once per promotion after its four completions and the memory B
       of every frame write it issued
   * - ``o_enc_job_*``, ``i_enc_done_*``
     - migration engine, compressor
     - ``enc_job_t`` with the frame address and ``tag = slot``; the page result
   * - ``o_stage_cmd_*``
     - migration engine, copy unit
     - slot, staging slot, extent pointer and line count of a demotion (zero releases the
       staging slot without a write)
   * - ``o_stage_done_*``
     - copy unit, migration engine
     - slot and ok, after the staging slot is released and every extent write has its B
   * - ``o_host_cls``
     - migration engine, copy unit
     - one bit per slot, set while the slot's traffic is host class
   * - ``o_enc_cls``
     - migration engine, compressor ``i_cls``
     - host class while the bandwidth cap is zero, migration class otherwise

The copy unit (``bic_mig_copy``) owns the write sources ``WR_SRC_DEC`` (promotion frame
writes) and ``WR_SRC_ENC`` (demotion extent writes), the decoder's promotion credits and the
compressor's staging read and release ports. It buffers two blocks of promotion lines and
writes each good block as one 16-beat burst to ``frame x 512 + block x 1024``. A block whose
job fails is dropped. The promotion fetch uses read source ``RD_SRC_DECP`` and the frame
read of a demotion ``RD_SRC_ENC``. A migration's traffic is host class when a host write
waits on it, and migration class otherwise. While the cap is zero the memory port does
not limit the migration class, because only migrations already in flight use it then.

Units with builds of their own
------------------------------

The LZ4 decompressor, the LZ4 compressor and the hotness and policy unit are instantiated
in ``bic_tier`` and also have testbenches of their own. Each has its own file list
(``rtl/lz4dec.f``, ``rtl/lz4enc.f``, ``rtl/policy.f``) and is linted and elaborated as a
build of its own.

LZ4 decompressor
~~~~~~~~~~~~~~~~

``bic_lz4_dec`` decodes block jobs of two classes, host and promotion. Each class has its
own job queue, its own input RAM of 17-beat slots (two for host jobs, one for promotion
jobs, so a promotion never holds a host slot), its own parser and run queue, and its own
1 KB history context. A job fetches its stored bytes with one memory request of up to
17 beats from the line that holds its first byte, and starts only when its whole input is
buffered and its class holds 16 line credits. The parser decodes up to two sequences per
cycle. It takes a third when the second and third are bare matches (no literals and no
length-extension bytes), and a fourth when all four are, so a cycle never pushes more than
four runs. It checks every validation rule. A failed check travels behind the data as an
end of job entry, so a job completes only after its whole block has been validated. One
shared executor fills a 16-byte output window per cycle with up to four runs, carrying the
rest of a run into the next cycle. Offsets below 16 repeat their pattern inside the
window, and a later match may copy bytes that an earlier match wrote in the same window. A
match whose first byte in the window has its source more than 16 bytes back reads the
history through one of two read ports. A port addresses its sixteen byte banks one by one,
so it serves every match of the window whose source bytes fall in banks it has not given
to another match. Output lines carry their class, destination tag and line index.

Each run carries its end position in the block, which the parser takes from the output
positions it already computes for validation. The window planner holds the output position of each
context. From it and the end positions of the four heads it finds at once how far each run
reaches into the window, which source banks it reads and whether it needs a port, so no
run waits for the fill of the run before it. Two matches that need a port clash when
their banks overlap. A run joins the window while every run before it ends inside the
window and the matches taken can still be split over the two ports. With at most four runs
the split fails only when three matches clash pairwise, and only then is a match left for
the next window. The planner gives the first run port 0 and takes the first split that
separates every clash. The context of the next window is chosen at the end of the cycle
from the run counts that remain after that cycle's pops and pushes. The host context goes
first, so a host job preempts a promotion at any cycle and the promotion resumes with its
state intact. An urgent promotion, and a policy promotion while ``i_promo_urgent`` is
raised, goes first once ``URGENT_PASSES`` (8) host jobs have ended while the raise or an
urgent job was held. The count clears when neither is held, so it spans the copy phase of
a promotion and bounds the wait of the host write behind it.

.. list-table::
   :header-rows: 1

   * - Port group
     - Protocol
   * - ``i_host_job_*``, ``i_promo_job_*``
     - valid/ready, job = source byte address, stored length, raw flag, urgent flag, tag
   * - ``o_rd_req_*[2]``
     - one memory read source per class (host class for host jobs, migration class for
       promotions unless urgent)
   * - ``i_credit[2]``
     - one pulse returns one line of destination room
   * - ``o_line_valid``, ``o_line``
     - one 64-byte line per cycle at most, no ready
   * - ``o_done_valid``, ``o_done``
     - one per job after its last line, with ok or an error code

Each read port has its own copy of both history contexts as sixteen banks, one per byte
lane of the window. A bank holds 64 one-byte rows of each context and is a
``bic_ram_1r1w`` of 32 words of 32 bits, placed as one ``fakeregfile_32x46``, so the
history takes 32 macros. A word holds four consecutive rows of one context. The executor
writes one byte of a word through the write mask, and it registers the low two row bits
with the read address to pick the byte out of the word in stage 3. This is the shape of
least area that keeps one read address per bank and port, since ``fakeregfile_128x64``
with 8 of its 64 bits used would take 2.2 times the area.

A window writes its bytes at the edge that ends its stage 3, and the next window's history
read is taken at the same edge. The macro returns the old word when the word it reads is
written at that edge, which is how the platform's own model of the macro behaves. The
planner sends to the history only bytes more than 16 positions back, and the last 16 bytes
of each context come from the recent register, so a read never needs the byte being
written. An assertion in the executor checks this. The other three bytes of a word being
written are left unchanged by the write mask and may be read at the same edge.

The RAM wrappers use flops in simulation unless ``BIC_RAM_MACROS`` is defined, in which
case they take the same macros as synthesis, simulated with the models in ``dv/macros``.
The decompressor unit testbench is always built this way, and ``make -C dv test
RAM_MACROS=1`` builds the top-level testbench so in ``build/dv_macros``. The models apply
the write mask, return the old word on a read of a word written at the same edge, and hold
their output in a cycle without a read. The platform's own model ORs the data into the
word without the mask and drives unknown data in a cycle without a read. The decompressor
unit test also passes with the models changed to drive unknown data in that cycle.

The decompressor unit testbench (``make -C dv/unit/lz4_dec test``) measures the decode
rate one job at a time without memory stalls, on four pages of each corpus and on two
shaped blocks. The block rate is 1,024 bytes over the cycles from the last input beat to
the last line, which include about 8 cycles of pipeline start-up, so a block decoded at a
full window every cycle shows 14.2 bytes per cycle. The steady rate leaves the start-up
out and is the 960 bytes of lines 2 to 16 over the cycles from the first line to the last.
The target of both is 16 bytes per cycle. The last column counts from job submission and
includes the fetch.

.. list-table::
   :header-rows: 1

   * - Blocks
     - Stored bytes
     - Cycles to last line
     - Block rate (B/cycle)
     - Steady rate (B/cycle)
     - Cycles from submission
   * - zero corpus
     - 14.0
     - 72.0
     - 14.22
     - 16.00
     - 106.3
   * - sparse corpus
     - 80.9
     - 72.0
     - 14.22
     - 16.00
     - 106.9
   * - text corpus
     - 623.4
     - 76.1
     - 13.45
     - 15.10
     - 117.3
   * - pointer corpus
     - 661.3
     - 73.8
     - 13.88
     - 15.72
     - 119.4
   * - float corpus
     - 1,024.0
     - 72.0
     - 14.22
     - 16.00
     - 120.9
   * - random corpus
     - 1,024.0
     - 72.0
     - 14.22
     - 16.00
     - 121.9
   * - 113 sequences of 4 literals and a 5-byte match
     - 799.0
     - 73.0
     - 14.03
     - 16.00
     - 118.5
   * - 250 bare 4-byte matches with offsets of 32 or more
     - 775.0
     - 82.5
     - 12.41
     - 13.76
     - 128.8

The text and pointer corpora fall short in the steady state on windows that already hold
the four runs that the two-sequence rule of the parser allows, and the text corpus also
on windows in which a third match clashes with two others. The bare 4-byte matches fall short because three matches of one window often need the same
history bank, which the two read ports cannot serve, so the third waits for the next
window. The planner that preceded the present one gave 12.30 and 13.62 bytes per cycle on
the same blocks (block and steady rate), and equal figures on every other row.

The decompressor synthesized alone (``make synth BIC_FILE_LIST=rtl/lz4dec.f
DESIGN_NAME=bic_lz4_dec SYNTH_HIERARCHICAL=1``, slow corner before placement) on an earlier
tree whose timing left the reset paths out had 179,199 cells, 12,767 flops and 52 macros,
and its worst setup slack was +641.5 ps with no failing path. The worst path starts at a
parser's input position, runs through the view of the input and the checks of up to four
sequences, and ends at the entries of that context's run queue. The table gives the parts
as the target prints them, with the worst slack at their flops and macros. The planner's
own loop, from one run queue's read position through the planner to the other's, was read
from the same netlist in OpenSTA outside the make targets and had +1,147.4 ps. The unit's
ports are timed at 625 ps from the clock edge, so a path that enters from another unit is
only known from a synthesis of the whole block.

.. list-table::
   :header-rows: 1

   * - Part
     - Instance
     - Cells
     - Flops
     - Macros
     - Setup slack (ps)
   * - host parser
     - ``g_ctx[0].u_parse``
     - 26,498
     - 1,602
     - 0
     - 804.5
   * - host run queue
     - ``g_ctx[0].u_runq``
     - 29,308
     - 2,681
     - 0
     - 641.5
   * - host job records
     - ``g_ctx[0].u_info``
     - 987
     - 189
     - 0
     - 2,529.9
   * - promotion parser
     - ``g_ctx[1].u_parse``
     - 25,281
     - 1,602
     - 0
     - 641.9
   * - promotion run queue
     - ``g_ctx[1].u_runq``
     - 29,246
     - 2,681
     - 0
     - 740.3
   * - promotion job records
     - ``g_ctx[1].u_info``
     - 987
     - 189
     - 0
     - 2,580.2
   * - window planner
     - ``u_plan``
     - 4,458
     - 720
     - 0
     - 779.7
   * - executor
     - ``u_exec``
     - 49,380
     - 766
     - 32
     - 743.2
   * - line assembly
     - ``u_out``
     - 8,781
     - 1,590
     - 0
     - 2,535.1
   * - host fetch
     - ``u_fetch_host``
     - 2,266
     - 417
     - 8
     - 883.9
   * - promotion fetch
     - ``u_fetch_promo``
     - 1,756
     - 309
     - 12
     - 746.4
   * - glue and statistics outputs
     - ``bic_lz4_dec``
     - 251
     - 21
     - 0
     - 1,511.8

LZ4 compressor
~~~~~~~~~~~~~~

``bic_lz4_enc`` compresses a 4 KB frame as four independent 1 KB blocks. It fetches the
frame itself, one 16-beat request per block, into a 2 KB ping-pong block buffer, so the
next block is fetched while the current one compresses. Each cycle hashes the eight
positions of an 8-byte word into eight banks of 128 entries. Each entry holds the position
and its first four bytes, so a candidate is confirmed without a history read, and valid
bits in flops clear the table at the first word of each block. A later position that hits
a bank already taken in the same cycle is neither looked up nor inserted. Matches are
extended eight bytes per cycle and up to 15 bytes backward. A sequence queue feeds an
output stage that writes the LZ4 block format into one of two 3 KB staging slots and
rewinds a block to a raw copy when its LZ4 form reaches 1,024 bytes. A page result gives
the four stored lengths and flags for an all-zero page and a page over 3 KB. The staged
lines are read back through a line read port and the slot is released by the migration
engine.

The block buffer has three read ports. Each is a copy of the 2 KB buffer in two half-line
RAMs, so a read returns 64 bytes from any 32-byte boundary.

.. list-table::
   :header-rows: 1

   * - Port
     - Readers, first one first
   * - scan
     - the word stream (one half line every four words, held in a register), the window
       of the last candidate of a word; the stream reads the next half line ahead in a
       cycle whose word has at most one candidate and takes the port from the last probe
       only on the last word of a half
   * - match
     - the continuation of a running match, the window of the first candidate of a word
   * - literal
     - the output stage

A probe that loses its port is replaced by the other probe of the word, and a word that
loses both has no candidate, so sharing costs compression but never rate. A match whose
end is already known does not read its continuation. The output stage reads a literal
window in every output cycle and therefore keeps its own copy.

The matcher pushes up to two sequences per word and pushes the trailing literals of a
block as a sequence of their own. The output stage writes 16 bytes per cycle. It takes
the two oldest sequences in one cycle when the first is not the end of its block, their
literal runs add up to at most 10 bytes and neither match is longer than 18 bytes. The
pair then has no extension bytes, fits in 16 bytes, and has all its literals in the
window read for the first record, so the stage takes as many sequences per cycle as the
matcher pushes per word.

The compressor synthesized alone (``make synth BIC_FILE_LIST=rtl/lz4enc.f
DESIGN_NAME=bic_lz4_enc SYNTH_HIERARCHICAL=1``, slow corner before placement) on an earlier
tree whose timing left the reset paths out had 95,491 cells, 6,008 flops and 52 macros. Its
worst setup slack was +1,027.0 ps, on the path from ``i_rd_info`` through the fetch unit's
beat match to the input beat bit of ``o_stat``, which has no register. Every part had at
least +1,607.8 ps at its flops and macros. The worst path between flops, read from the same
netlist in OpenSTA outside the make targets, had +1,778.2 ps in the sequence queue.

Hotness and policy
~~~~~~~~~~~~~~~~~~

``bic_policy_cand`` keeps up to 256 candidate pages in flops, in the order in which they
crossed the promotion threshold, and takes one hint per cycle with no queue in front. A
hint whose count is at or above the threshold is registered. In the next cycle its page is
compared with the pages of the table, with the page that the write stage pushes in that
cycle, with the offer register and with the pages held by the engine, and a page found in none of them is pushed
at the tail of the table in the cycle after, unless all 256 entries are taken. Entries
leave only at the head, when the oldest candidate is moved to the offer register, so the
table is a circular queue and needs no search for a slot. Only cold hints reach the table,
and hints below the threshold are not kept, because a page reaches the table only by a
crossing. Offers are made to the
migration engine while free frames are above the higher of the reserve and the low
watermark, and while fewer than eight offered pages are without their done.

The demotion scanner reads metadata lines from DRAM with a wrapping cursor over the host
pages while free frames are below the low watermark and until they reach the high
watermark. It decays each hot entry's count to the current epoch with ``hot_decay`` and
offers hot pages with ``MIG`` none whose decayed count is at or below the demotion
threshold.

Both kinds of migration need the block enabled, out of the fatal state and a nonzero cap.
Demotions also need more free 3 KB extents than ``EXT_LOW_WM``. The units act on these
gates one cycle late, so an offer already made is held in its register and withdrawn from
``o_promo_valid`` or ``o_demote_valid`` in any cycle in which its gate is closed. It is
offered again with the same page when the gate opens. A scan read that waits for the
memory port when the cap drops to zero is sent in the host class, so it cannot wait
forever.

The policy unit synthesized alone (``make synth BIC_FILE_LIST=rtl/policy.f
DESIGN_NAME=bic_policy SYNTH_HIERARCHICAL=1``, slow corner before placement) on an earlier
tree whose timing left the reset paths out had 53,708 cells and 7,675 flops. Its worst
setup slack was +1,246.4 ps, on the path from the configuration input through the promotion
gate to ``o_promo_valid``. The candidate table had +1,504.5 ps at its flops and the scanner
+1,706.8 ps. The worst path between flops, read from the same netlist in OpenSTA outside
the make targets, had +2,251.5 ps in the scanner, and the worst in the candidate table had
+2,442.7 ps, from the registered hint through the page compare.
