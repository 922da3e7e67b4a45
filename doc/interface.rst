Butternut-IMC interface specification
=====================================

Butternut-IMC presents a host-visible memory of up to 256 GB to a CXL transaction layer and
stores it in up to 64 GB of DRAM behind one DDR5 subchannel controller. Every 4 KB host page
is a zero page (no storage), a hot page held uncompressed in a 4 KB frame, or a cold page held
as four LZ4 blocks in one extent. The block moves pages between the tiers on its own. None of
this is visible at the host port, where the block behaves as a flat memory with the ordering
rules given below.

The block runs on one clock (``i_clk``, 320 MHz) with one synchronous active-low reset
(``i_rst_n``). This chapter specifies what is seen at the ports, in DRAM and in the
registers. It is the reference for the testbench and the reference model.

Ports
-----

Host port
~~~~~~~~~

The host port is an AXI4 subordinate with 512-bit data and a 38-bit byte address. The ID
width is the parameter ``ID_W`` (default 8). The optional AXI4 signals (lock, cache, prot,
qos, region, user) are not present.

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals
   * - AW
     - ``i_host_awvalid``, ``o_host_awready``, ``i_host_awid[ID_W-1:0]``,
       ``i_host_awaddr[37:0]``, ``i_host_awlen[7:0]``, ``i_host_awsize[2:0]``,
       ``i_host_awburst[1:0]``
   * - W
     - ``i_host_wvalid``, ``o_host_wready``, ``i_host_wdata[511:0]``,
       ``i_host_wstrb[63:0]``, ``i_host_wlast``
   * - B
     - ``o_host_bvalid``, ``i_host_bready``, ``o_host_bid[ID_W-1:0]``, ``o_host_bresp[1:0]``
   * - AR
     - ``i_host_arvalid``, ``o_host_arready``, ``i_host_arid[ID_W-1:0]``,
       ``i_host_araddr[37:0]``, ``i_host_arlen[7:0]``, ``i_host_arsize[2:0]``,
       ``i_host_arburst[1:0]``
   * - R
     - ``o_host_rvalid``, ``i_host_rready``, ``o_host_rid[ID_W-1:0]``,
       ``o_host_rdata[511:0]``, ``o_host_rresp[1:0]``, ``o_host_rlast``

Memory port
~~~~~~~~~~~

The memory port is an AXI4 manager with 512-bit data, a 36-bit byte address and 6-bit IDs.
Every burst is INCR with AxSIZE 6 (64 bytes) and starts on a 64-byte boundary. No burst
crosses a 4 KB boundary. Every outstanding transfer has its own ID, so at most 64 reads and
64 writes are outstanding and the block never relies on the order in which the memory
answers. ``o_mem_rready`` and ``o_mem_bready`` are held high except during reset. The
memory may return the beats of different read IDs interleaved and may complete
transfers of different IDs in any order.

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals
   * - AW
     - ``o_mem_awvalid``, ``i_mem_awready``, ``o_mem_awid[5:0]``, ``o_mem_awaddr[35:0]``,
       ``o_mem_awlen[7:0]``, ``o_mem_awsize[2:0]``, ``o_mem_awburst[1:0]``
   * - W
     - ``o_mem_wvalid``, ``i_mem_wready``, ``o_mem_wdata[511:0]``, ``o_mem_wstrb[63:0]``,
       ``o_mem_wlast``
   * - B
     - ``i_mem_bvalid``, ``o_mem_bready``, ``i_mem_bid[5:0]``, ``i_mem_bresp[1:0]``
   * - AR
     - ``o_mem_arvalid``, ``i_mem_arready``, ``o_mem_arid[5:0]``, ``o_mem_araddr[35:0]``,
       ``o_mem_arlen[7:0]``, ``o_mem_arsize[2:0]``, ``o_mem_arburst[1:0]``
   * - R
     - ``i_mem_rvalid``, ``o_mem_rready``, ``i_mem_rid[5:0]``, ``i_mem_rdata[511:0]``,
       ``i_mem_rresp[1:0]``, ``i_mem_rlast``

Register port and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Description
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - APB4 control
   * - ``i_apb_paddr[11:0]``
     - byte address of a 32-bit register
   * - ``i_apb_pwdata[31:0]``, ``i_apb_pstrb[3:0]``
     - write data and byte strobes
   * - ``i_apb_pprot[2:0]``
     - ignored
   * - ``o_apb_prdata[31:0]``, ``o_apb_pready``, ``o_apb_pslverr``
     - read data, ready, error
   * - ``o_irq``
     - level interrupt, the OR of the enabled bits of ``IRQ_STATUS``

The register port answers with no wait state. An access to an address that is not in the
register map completes with PSLVERR, reads as zero and has no effect. Every register is a
32-bit word at an address with bits 1:0 zero. An access with ``i_apb_paddr[1:0]`` not zero
names no register and is answered the same way, whatever its strobes. It is not rounded
down to the word, because a driver with a wrong offset should see an error rather than
reach a register it did not name.

Host address space
------------------

A host address is split into a page number (bits 37:12), a line (bits 11:6) and a byte
within the line (bits 5:0). The configured host size is ``HOST_PAGES`` pages. Host page
``p`` is valid when ``p < HOST_PAGES``.

Supported bursts
~~~~~~~~~~~~~~~~

The block serves INCR and WRAP bursts of full-width beats. A burst never crosses a 4 KB
boundary, so every request touches exactly one host page. The lines touched by a request
form its line range. For an INCR burst that is the start line to the start line plus
AxLEN. For a WRAP burst it is the whole wrap window, aligned to its size.

A request is rejected without any memory access in the following cases. A rejected read
returns AxLEN+1 beats of zero data with the error response and RLAST on the last beat. The
W beats of a rejected write are taken and discarded, and its B carries the error. The
rejection takes effect at acceptance, in acceptance order.

