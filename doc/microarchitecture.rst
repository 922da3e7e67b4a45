Butternut-IMC microarchitecture
===============================

``bic_top`` holds the host port, the metadata cache, the migration engine, the space
allocator, the memory port and the register block. Shared types, field layouts and widths
are in ``bic_pkg``. The LZ4 decompressor (``bic_lz4_dec``) is built and tested as a unit
and is not yet instantiated in ``bic_top``.

Request pipeline
----------------

Every host request takes a tag at acceptance and enters one intake queue in acceptance
order. The request pipeline in ``bic_host_pipe`` takes one operation per cycle from three
sources, highest first: replays from the hazard table, metadata operations of the
migration engine, and the intake queue. It has three stages.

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
     - decision, slot claim, dispatch to the memory port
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
buffer keeps the first beat of the oldest accepted write that has not been granted yet in
its output register, so when that write is granted its first W beat leaves together with
its AW. A memory B moves from the memory port's broadcast register to the host B output
register in the next cycle, two cycles after the memory B.

Parking and replay
~~~~~~~~~~~~~~~~~~

A parked request waits on exactly one event: another tag reaching access done, a metadata
fill, a migration slot release, or a retry wake from the cache or the migration engine.
Every park checks whether its event fires in the same cycle, so no wake-up is lost.
Requests woken by one event are replayed oldest first through a two-level age selection.
Same-line order does not depend on that choice, because every replay repeats the age-based
compare against every entry that is not access done, parked entries included.

Access done is the point at which the memory access of a request has finished: the last
read beat delivered by the memory port, the memory B of a write, or the stage 3 completion
of a zero read or an error. Replays and the commit drain wait for access done only, never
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
Blocks are freed out of order, so a parked request never blocks the others. Per-ID order
is kept by linking each new tag to the youngest busy tag of the same ID at acceptance. A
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
so acceptance order is the order of the handshakes. WREADY and AWREADY are decoded from
registered state only. The write data path toward the memory port (grant queue, first-beat
prefetch and output queue) is in ``bic_host_axi_stream``. The head of the prefetch queue
leaves in the cycle of its own grant, so the first beat of the next write is fetched in
the following cycle.

Metadata cache
--------------

``bic_meta_cache`` holds 2,048 entries in 512 sets of 4 ways. Entries and tags are in
one-port RAMs, one per way, because the macros have no write mask. Hotness fields are in a
separate 1R1W array with a bypass for back-to-back updates of one set. Valid, dirty, pin
and pending bits are flops. A miss invalidates its victim, marks it pending, writes back a
dirty victim as one beat with a 16-byte strobe, and reads the 64-byte line that holds the
entry once any write-back of the same page has its B. Entries are validated when they are
filled, so validation is never on the stage 3 path. Fills and tag writes use bubbles that
the cache requests on ``hold``.

Memory port
-----------

``bic_mem_port`` arbitrates one AR and one AW per cycle. Requests are not registered on
entry: arbitration feeds a skid buffer whose output register drives the channel. The host
class always goes first, and round robin applies within a class. The migration class is
limited by a token bucket of 128 tokens. Each direction has 64 IDs with registered lowest
and highest free IDs. A request that crosses a 4 KB DRAM boundary takes two IDs and goes
out as two bursts, and its sources see one request. The arbiter, the ID pool, the second
part of a split request and the per-ID table are in ``bic_mem_split``, which both
directions use. W beats follow AW order through a queue of granted sources. The R and B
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
   * -
     - migration engine (zero-page fill)
     - host, or migration for policy migrations
   * -
     - register block (INIT clear)
     - host

Space allocator
---------------

``bic_alloc`` has one pool unit per pool. Each caches 32 free pointers in flops, with
stack position ``i`` in cache slot ``i mod 32``, so a DRAM stack line maps to one aligned
half of the cache. A pool spills a line at 24 cached pointers and refills below 8. Each
pool has one line operation in flight, and a spill holds the pool until its B, so a refill
can never read a line before its spill has landed. Items never allocated come from a bump
index.

Migration engine
----------------

``bic_migrate`` runs eight slot state machines through the phases allocate, copy, drain,
commit, unpin, free and release. The allocator, memory write, metadata operation and free
ports are shared through round-robin arbiters with output registers. Two slots are kept
for host-triggered migrations. A zero-page fill writes 64 zero beats as one burst, raises
``drain`` at its B, and commits with one metadata write once the page is quiet.

Register block
--------------

``bic_csr`` decodes APB with no wait state and registers the read data. The INIT clear
engine writes the metadata region in bursts of up to 64 beats that never cross 4 KB. The
error log and the 48-bit statistics counters are in ``bic_csr_log``.

Size by unit
------------

The table gives the ASAP7 cells, flops and RAM macros of each unit of ``bic_top``, with
everything below it, from the synthesis report of ``make synth SYNTH_HIERARCHICAL=1``. It
was run on the tree before the AR ingress register, the write stream split and the shared
memory port split were added, which change the host port and the memory port by a few
hundred flops. The whole block came to 480,470 cells (81,041 um2) with a worst setup slack
of +944.6 ps before placement. ``make size`` gives the same split for the current tree in
generic gates, without technology mapping.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Cells
     - Flops
     - Macros
   * - host port
     - ``bic_host_port``
     - 223,306
     - 23,412
     - 17
   * - metadata cache
     - ``bic_meta_cache``
     - 120,515
     - 19,324
     - 28
   * - space allocator
     - ``bic_alloc``
     - 66,745
     - 7,071
     - 0
   * - memory port
     - ``bic_mem_port``
     - 40,012
     - 6,274
     - 0
   * - register block
     - ``bic_csr``
     - 23,557
     - 2,868
     - 0
   * - migration engine
     - ``bic_migrate``
     - 6,296
     - 790
     - 0
   * - whole block
     - ``bic_top``
     - 480,470
     - 59,739
     - 45

