Formal verification
===================

Two groups of properties are proved with SymbiYosys at small sizes: exclusive ownership of
allocator items, and per-ID response order at the host port. Each group has one harness
(``dv/formal/bic_alloc_formal.sv`` and ``dv/formal/bic_host_order_formal.sv``) that drives
the unmodified RTL from free inputs, models the neighbouring units, and keeps its own record
of what the design must do. Every property is written twice in the harness: as a clocked
``assert property`` of one expression, which is what Yosys takes through ``read_slang``, and
as a concurrent assertion that Verilator checks. Verilator runs the same harness under random
stimulus for 20,000 cycles per seed with ``--assert``.

``make -C dv/formal formal`` runs every proof and cover task into ``build/formal`` and then
the Verilator runs. The target fails when a proof fails, ends undecided or times out
(``PROOF_TIMEOUT``, 1,800 s per task), when a cover point is not reached, and when a
Verilator run stops on an assertion or does not reach its stimulus minimums.
``make -C dv/formal formal-sim`` runs only the Verilator part.

Allocator ownership
-------------------

The harness instantiates ``bic_alloc`` with the frame pool configured and the other five
pools empty. The pool holds five frames, so the whole free stack fits in one stack line. The
pointer cache keeps its built-in size of 32 slots, because the line size of 16 pointers is not
a parameter. With five items the cache never reaches its spill mark, so lines move to DRAM
only on FLUSH and come back by refill after the next request.

The harness keeps one bit per item, set when an allocation returns the item and cleared when
the item is freed. It frees only outstanding items, holds an allocation request until it is
taken, and issues INIT and FLUSH only while ``o_idle`` is high, as the register block does.
The stack line is a small memory in the harness that answers the read and write requests
after a delay chosen by the solver, of at most three cycles per handshake and per response.
A spilled line is written into the memory only when its B is sent, the latest point a
memory may choose. Memory errors are not injected, because a refill error deliberately drops
items and ends in the fatal state.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``alloc_unique``
     - An allocation that succeeds returns an item of the pool that is not outstanding.
   * - ``free_count_match``
     - After INIT the frame pool's free count equals the number of items that are not
       outstanding (an item whose response is in flight counts as outstanding). Before INIT
       it is zero.
   * - ``refuse_rule``
     - An allocation succeeds exactly when the free count at acceptance is above the floor of
       its kind (the reserve for zero-page fills, the higher of reserve and low watermark for
       policy promotions, zero otherwise).
   * - ``alloc_wait``
     - A waiting allocation is taken within 12 cycles, outside FLUSH.
   * - ``stack_line``
     - Every refill and spill is one beat of host class to the frame stack's line, with the
       pool's context, and writes no word beyond the pool.

Together, ``alloc_unique``, ``free_count_match`` and ``refuse_rule`` mean that a freed item
comes back. While any item is free, an allocation succeeds, and it returns an item that is not
outstanding, so a run of allocations without frees hands out every free item before one is
refused.

The cover points show a refill, a spill, a refused allocation after INIT, and an item handed
out a second time after it was freed.

Host port order
---------------

The harness instantiates ``bic_host_axi`` with ``ID_W`` of 1, so two IDs, and allows at most
three reads and three writes outstanding at the host port. It models the request pipeline
and the memory port. Every accepted request may be completed with an error or zero response,
or served from memory. A read receives its beats in order, possibly interleaved with other
reads' beats. A write is granted, its beats are taken from the write data stream in grant
order, and its memory response follows. All of this happens in an order and with delays
chosen by the solver. Requests are rejected at acceptance for a narrow beat, a FIXED burst
or a page beyond the host size.

Each outstanding request of a direction carries a key (0 to 3) that no other outstanding
request of that direction uses. A read's key is its AXI length and its page, and a write's
key is its page, so the pipeline model learns the key from the intake queue. The harness
keeps a queue of keys per ID in acceptance order and records the outcome of every key. The
tag count is fixed at 64 per direction by the package, so the proof runs on the full tag
tables. The read and write data buffers are replaced by a stand-in whose read data is a free
value in every cycle (``dv/formal/bic_ram_1r1w_free.sv``), so R data from the buffer is not
checked.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``r_order``
     - Every R beat of an ID belongs to the oldest open read of that ID. RLAST is set on
       exactly the beat that ends that read's length. A rejected read carries its rejection
       response, a completed one the completion response with zero data, and a read served
       from memory OKAY, only after the memory beat with the same index has arrived.
   * - ``r_no_interleave``
     - Once an R burst has started, R carries its ID until RLAST.
   * - ``b_order``
     - Every B of an ID belongs to the oldest open write of that ID. It is sent only after
       that write was rejected, completed or answered by memory, and carries that response.
   * - ``model_tags``
     - The modelled tags suffice, because no tag above 3 enters the intake queue.

The cover points show a read and a write of one ID being answered while a younger request of
that ID had already been served by the pipeline model.

Results
-------

The figures below were measured with ``make -C dv/formal formal`` on a shared eight-core
machine. BMC depth counts clock cycles from the first cycle of reset.

.. list-table::
   :header-rows: 1

   * - Group
     - Size
     - Engine
     - Depth
     - Result
     - Time
   * - Allocator ownership, proof
     - 1 pool, 5 items, 32-slot cache
     - smtbmc, yices
     - 16 (BMC)
     - pass
     - 64 s
   * - Allocator ownership, cover
     - as above
     - smtbmc, yices
     - 16
     - all 4 reached
     - 16 s
   * - Host port order, proof
     - 2 IDs, 3 reads and 3 writes, 64 tags each way
     - abc bmc3
     - 9 (BMC)
     - pass
     - 192 s
   * - Host port order, cover
     - as above
     - smtbmc, yices
     - 12
     - both reached
     - 180 s

The Verilator runs use seeds 1, 2 and 3, with 20,000 cycles each, and all six pass. The whole
target, ``make formal`` at the top level, took 9 min 31 s while other builds loaded the
machine.

The cover points are reached at these cycles: a refused allocation and a reused item at 7, a
spill at 9, a refill at 15, a read answered after a younger one was served at 7, and the same
for a write at 8. To check that the depths are useful, two faults were planted in copies of
the RTL. A free written into the wrong cache slot fails ``alloc_unique`` at cycle 8, and a
write that is never blocked behind an older write of its ID fails ``b_order`` at cycle 7.

Limits
------

Both proofs are bounded. An unbounded proof of the allocator with ``abc pdr`` did not close
in 23 minutes (2,183 latches, mostly the 32 cache slots of 27 bits). The depths reach the
scenarios that the cover points show, but an allocator fault that needs a flush, a refill
and more than 16 cycles, or an order fault that needs more than 9, is found only by the
Verilator runs. The allocation wait bound of 12 cycles is checked by the Verilator runs,
where the longest wait seen is 10. The proof is too short to reach it after a flush.

A failing ``abc bmc3`` run is reported without a counterexample trace, because SymbiYosys
cannot convert the witness of this design. Running the prove task with ``smtbmc yices`` gives
the trace.

The allocator proof does not reach the cache spill mark, the second stack line or refill
errors. The host port proof does not cover WRAP bursts, bursts longer than four beats,
R data read from the buffer, or memory read errors, and it runs with ENABLE set and without
the fatal state. Its pipeline model serves every read from memory, so the inputs by which a
cold read gives its buffer space back and takes it again are tied to zero, and the order of
cold reads is checked only in simulation.