.. list-table::
   :header-rows: 1

   * - Condition (first that applies)
     - Response
     - Error cause
   * - the block is in the fatal state
     - SLVERR
     - ``FATAL_STATE``
   * - ``CTRL.ENABLE`` is clear
     - SLVERR
     - ``DISABLED``
   * - AxSIZE is not 6, AxBURST is FIXED or reserved, a WRAP length is not 2, 4, 8 or 16
       beats, or an INCR burst crosses a 4 KB boundary (AXI forbids it, so the block
       treats it as unsupported)
     - SLVERR
     - ``BURST``
   * - the page is at or beyond ``HOST_PAGES``
     - DECERR
     - ``RANGE``

Every rejection is counted and logged with the request address and ID (see Registers).

Acceptance and ordering
~~~~~~~~~~~~~~~~~~~~~~~

A write is accepted in the cycle in which both its AW handshake and its last W handshake
have completed. A read is accepted in the cycle of its AR handshake. When a write and a read
are accepted in one cycle, the write is accepted first. Acceptance order is the order of the
block. AW may be accepted before its W data, and W data may be accepted before its AW.
W beats belong to AW requests in AW order.

The ordering contract is:

* Every read returns, for each byte, the data of the latest write to that byte that was
  accepted before the read, or zero when no such write exists since the last INIT. Byte
  strobes are honoured, so a write changes only the bytes whose strobe is set.
* A write with an OKAY response has taken effect in acceptance order for every later read,
  whatever tier or migration the page is in.
* A write or read that completes with an error response has no effect on memory. A read
  with an error response returns zero data.
* R responses of one ID are returned in the order in which the reads were accepted, and B
  responses of one ID in the order in which the writes were accepted. Responses of
  different IDs may be returned in any order. The beats of one R burst are never
  interleaved with another burst.
* Reads and writes with the same ID are not ordered against each other at the response
  channels. Their data is ordered by acceptance as above.
* A write of ``CTRL.ENABLE`` takes effect in the cycle after its APB access phase. A
  request accepted in the same cycle as that access phase is judged with the old value.

The block stalls AR, AW and W when it has no tag, read buffer space or write buffer space
left. It has 64 read tags, 64 write tags, a read buffer of 128 beats and a write buffer of
128 beats. A read takes its read buffer space at acceptance, from the 112 beats that are not
kept for cold reads. A request takes an aligned block of the next power of two at or
above its beat count, so a 48-beat read takes 64 beats. A read tag and its buffer space
are released when the last beat of the response has entered the R output queue, and a write tag when
its B has entered the B output register, so while RREADY or BREADY is held low up to four
more requests of each direction can be accepted than the tags alone would allow. A write
burst longer than the free write buffer space takes at most one beat and then waits with
WREADY low until space is released. Rejected requests use a tag but no buffer space.

A read of at most 16 beats that finds a compressed page gives its buffer space back when it
is queued for decoding, provided that every earlier open read of its ID was queued for
decoding before it. It takes space again when its decoding starts, from any of the 128
beats, so a cold read that waits for the decompressor or for space never holds AR. These
are the only open reads without buffer space, and the other open reads never hold more
than 128 beats.

``o_host_arready`` does not depend on the request presented with it, so one read can be
accepted on AR while the read buffer has no room for it. That read waits inside the
block, AR stays low until it has its buffer space, and it keeps its place in acceptance
order. While it waits, the last W beat of a write to the same page is taken but that
write is placed after the read, and AR stays low until the write is placed as well.
In the same way, the last W beat of a write can be taken while the write still waits for a
write tag or write buffer space. A read of the same page taken on AR in that time waits
inside the block until the write is placed, and AR stays low meanwhile. Reads of other pages
are not held back, except behind a write that is to be rejected.

A request whose line range overlaps that of an earlier request still waiting for its memory
access, where either of the two is a write, waits until that access is done, because the
memory may complete transfers of different IDs in any order. With memory answering at the
latency of the performance targets, twelve writes to one line accepted two cycles apart
take up to 384 cycles from acceptance to their B.

A request that waits for a long time, such as a write to a compressed page that waits on
the promotion of its page, holds back requests to other pages only after many later
requests. Every accepted request that is not rejected enters the request pipeline in
acceptance order. Intake stops for a waiting request once between 24,577 and 28,673 later
requests have entered the pipeline, never earlier, and it resumes when that request
finishes. Up to eight requests accepted meanwhile wait in the intake queue, and AR and AW
then stall. Rejected requests are not counted.

The low six bits of AxADDR are ignored, so the first beat of a burst covers its whole
64-byte line, and a write changes exactly the bytes whose strobe is set. A write whose
strobes are all clear is still a write: on a zero page it gives the page a frame.

Responses
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Read
     - Write
   * - zero page
     - OKAY, zero data, no memory access
     - the page is given a frame (zero-page fill), then written; OKAY
   * - hot page
     - OKAY with the frame data
     - OKAY after the memory has acknowledged the write
   * - cold page
     - OKAY with the decompressed data
     - the page is promoted to a frame, then written; OKAY
   * - metadata entry fails validation
     - SLVERR, cause ``META``
     - SLVERR, cause ``META``
   * - memory error (RRESP or BRESP not OKAY) on the host data
     - SLVERR on the beats concerned, cause ``HOST_MEM`` (on a cold page, on every beat of
       the burst, as for a stream error)
     - SLVERR, cause ``HOST_MEM``
   * - metadata fill error (RRESP not OKAY on the metadata line)
     - SLVERR, cause ``META_FILL``; the entry is not cached and a later access retries
     - SLVERR, cause ``META_FILL``
   * - a compressed block that the burst covers fails stream validation
     - SLVERR on every beat, cause ``STREAM``, whatever the timing of the decode
     - the promotion aborts, so the write gets SLVERR with cause ``STREAM``
   * - a write needs a frame and none can be allocated
     - not applicable
     - SLVERR, cause ``ALLOC``, and ``IRQ_STATUS.ALLOC_FAIL`` is set
   * - a migration that the write waits on is aborted by an error
     - not applicable
     - SLVERR with the migration's cause, never retried
   * - the block is in the fatal state
     - SLVERR, cause ``FATAL_STATE``
     - SLVERR, cause ``FATAL_STATE``

A write whose memory write completes with BRESP not OKAY may have changed the addressed
bytes in DRAM. The reference model treats the bytes written by a write that got SLVERR
because of a memory error as unknown until they are written again.

DRAM layout
-----------