The host port is large because of the hazard table (99,277 generic gates). It keeps the
page, line range, direction and age of all 128 tags in flops and compares each of them
with every request in stage 1, and every field has its own write multiplexer. The read half adds its
64-entry tag table, which is read at several tags in every cycle.

Each of the six allocator pools caches 32 pointers of 27 bits in flops. A refill writes 16
of them at once from a memory line and allocation reads one at a moving position, so
before mapping 20,431 of the 23,586 gates of a pool are multiplexers on 864 flop bits.

The metadata cache holds the valid, dirty, pin and pending bits of all 2,048 entries in
flops (about 12,700 bits in the cache module alone). A lookup reads the bits of one set
of 512 through wide multiplexers, which account for 30,928 generic gates.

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
     - one pulse per line slot freed in the host port's cold line queue, whose depth is
       the decoder's ``HOST_CREDITS``
   * - ``o_hot_*``
     - host port, policy ``i_hot_*``
     - page, tier and updated hotness count of every host request that hits in stage 3,
       once per accepted request, no ready

A cold read covers blocks ``line_lo / 16`` to ``line_hi / 16`` and issues one job per block in
ascending order, which is critical block first because every burst starts at ``line_lo``
(a WRAP window lies inside one block). Lines outside the request's line range are
dropped. The request is access done, and may start on R, once the completion of its last
job has been taken after all of its lines. A failed job makes the whole request SLVERR
with zero data, and the request is logged once with cause ``STREAM``.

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
     - slot, frame pointer and traffic class of a promotion, sent before its first job
   * - ``o_copy_done_*``
     - copy unit, migration engine
     - slot, ok and cause, once per promotion after its four completions and the memory B
       of every frame write it issued
   * - ``o_enc_job_*``, ``i_enc_done_*``
     - migration engine, compressor
     - ``enc_job_t`` with the frame address and ``tag = slot``; the page result
   * - ``o_stage_cmd_*``
     - migration engine, copy unit
     - slot, staging slot, extent pointer, line count (zero releases the staging slot
       without a write) and traffic class of a demotion
   * - ``o_stage_done_*``
     - copy unit, migration engine
     - slot and ok, after the staging slot is released and every extent write has its B

The copy unit (``bic_mig_copy``) owns the write sources ``WR_SRC_DEC`` (promotion frame
writes) and ``WR_SRC_ENC`` (demotion extent writes), the decoder's promotion credits and the
compressor's staging read and release ports. It buffers two blocks of promotion lines and
writes each good block as one 16-beat burst to ``frame x 512 + block x 1024``. A block whose
job fails is dropped. The promotion fetch uses read source ``RD_SRC_DECP`` and the frame
read of a demotion ``RD_SRC_ENC``. A migration's traffic is host class when a host write
waits on it or the cap is zero, and migration class otherwise.

Units built alone
-----------------

The LZ4 decompressor, the LZ4 compressor and the hotness and policy unit are built and
tested as units with testbenches of their own, and are not yet instantiated in ``bic_top``.
Each has its own file list (``rtl/lz4dec.f``, ``rtl/lz4enc.f``, ``rtl/policy.f``) and is
linted and elaborated as a build of its own.

LZ4 decompressor
~~~~~~~~~~~~~~~~

``bic_lz4_dec`` decodes block jobs of two classes, host and promotion. Each class has its
own job queue, its own input RAM of 17-beat slots (two for host jobs, one for promotion
jobs, so a promotion never holds a host slot), its own parser and run queue, and its own
1 KB history context. A job fetches its stored bytes with one memory request of up to 17
beats from the line that holds its first byte, and starts only when its whole input is
buffered and its class holds 16 line credits. The parser decodes up to two sequences per
cycle and checks every validation rule. A failed check travels behind the data as an end
of job entry, so a job completes only after its whole block has been validated. One
shared executor fills a 16-byte output window per cycle across run boundaries, carrying
the rest of a run into the next cycle. Offsets below 16 repeat their pattern inside the
window, and a later match may copy bytes that an earlier match wrote in the same window.
The host context goes first unless an urgent promotion is older, so a host job preempts a
promotion at any cycle and the promotion resumes with its state intact. Output lines carry
their class, destination tag and line index.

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

Hotness and policy
~~~~~~~~~~~~~~~~~~

``bic_policy`` keeps up to 256 accessed cold pages with their counts in flops. Hints go
through a four-entry queue that drops hints when full, and a hint takes two cycles: one to
compare its page with the 256 table pages and the pages held by the engine, one to update
its slot or to replace the slot found by a minimum search. The search runs over three
registered stages and masks every slot written since it started, so its result is always
a current slot. Pages whose count reaches the promotion threshold are queued in crossing
order and offered to the migration engine while free frames are above the higher of the
reserve and the low watermark. The demotion scanner reads metadata lines from DRAM with a
wrapping cursor while free frames are below the low watermark and until they reach the
high watermark, decays each hot entry's count to the current epoch and offers hot pages at
or below the demotion threshold.