Software places the regions in DRAM before it starts INIT. Every location in DRAM is held
as a 27-bit pointer in units of 512 bytes (byte address = pointer x 512). ``DRAM_PAGES``
gives the DRAM size in 4 KB pages.

.. list-table::
   :header-rows: 1

   * - Region
     - Placement
     - Contents
   * - metadata
     - ``META_BASE``, 16 bytes per host page
     - the entry of host page ``p`` at byte ``META_BASE x 512 + 16 p``
   * - frame pool
     - ``POOL_BASE(0)``, ``POOL_COUNT(0)`` frames of 4 KB
     - hot pages; ``POOL_BASE(0)`` must be a multiple of 8 (4 KB aligned)
   * - extent pools 1 to 5
     - ``POOL_BASE(c)``, ``POOL_COUNT(c)`` extents
     - cold pages in extents of 512 B, 1 KB, 1.5 KB, 2 KB and 3 KB
   * - free stacks 0 to 5
     - ``STACK_BASE(c)``, 4 bytes per item of pool ``c``
     - the free list of pool ``c``

Item ``k`` of pool ``c`` is at pointer ``POOL_BASE(c) + k x U(c)``, where ``U(c)`` is 8, 1,
2, 3, 4 and 6 units for pools 0 to 5. Overlapping regions are a software error that the
block does not detect.

Free stacks
~~~~~~~~~~~

Each pool has a free stack in DRAM and a small cache of pointers on chip. After FLUSH with
the block idle, every pointer of the pool's free list is in DRAM. Entry ``i`` of stack
``c`` is the 32-bit little-endian word at byte ``STACK_BASE(c) x 512 + 4 i``, and holds
the pointer of a free item in bits 26:0 with bits 31:27 zero. Entries ``0`` to
``STACK_DEPTH(c) - 1`` are valid. Items ``BUMP(c)`` to ``POOL_COUNT(c) - 1`` have never been
allocated since INIT and are free as well. The free count is ``STACK_DEPTH(c) +
CACHED(c) + POOL_COUNT(c) - BUMP(c)``.

After FLUSH with the block idle, every item of every pool is owned by exactly one of: one
page whose metadata entry points at it (a hot page owns one frame, a cold page one
extent), or the free list of its pool.

Metadata entry
~~~~~~~~~~~~~~

A metadata entry is 16 bytes, stored little-endian: bit ``n`` of the entry is bit ``n mod
8`` of byte ``n / 8``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``TIER``
     - 0 zero page, 1 hot, 2 cold, 3 invalid
   * - 3:2
     - ``MIG``
     - migration state: 0 none, 1 incompressible (the demotion scanner skips the page until
       it is written), 2 and 3 invalid
   * - 6:4
     - ``CLASS``
     - extent class of a cold page: 0 512 B, 1 1 KB, 2 1.5 KB, 3 2 KB, 4 3 KB, 5 to 7 invalid
   * - 7
     - reserved
     - zero
   * - 34:8
     - ``LOC``
     - frame pointer (hot) or extent pointer (cold)
   * - 39:35
     - reserved
     - zero
   * - 50:40, 61:51, 72:62, 83:73
     - ``LEN0`` to ``LEN3``
     - stored length in bytes of blocks 0 to 3 of a cold page: 1 to 1,023 for an LZ4
       block, 1,024 for a raw block
   * - 89:84
     - ``HOT``
     - hotness count, 0 to 63
   * - 105:90
     - ``EPOCH``
     - epoch in which ``HOT`` was last updated, modulo 65,536
   * - 127:106
     - reserved
     - zero

The all-zero entry is a zero page, so INIT makes every page a zero page. An entry is
invalid, and every access to its page completes with SLVERR (cause ``META``), when any of
the following holds:

* ``TIER`` is 3, ``MIG`` is 2 or 3, ``CLASS`` is above 4, or a reserved bit is set;
* a zero page has a nonzero ``MIG``, ``CLASS``, ``LOC`` or length;
* a hot page has a nonzero ``CLASS`` or length, or ``LOC`` is not a frame of the frame pool
  (``LOC`` below ``POOL_BASE(0)``, ``LOC - POOL_BASE(0)`` not a multiple of 8, or ``LOC +
  8`` above the end of the pool);
* a cold page has ``LOC`` outside its class pool (``LOC`` below its base or ``LOC + U``
  above its end), a length of 0 or above 1,024, a ``MIG`` other than 0, or a length sum
  above the class size.

The hotness fields are statistics. Their value in DRAM is not part of the ordering
contract, and the testbench compares only the other fields, with one exception. The epoch
counter is cleared when INIT is accepted and advances by one every ``EPOCH_LEN`` cycles, and
every access that finds the entry in the metadata cache sets ``EPOCH`` to the counter's
value modulo 65,536, so two accesses ``D`` cycles apart leave stamps that differ by
``D / EPOCH_LEN`` epochs, give or take one. An access first halves ``HOT`` once for every
epoch that has passed since the stamp and then adds one, saturating at 63. The epochs passed
are the counter minus the stamp modulo 65,536, so the count is exact for idle times below
65,536 epochs, reaches zero after six, and an idle time of exactly ``k x 65,536`` epochs is
seen as none. Every accepted request that is not rejected updates the count exactly once,
unless its entry fails validation or its metadata read fails.

Tiers
-----

Zero pages
~~~~~~~~~~

A read of a zero page returns zeros with no memory access. The first write to a zero page
takes a frame from the frame pool, writes 64 zero beats into it, makes the page hot, and
then performs the write. The fill is host traffic, so the bandwidth cap never delays it. The fill is refused when the number of free frames is at or below
``FRAME_RESERVE``. A refused fill completes the write, and every later write to the page
that waited on it, with SLVERR (cause ``ALLOC``), sets ``IRQ_STATUS.ALLOC_FAIL`` and leaves
the page a zero page. A later write tries again.

Hot and cold pages
~~~~~~~~~~~~~~~~~~

A hot page is read and written in its frame. A cold page is read by decompressing the
blocks that the burst covers. A write to a cold page first promotes the page into a frame
and is then performed on the frame. Promotions started by a host write may use the frame
reserve and are refused only when no frame is free. The block also promotes and demotes
pages on its own according to the hotness thresholds and the watermarks. Every migration
ends in exactly one write of the page's metadata entry, and the page's data is never
changed by a migration.

A host write that waits on a promotion, because it started the promotion or reached a page
whose policy promotion is in progress, gets its B within 2,000 cycles of its acceptance,
plus 1,800 cycles for every other migration in progress and every other host write
without its B at that time. The bound holds whatever host cold reads arrive meanwhile and
assumes memory answering at the latency of the performance targets. It is derived from the
order in which the decompressor takes its jobs. Host cold reads go ahead of the
promotion's block jobs until K = 8 host jobs have ended in the promotion's copy phase, and
the promotion's remaining blocks then go first. At 128 cycles to decode a job (1 KB at
8 bytes per cycle, half the decompressor's rate) and 64 cycles to fetch a block of the
promotion, which is fetched only once the block before it has been read, one promotion
costs (K + 4) x 128 + 4 x 64 = 1,792 cycles. The frame write of its last block, the
metadata commit and the write itself add less than 208 cycles. Every migration or write
ahead adds at most one more promotion. A host cold read that arrives after the K-th host
job of a copy phase may wait for the promotion's remaining blocks.

Demotions may be started while ``CTRL.ENABLE`` is set, the block is not in the fatal
state, the cap is not zero, more 3 KB extents than ``EXT_LOW_WM`` are free, and free frames
have fallen below ``FRAME_LOW_WM`` and not yet reached ``FRAME_HIGH_WM``. In that time a scanner reads the metadata region
from DRAM, one 64-byte line at a time, wrapping over the host pages. It offers a hot page
for demotion when its ``MIG`` is none and its ``HOT``, decayed to the current epoch, is at
or below ``THRESH.DEMOTE``. The scanner judges only ``TIER``, ``MIG`` and the decayed
``HOT``, so it can offer a page whose entry fails validation. No migration follows, and the
demotion's metadata fill, if the entry is not cached, logs ``META`` with ID 0 and the page
address. An RRESP error on a scanner read is not logged, and the scanner skips that line.

The scanner sees DRAM only, so during the same time the metadata cache writes back its
dirty entries without evicting them. It visits one set at a time, in cycles in which no
request enters its lookup, and writes each dirty entry of the set as one 64-byte write
with a 16-byte strobe. These writes are host class and are counted as metadata
write-backs (statistics counter 8). A page whose entry is dirty in the cache becomes
eligible once the cache has visited its set and that write has its B, the next time the
scanner reads its line. The visits stop while every cycle brings a request, so under full
host load a dirty entry may stay unseen. Two writes of one entry are never in flight at
once.

A cold page becomes a candidate for a policy promotion when an access leaves its ``HOT`` at
or above ``THRESH.PROMOTE``. Up to 256 candidates wait in the order of those accesses until
their promotion is chosen. Such an access is kept at any rate of accesses, and is ignored
only when its page is already waiting, when the page's policy promotion has been chosen and
has not ended, or when 256 candidates are waiting. A candidate whose page is hot or under
another migration when it is chosen is dropped by the migration engine. It is also dropped
when its promotion would pass the pin limits of its metadata set or the set is reserved for
another page (see Metadata sets under migration). A crossing that meets a full table within
two cycles of another crossing of its page may be ignored although a candidate left in
between. A page whose policy promotion is refused or dropped therefore becomes a candidate
again only at a later access. A waiting candidate is not judged again, so it is promoted
even when its ``HOT`` has decayed or ``THRESH.PROMOTE`` has been raised since it crossed.
INIT discards every candidate and the promotion chosen but not yet taken by the migration
engine.

Policy promotions are started while ``CTRL.ENABLE`` is set, the block is not in the fatal
state, the cap is not zero and more frames are free than both ``FRAME_RESERVE`` and
``FRAME_LOW_WM``. While these conditions hold, waiting candidates are chosen oldest first,
and at most eight chosen policy promotions are unfinished at any time. The frame request
of a policy promotion is refused when the free frames are at or below the higher of the
two, which happens when other allocations have taken frames since it was started. A
demotion first takes a 3 KB extent, and that request is refused only when no 3 KB extent
is free. Once the page is compressed, the demotion asks for an extent of the class that
fits, and when that class has none free the page is stored in the 3 KB extent it already
holds. A refused policy migration ends without an error record and leaves the page as it
was. A host write that waited on a refused policy promotion is then taken as a write to a
cold page, and starts a promotion of its own. No other allocation request is refused. A
request to a pool whose free items are all in its DRAM stack waits for a refill and is not
refused. When that refill fails, the pointers of the stack line it read no longer count as
free. The request is then refused if the free count has fallen to its limit, so a write
that waits on the fill or promotion gets SLVERR with cause ``ALLOC``, and otherwise it
waits for the next refill.

Memory traffic of policy migrations (migration class) is limited by the bandwidth cap.
Every ``CAP_INTERVAL`` cycles the block adds ``CAP.BEATS`` tokens, at most 128 at a time,
to a bucket that holds at most 128, and a migration-class burst of ``n`` beats is issued
only when the bucket holds more than ``n - 1`` tokens, which it then takes. Over any
window of ``T`` cycles the migration-class beats issued (statistics counter 20) are
therefore at most ``128 + min(CAP.BEATS, 128) x (T / CAP_INTERVAL + 1)``. With
``CAP.UNLIMITED`` set the bucket does not apply. With ``CAP.UNLIMITED`` clear and
``CAP.BEATS`` zero (the cap is zero) no policy migration is started, and the traffic of those already in flight is no longer limited, so they
finish. Host traffic and migrations that a host write waits on are never limited.

Host-class requests are always issued ahead of migration-class requests. Reads and writes
are arbitrated apart. Migration-class requests that can issue in the same cycle are
granted in rotation by source (the demotion scanner, the compressor, the promotion fetch
and the copy writes), so a source that stays ready is passed over at most once by each
other ready source before it is issued.

Metadata sets under migration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The metadata cache holds four entries of each set, a set being the pages whose numbers
agree in bits 8:0. A migration keeps its page's entry in the cache from its start to its
commit or abort. Policy migrations hold at most two entries of one set and host-triggered
migrations (zero-page fills and promotions started by a write) a third, so a set is never
fully pinned. A migration that would pass these limits is not started. A host write that
needs it waits and is retried after the next metadata read, metadata write-back or
migration end in the block, and a policy offer is dropped.

A request to another page of the set takes the fourth entry. While that entry waits for
its own metadata read, the request waits and is retried in the same way. It also waits
while the entry is dirty and every write-back buffer is in use, or while 16 metadata reads
are in flight.

The first host request that finds no entry of its set to take reserves the set for its
page, unless a page already holds the reservation. Until a host request finds the reserved
page's entry in the cache, no other page takes an entry of that set or starts a migration
in it. Such a request waits and is retried when the reservation ends, and a policy offer
is dropped. While the reservation is held, a request to any other page also waits while 15
metadata reads are in flight, or while the entry it would take is dirty and only one
write-back buffer is free, because the last of each is kept for the reserved page. The
reservation also ends when the page's metadata read fails, and at INIT. In the fatal state
it ends when a request to the page is answered. Requests to other pages are served after
it, in no fixed order.

Once a migration of the set has ended, the reserved page's entry is found within 2,048
cycles, or in the fatal state its request is answered within that time. A reservation made
while no entry of the set is held by a migration has the same guarantee within 4,096 cycles
of the request that made it. Both bounds hold as long as these hold from the end of the
migration, or from the reservation, on:

* every metadata read is answered within 256 cycles;
* every metadata write-back is answered within 256 cycles;
* no host request to another page waits to be retried.

The first two are counted from the first cycle in which the metadata cache asks the memory
port for the read or write-back, so the wait at the memory port for arbitration and a free
ID is included. The second also covers a write-back of the reserved page's own entry,
because the read of that entry waits for its B. The third is needed because retried
requests are replayed oldest first and every metadata read, write-back or migration end
wakes all of them, so requests accepted earlier can keep the reserved page's request from
being replayed for as long as they are refused. It covers requests that wait for a miss
register, a write-back buffer or an entry of their set, requests to the reserved set, and
host writes that wait to start a migration. Without these conditions the reserved page is still
served, but with no bound.

Commands
--------

Software programs the layout, sets ``CMD.INIT`` and waits until ``STATUS.INIT_BUSY`` is
clear. INIT is accepted only while ``CTRL.ENABLE`` is clear and ``STATUS.IDLE`` is set.
It checks the layout, writes zeros over the whole metadata region through the memory port,
empties every free stack, sets every pool's bump index to zero, invalidates the metadata
cache and clears the fatal state. INIT leaves the error log and the statistics counters as
they are. An accepted INIT first clears ``STATUS.INITIALIZED``,
``STATUS.INIT_CFG_ERR`` and ``STATUS.INIT_MEM_ERR``. INIT fails, sets
``STATUS.INIT_CFG_ERR`` (or ``STATUS.INIT_MEM_ERR`` for a memory error) and leaves
``STATUS.INITIALIZED`` clear when any of these holds:

* ``HOST_PAGES`` is below 256 or above 2^26, or ``DRAM_PAGES`` below 256 or above 2^24;
* ``POOL_BASE(0)`` is not a multiple of 8, or ``POOL_COUNT(0)`` is below 16;
* a region (metadata, a pool, a stack) does not lie inside ``DRAM_PAGES x 8`` units;
* a BRESP error occurs while the metadata region is cleared.

An INIT that fails a layout check makes no memory access.

``CTRL.ENABLE`` can be set only while ``STATUS.INITIALIZED`` is set and no command is busy.
A write that sets it at another time is ignored and logged (cause ``CMD_REFUSED``). While ENABLE is clear, every new host request is rejected
with SLVERR, requests already accepted finish, and no policy migration is started. A
zero-page fill or promotion that an accepted write needs is still started, so the write
completes as it would have with ENABLE set. Migrations in flight when ENABLE is cleared
finish as well, so ``STATUS.IDLE`` is set only once they have ended.

FLUSH writes every dirty metadata entry back to DRAM and spills every cached free pointer to
its stack. It is accepted under the same conditions as INIT, and only after an INIT has
succeeded. A write that sets both command bits is refused. After FLUSH completes with the
block idle, DRAM holds the whole metadata and free-list state as laid out above. A command
written while another is busy is refused as well. A command
that is not accepted is ignored, counted and logged (cause ``CMD_REFUSED``). Completion of
INIT or FLUSH sets ``IRQ_STATUS.CMD_DONE``.

The block is idle when no host request is outstanding, no migration is in flight and no
memory transfer is outstanding. ``STATUS.IDLE`` reads 0 while INIT or FLUSH is busy.

A command is judged by the state of the block in the cycle of its APB access phase. It is
refused when that cycle comes before the last response of an outstanding memory transfer
(its B or last R beat) or is the cycle of that response. The block becomes idle a few
cycles after that response, and whether a command written in those cycles is accepted is
free. A read of ``STATUS`` returns the state of its setup phase, so a command written after
``STATUS.IDLE`` was read as set is still refused if a host request arrived in between, even
one that is rejected. Whether a command is accepted when a host request is accepted in the
cycle of its access phase is free. Since INIT and FLUSH are accepted only while
``CTRL.ENABLE`` is clear, such a request is rejected, and its response is sent either way.

Fatal state
-----------

A BRESP error on a metadata write-back or a free-stack spill, or an RRESP error on a
free-stack refill, loses state that DRAM was trusted to hold. The block then enters the
fatal state: ``STATUS.FATAL`` and ``IRQ_STATUS.FATAL`` are set, every host request,
including requests already accepted and not yet answered, completes with SLVERR, and no
migration is started. Requests rejected at acceptance or answered by the pipeline are
logged with cause ``FATAL_STATE``. Requests already past the pipeline get SLVERR on every
response beat queued after the fatal state began, with zero read data and no record of
their own. Beats already in the output queues (at most three R beats and one B) are sent
as they were. Only INIT leaves the fatal state, which is cleared when INIT is accepted,
whether or not the INIT then succeeds.

A migration in flight when the fatal state begins that has not yet asked for its frame or
extent ends without one, and a write waiting on it gets SLVERR with cause
``FATAL_STATE``. A migration past that point finishes and writes the metadata entry, which
changes no host data. A write waiting on it is answered when it ends, by the request
pipeline, with SLVERR and a record of cause ``FATAL_STATE``. A write-back or spill error during FLUSH enters the fatal state, and
the FLUSH still runs to its end and sets ``IRQ_STATUS.CMD_DONE``, after which DRAM holds
no defined image. FLUSH is also accepted in the fatal state, under the conditions given in
Commands. It runs to its end without an error record and sets ``IRQ_STATUS.CMD_DONE``, the
block stays in the fatal state, and DRAM again holds no defined image.

The fatal state leaves ``STATUS.INITIALIZED`` set, so ``CTRL.ENABLE`` can still be cleared
and set under the rules given in Commands. Host requests are rejected with cause
``FATAL_STATE`` whatever its value.

Reset
-----

The block has one clock and one reset. Reset returns all on-chip state to idle, clears
every register to its reset value and loses dirty metadata and cached free pointers. An
INIT or FLUSH in progress is abandoned and leaves DRAM partly written. Software must run
INIT after every reset. INIT also clears host-visible memory to zeros.
The host and memory interconnect are reset together with the block, as AXI requires. Every
output comes from a register or from logic on registers, and no input reaches an output in
the same cycle. From the first clock edge at which ``i_rst_n`` is sampled low until it is
released, every READY and VALID output is low and ``o_irq`` is low. A transfer is accepted
at the earliest in the first cycle after ``i_rst_n`` is sampled high, on every port,
including the register port. A handshake that completes at the first edge at which
``i_rst_n`` is sampled low is dropped by the block, and the APB requester, like the
interconnects, must be reset with the block, so an APB access never spans a reset.

Registers
---------

Every register is 32 bits wide. Fields not listed read as zero and ignore writes.
``PSTRB`` is honoured per byte. The layout registers (``HOST_PAGES``, ``DRAM_PAGES``,
``META_BASE``, ``POOL_BASE``, ``POOL_COUNT`` and ``STACK_BASE``) take writes only while
``CTRL.ENABLE`` is clear and no command is busy, and ignore them otherwise. Software must
run INIT after it writes a layout register and before it sets ``CTRL.ENABLE``, because
INIT checks and clears only the layout it finds. The block does not enforce this. A write
to a read-only register is ignored without an error. The run-time registers (``FRAME_RESERVE``,
the watermarks, ``EPOCH_LEN``, ``THRESH``, ``CAP`` and ``CAP_INTERVAL``) can be written at
any time. A new value applies to decisions made after the write's access phase, and the
cycle from which each unit uses it is free. A migration already started is not judged again
against it, except that its allocation request is judged when it is made. A read returns
the value of the register in the cycle of its setup phase, before any update made in that
cycle. ``FREE_COUNT``, ``STACK_DEPTH``, ``BUMP`` and ``CACHED`` are read one at a time, so
they satisfy the free count formula with one another only while the block is idle. Access
types are RW (read and write), RO (read only, writes ignored), W1S (write 1 to start, reads
0) and W1C (write 1 to clear).

.. list-table::
   :header-rows: 1
   :widths: 10 20 40 10 10

   * - Offset
     - Name
     - Fields
     - Access
     - Reset
   * - 0x000
     - ``ID``
     - 3:0 ``MINOR`` and 7:4 ``MAJOR``, the release (1.0), 31:8 ``PART``, 0x424943
       ("BIC" in ASCII)
     - RO
     - 0x42494310
   * - 0x004
     - ``CTRL``
     - 0 ``ENABLE``
     - RW
     - 0
   * - 0x008
     - ``CMD``
     - 0 ``INIT``, 1 ``FLUSH``
     - W1S
     - 0
   * - 0x00C
     - ``STATUS``
     - 0 ``IDLE``, 1 ``INITIALIZED``, 2 ``INIT_BUSY``, 3 ``FLUSH_BUSY``, 4 ``FATAL``,
       5 ``INIT_CFG_ERR``, 6 ``INIT_MEM_ERR``
     - RO
     - 0x1
   * - 0x010
     - ``HOST_PAGES``
     - 26:0 host size in 4 KB pages
     - RW
     - 0
   * - 0x014
     - ``DRAM_PAGES``
     - 24:0 DRAM size in 4 KB pages
     - RW
     - 0
   * - 0x018
     - ``META_BASE``
     - 26:0 pointer of the metadata region
     - RW
     - 0
   * - 0x020
     - ``FRAME_RESERVE``
     - 27:0 frames kept for host-triggered migrations
     - RW
     - 0
   * - 0x024
     - ``FRAME_LOW_WM``
     - 27:0 free frames below which demotions start, and at or below which policy
       promotions stop
     - RW
     - 0
   * - 0x028
     - ``FRAME_HIGH_WM``
     - 27:0 free frames at which demotions stop (demotions already admitted finish, so the
       free count can end up to eight above it)
     - RW
     - 0
   * - 0x02C
     - ``EXT_LOW_WM``
     - 27:0 free 3 KB extents at or below which no demotion is started
     - RW
     - 0
   * - 0x030
     - ``EPOCH_LEN``
     - 31:0 cycles per hotness epoch, 0 stops the epoch counter
     - RW
     - 0
   * - 0x034
     - ``THRESH``
     - 5:0 ``PROMOTE``, 13:8 ``DEMOTE``
     - RW
     - 0
   * - 0x038
     - ``CAP``
     - 15:0 ``BEATS`` added per interval, 31 ``UNLIMITED``
     - RW
     - 0x80000000
   * - 0x03C
     - ``CAP_INTERVAL``
     - 15:0 interval in cycles (0 acts as 1)
     - RW
     - 1
   * - 0x040 + 16c
     - ``POOL_BASE(c)``
     - 26:0 pointer of pool ``c`` (0 frames, 1 to 5 extent classes)
     - RW
     - 0
   * - 0x044 + 16c
     - ``POOL_COUNT(c)``
     - 27:0 number of items in pool ``c``
     - RW
     - 0
   * - 0x048 + 16c
     - ``STACK_BASE(c)``
     - 26:0 pointer of the free stack of pool ``c``
     - RW
     - 0
   * - 0x100 + 16c
     - ``FREE_COUNT(c)``
     - 27:0 free items of pool ``c``
     - RO
     - 0
   * - 0x104 + 16c
     - ``STACK_DEPTH(c)``
     - 27:0 valid entries of the stack in DRAM
     - RO
     - 0
   * - 0x108 + 16c
     - ``BUMP(c)``
     - 27:0 items allocated at least once since INIT
     - RO
     - 0
   * - 0x10C + 16c
     - ``CACHED(c)``
     - 27:0 free pointers held on chip
     - RO
     - 0
   * - 0x200 + 8n
     - ``STAT_LO(n)``
     - 31:0 low word of statistics counter ``n``, a write of any value with at least one
       strobe set clears the counter
     - RW
     - 0
   * - 0x204 + 8n
     - ``STAT_HI(n)``
     - 15:0 high bits of statistics counter ``n`` as latched by the last read of
       ``STAT_LO(n)``
     - RO
     - 0
   * - 0x300
     - ``ERR_COUNT``
     - 15:0 errors logged since the last clear (saturating), 31 ``OVERFLOW``
     - RO
     - 0
   * - 0x304
     - ``ERR_CLEAR``
     - 0 clears the count, the overflow flag and both records
     - W1S
     - 0
   * - 0x310
     - ``ERR_FIRST_INFO``
     - 4:0 cause, 8 valid, 31:16 ID of the first error since the last clear
     - RO
     - 0
   * - 0x314
     - ``ERR_FIRST_ADDR_LO``
     - 31:0 address bits 31:0
     - RO
     - 0
   * - 0x318
     - ``ERR_FIRST_ADDR_HI``
     - 5:0 address bits 37:32
     - RO
     - 0
   * - 0x320 to 0x328
     - ``ERR_LAST_*``
     - the same three words for the most recent error
     - RO
     - 0
   * - 0x340
     - ``IRQ_STATUS``
     - 0 ``ALLOC_FAIL``, 1 ``ERROR``, 2 ``FATAL``, 3 ``CMD_DONE``, 4 ``DECODE``
     - W1C
     - 0
   * - 0x344
     - ``IRQ_ENABLE``
     - the same bits
     - RW
     - 0

``OVERFLOW`` is set when errors arrive that would take the count past 0xFFFF. When several errors
arrive in one cycle, all are counted, and the one from the lowest-numbered source is
recorded. Every source but the host AXI front end reports at most one error in a cycle.
The host AXI front end logs its rejections one per cycle in acceptance order, so
when a write and a read are rejected in one cycle the write's record comes first. The error
address is the host byte address of the request where there is one
(for a request answered after acceptance, the address of the first line of its line
range, and for a request rejected at acceptance its AxADDR as given), and otherwise the DRAM
byte address concerned (zero-extended). A record of the metadata cache made at a fill
(``META`` or ``META_FILL``) carries the host address of the page (page x 4096) and ID 0. A
``FATAL_WB`` record carries the DRAM address of the metadata line and ID 0. A
``CMD_REFUSED`` record and an ``INIT_CFG`` record of a layout check carry address zero, and
an ``INIT_CFG`` record of a BRESP error on the clear carries the byte address of the metadata
region.
The sources are numbered, lowest first: the host AXI front end, the request pipeline, the
metadata cache, the allocator, the migration engine, and the register block's
own records (a refused command or ``CTRL.ENABLE`` setting before an INIT failure). The ID
is the host AXI ID of the request where there is one, and otherwise zero, with these exceptions. A
``CMD_REFUSED`` record carries in its ID bit 0 for INIT, bit 1 for FLUSH and bit 2 for a
refused setting of ``CTRL.ENABLE``. An ``INIT_CFG`` record carries a mask of the failed
checks: bit 0 host size, bit 1 DRAM size, bit 2 frame base alignment, bit 3 fewer than 16
frames, bit 4 metadata region, bit 5 a pool region, bit 6 a free stack, bit 15 a BRESP
error on the clear. A ``FATAL_SPILL`` or ``FATAL_REFILL`` record carries the pool number as
ID. A record of a migration carries the page address and, as ID, the
migration slot. An allocation failure or a migration error is therefore logged once by the
migration, and once more for every write that waited on it and is answered with SLVERR,
with that request's address and ID.

When a clear meets an event in the same cycle, the event is kept. A write of 1 to an
``IRQ_STATUS`` bit in the cycle in which its event occurs leaves the bit set, and an
``ERR_CLEAR`` in the cycle in which errors arrive leaves those errors counted and recorded
as both first and last. The exception is a statistics counter, which reads zero after a
clear in the cycle of an increment.

Error causes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Raised when
   * - 1
     - ``BURST``
     - an unsupported burst is rejected
   * - 2
     - ``RANGE``
     - a request beyond ``HOST_PAGES`` is rejected
   * - 3
     - ``DISABLED``
     - a request arrives while ``CTRL.ENABLE`` is clear
   * - 4
     - ``META``
     - a metadata entry fails validation (logged at the fill and at every access)
   * - 5
     - ``META_FILL``
     - a metadata line read returns RRESP not OKAY (logged at the fill and for every
       request answered with SLVERR because of it)
   * - 6
     - ``HOST_MEM``
     - a host data transfer returns RRESP or BRESP not OKAY
   * - 7
     - ``STREAM``
     - a compressed block fails validation, which an LZ4 block does when an offset is zero
       or reaches before the block start, a length runs past the stored bytes or past 1,024
       output bytes, the stored bytes do not decode to exactly 1,024 bytes, the block ends
       with a match, or a match starts less than 12 bytes before the end or ends less than
       5 bytes before it
   * - 8
     - ``ALLOC``
     - a write needs a frame and none can be allocated
   * - 9
     - ``CMD_REFUSED``
     - INIT or FLUSH is written while not accepted, or a write sets ``CTRL.ENABLE`` while
       it cannot be set
   * - 10
     - ``INIT_CFG``
     - INIT finds an invalid layout or a BRESP error on the clear
   * - 11
     - ``MIG_MEM``
     - a memory error during a migration aborts it
   * - 12
     - ``FATAL_WB``
     - a metadata write-back returns BRESP not OKAY
   * - 13
     - ``FATAL_SPILL``
     - a free-stack spill returns BRESP not OKAY
   * - 14
     - ``FATAL_REFILL``
     - a free-stack refill returns RRESP not OKAY
   * - 15
     - ``FATAL_STATE``
     - a host request is refused in the fatal state

Interrupts
~~~~~~~~~~

Each bit of ``IRQ_STATUS`` is set by the event below and stays set until software writes 1
to it.

.. list-table::
   :header-rows: 1

   * - Bit
     - Set when
   * - ``ALLOC_FAIL``
     - an error with cause ``ALLOC`` is logged
   * - ``ERROR``
     - any error is logged, whatever its cause or source
   * - ``FATAL``
     - an error with cause ``FATAL_WB``, ``FATAL_SPILL`` or ``FATAL_REFILL`` is logged, which
       also enters the fatal state
   * - ``CMD_DONE``
     - INIT or FLUSH completes, including an INIT that fails
   * - ``DECODE``
     - an error with cause ``STREAM`` is logged

Statistics counters
~~~~~~~~~~~~~~~~~~~

Each counter is 48 bits and wraps. A read of ``STAT_LO(n)`` latches the high bits of counter
``n``, and ``STAT_HI(n)`` returns the latched bits as long as no other ``STAT_LO`` register
has been read and no counter has been cleared since. Otherwise it returns the current high
bits of the counter.
Software reads ``STAT_LO(n)`` and then ``STAT_HI(n)`` to get a consistent 48-bit value.

.. list-table::
   :header-rows: 1

   * - n
     - Counts
   * - 0, 1, 2
     - host reads served from a zero, hot and cold page
   * - 3, 4, 5
     - host writes to a zero, hot and cold page (a write that starts a fill or promotion
       counts once more when it is replayed, and a write that waits on a migration started
       by another request counts once, in the tier it is performed in)
   * - 6, 7, 8
     - metadata cache hits, misses and write-backs
   * - 9, 10, 11
     - zero-page fills, promotions and demotions committed (a page demoted to a zero page
       counts as a demotion)
   * - 12, 13
     - demotions aborted by a host write, migrations aborted by an error
   * - 14
     - zero-page fills and promotions started by host writes whose frame request is
       refused, one for each refused fill or promotion however many writes it answers with
       SLVERR (refusals of policy migrations are not counted)
   * - 15
     - 64-byte lines of page data read by the compressor (64 per page)
   * - 16
     - 64-byte lines of compressed data read out of the compressor's staging buffer for an
       extent
   * - 17
     - 64-byte beats of compressed data read by the decompressor, raw blocks included
   * - 18
     - 64-byte lines written out by the decompressor, 16 for every block decoded, including
       lines that the read does not return
   * - 19
     - blocks that failed stream validation (a memory error on the fetch is not counted)
   * - 20
     - migration-class memory beats
   * - 21
     - host requests rejected at acceptance

Counters 15 to 18 count 64-byte units, and the byte count is the counter value times 64.
Counter 16 includes the unused end of the last line of a page, and counter 17 includes the
bytes of neighbouring blocks in the first and last beat of each block. Lines read for a
demotion that is later abandoned are counted.

Where requests meet
-------------------

The following cases have a defined outcome.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - a read and a write to overlapping bytes, any IDs
     - the read sees the write exactly when the write was accepted first
   * - two writes to overlapping bytes
     - the later-accepted write's bytes remain
   * - writes to different lines of one zero or cold page, back to back
     - exactly one migration of the page is started, every write takes effect
   * - a read of a page whose zero-page fill or promotion is in progress
     - served from the old location (zeros or the compressed data), except that a read
       whose line range overlaps that of an earlier write waiting on the migration waits
       for that write and is then served from the new frame. When the fill or promotion is
       refused or aborted, that write has no effect and the read is answered as if the write
       had not been made, with no error record of its own.
   * - a write to a page whose zero-page fill or promotion is in progress
     - waits for the migration and is then performed on the new frame. A write that looks up
       the page after a refused or aborted fill or promotion has ended starts a new one,
       and whether a write accepted while the migration ends waits on it or starts a new
       one is free.
   * - writes that need a zero-page fill or promotion while eight migrations are in flight
     - the block runs at most eight migrations at a time. Such a write waits until one
       ends and then starts its own, and it is never refused for want of a migration.
   * - a policy promotion or demotion offered for a page that a migration already holds, or
       for a page that has left the tier it was offered from
     - the offer is dropped, so a page is in at most one migration at a time and each
       promotion counts once in statistics counter 10
   * - a read of a page being demoted
     - served from the frame until the demotion writes the metadata entry and from the
       page's new location after it, and the demotion goes on (counter 12 counts writes
       only)
   * - a write to a page being demoted
     - performed on the frame, the demotion is abandoned and the page stays hot. A write
       that looks up the page after the demotion has written the metadata entry is a
       write to a cold or zero page.
   * - frame requests of several fills or promotions, or extent requests of several
       demotions, in flight together
     - decided one at a time, each against the free count that the earlier grants and
       releases left, in an order that is free, so where frames run out it is free which
       of two writes in flight together gets SLVERR, and where 3 KB extents run out it is
       free which demotion is refused
   * - a frame or extent released by a migration and a request for one
     - the item counts as free, in ``FREE_COUNT`` and for the refusal rules alike, from
       a cycle after the releasing migration has written the metadata entry, and the
       choice of that cycle is free
   * - requests to one page that wait on a metadata read that fails
     - every one is answered with SLVERR (cause ``META_FILL``). A request that looks the
       page up after the failure starts a new read. Each page's miss makes its own read of
       the metadata line, so a request to another page of that line never waits on it.
   * - INIT or FLUSH while host traffic or migrations are in flight
     - refused and logged, nothing changes
   * - a host request while ENABLE is clear
     - SLVERR, nothing changes

The order among responses of different IDs, the order of memory transfers on the memory
port, the choice of frames and extents, the timing of migrations and the hotness fields are
free and are not checked by the testbench.
