==============================================
Coalinga-FC2 Verification
==============================================

1 Checks
========

The block is checked by self-checking unit and top-level testbenches, by
concurrent assertions in bound checkers, and by formal proofs of the units
whose correctness rests on ownership, order or a bounded wait. The top-level
testbench compares every completion and placed byte with the reference model.
The checkers are bound with ``bind`` to every instance of their module, in the
unit testbenches and in the top-level testbench.

The checkers that carry the proved properties are listed below.

.. list-table::
   :header-rows: 1
   :widths: 32 30 38

   * - Checker
     - Bound to
     - Runs in
   * - ``cfx_fifo_checker``
     - ``cfx_fifo``
     - common, RX, login, placement and reclaim unit tests, top-level tests
   * - ``cfx_tracker_free_list_checker``
     - ``cfx_tracker_free_list``
     - sequence tracker unit tests, top-level tests
   * - ``cfx_xlookup_free_checker``
     - ``cfx_xlookup_free``
     - exchange lookup unit tests, top-level tests
   * - ``cfx_uns_alloc_checker``
     - ``cfx_uns_alloc``
     - host queue unit tests, top-level tests
   * - ``cfx_axi_arbiter_checker``
     - ``cfx_axi_arbiter``
     - AXI manager unit tests, top-level tests
   * - ``cfx_timer_wheel_checker``
     - ``cfx_timer_wheel``
     - timer wheel unit tests, top-level tests
   * - ``cfx_reclaim_map_checker``
     - ``cfx_reclaim_map``
     - login reclaim unit tests, top-level tests

2 Formal Proofs
===============

2.1 Method
----------

Each proved unit has a wrapper in ``dv/formal`` that instantiates it at the
smallest size at which its property can fail, and a SymbiYosys file of the
same name, whose tasks are the jobs of ``make formal``. The unit inputs are free. The wrapper holds reset in the first
cycle, and reset can be asserted again at any later cycle. Properties are
immediate assertions under the clock, which is the form Yosys proves. The
same properties are written as concurrent assertions in the unit's checker,
under the same names, so the simulations check them at full size.

Where a property speaks of one index, SSB or slot, the solver chooses it. It
is held in a register that has no reset and keeps its value, because the
``anyconst`` attribute is not read by the ``read_slang`` front end. Every
reachable choice is covered by the proof.

The k-induction jobs add assertions on internal state (prefixed ``h_``) that
make the properties inductive. They state where each free index, armed bit or
queued update is held, and they are proved along with the properties. The
``abc pdr`` jobs find their own invariants.

Every SymbiYosys file also has a cover task. It reaches the cover statements
of its wrapper (prefixed ``c_``), which show that the assumptions leave the
interesting cases reachable and that each wait bound is reached, the timer
wheel's for bit 1. These bounds are therefore exact.

2.2 Environment Rules
---------------------

The proofs assume the rules below of the logic around each unit. Each rule is
also an assertion of the unit's checker, so every simulation checks that the
block keeps it. The staging rate of the ESB free list is the exception, and is
a cover point.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Rule
   * - ``cfx_tracker_free_list``
     - An index is popped only while ``available`` is high and is returned only by its holder (``a_pop_available``, ``a_push_held``).
   * - ``cfx_xlookup_free``
     - An index is taken only while ``ready_valid`` is high and is returned only by its holder, and two returns in one cycle carry different indices (``a_take_ready``, ``a_free_held``, ``a_return_held``, ``a_returns_distinct``). For the staging bound, two returns in one cycle follow a cycle with none.
   * - ``cfx_uns_alloc``
     - The host moves ``UNS_CONSUMER`` only over reserved slots (``a_consume_reserved``). It may pass a slot whose descriptor is written before the fill has advanced ``UNS_PRODUCER``.
   * - ``cfx_timer_wheel``
     - Arms name an SSB of the build (``a_arm_index_range``).
   * - ``cfx_reclaim_map``
     - An offered update and a walk request are held until taken, and update index and slot bits above the build's counts are zero (``a_update_held``, ``a_walk_held``, ``a_update_range``).

2.3 Results
-----------

The table below lists every proof of ``make formal`` with the time measured on
an eight-core machine shared with other jobs (load average about 8). Every proof is complete, by
``abc pdr`` or by k-induction with ``smtbmc``. No job is a bounded check, and
no property failed on the design.

.. list-table::
   :header-rows: 1
   :widths: 17 17 40 14 6 6

   * - Unit
     - Size
     - Properties
     - Engine
     - Result
     - Time
   * - ``cfx_fifo``
     - depth 2, width 2
     - count follows the transfers, no overflow, ready and valid from the count, held output, empty after reset, data leave in order with nothing lost or duplicated (against a reference queue)
     - smtbmc yices, k-induction
     - proved
     - 0 s
   * - ``cfx_fifo``
     - depth 4, width 2
     - as above
     - smtbmc yices, k-induction
     - proved
     - 1 s
   * - ``cfx_tracker_free_list``
     - 4 SSBs
     - a popped index is never held, free count plus held count is the depth, a free index is available within 3 cycles
     - abc pdr
     - proved
     - 20 s
   * - ``cfx_xlookup_free``
     - 4 ESBs
     - a ready index is in range and never held, free count plus held count is the exchange count, a free index is ready within 1 cycle, no staging overflow
     - abc pdr
     - proved
     - 10 s
   * - ``cfx_xlookup_free``
     - 16 ESBs, any index values
     - no staging overflow under the staging rule
     - abc pdr
     - proved
     - 1 s
   * - ``cfx_uns_alloc``
     - ring of 2, 4 or 8 slots, size fixed, consumer zero at reset
     - slots are reserved in ring order with the phase flipping at the wrap, a slot is never reserved again before the host consumes it, used slots never exceed the ring size less one, ready exactly while a slot is free, ``UNS_PRODUCER`` advances by one per fill, fill events follow their inputs
     - abc pdr
     - proved
     - 2 s
   * - ``cfx_axi_arbiter``
     - 2 requesters
     - at most one grant, only to a requester, none when disabled, one whenever enabled with a request, a held request passes at most one grant of each other requester
     - abc pdr
     - proved
     - 1 s
   * - ``cfx_axi_arbiter``
     - 3 requesters
     - as above
     - abc pdr
     - proved
     - 0 s
   * - ``cfx_timer_wheel``
     - 64 SSBs, 64 slots
     - a slot holding an armed bit is never skipped, a bit is scanned only once per arm and only while armed when its row was read, a check leaves only for a scanned bit
     - smtbmc bitwuzla, k-induction
     - proved
     - 1 s
   * - ``cfx_timer_wheel``
     - 64 SSBs, 64 slots, output always ready
     - the check of bit n leaves at most n + 3 cycles after its row is read
     - smtbmc bitwuzla, k-induction
     - proved
     - 16 s
   * - ``cfx_reclaim_map``
     - 32 ESBs (2 rows), 2 logins
     - a walk read returns every update taken before it, no update of the row is offered when a walk read is granted, a walk request of a row without updates is granted within 2 cycles, no walk read during initialisation
     - smtbmc bitwuzla, k-induction
     - proved
     - 2 s

The seven cover tasks took 9 s together, and the whole target ran in 63 s.
Each of the FIFO, SSB free list, unsolicited allocator and login map proofs
was also run once on a copy of its unit with a one-line fault (a count that
does not fall, a read pointer that does not advance, a full test one slot
early, a walk that ignores queued updates), and each failed.

2.4 What the Proofs Leave Out
-----------------------------

The time from a slot coming due to the read of its row is not bounded. It
depends on the lag, on the drains of earlier slots and on the output
backpressure, and the interface specification, section 9.3, gives its limit
in ticks. The proof covers the path from the read of the row onward, and the
bound job does so with the output always ready. The wheel's RAM and flops are
at the size of the smallest build, because the slot count is fixed.

The free lists are proved with four indices. Their RAM and staging queues
wrap at this size, but the staging queue of the SSB free list never fills,
because there are no more indices than entries. The ESB free list staging
bound is proved at 16 indices with the index values left free.

The proofs read the behavioural model of ``cfx_ram_sp``, which is the view of
every simulation build without ``CFX_ASAP7``. The macro view is covered by the
ASAP7 unit test builds.

3 Running the Proofs
====================

``make formal`` runs every job in turn under ``build/formal`` and writes the
result and time of each to ``build/formal/summary.txt``. A job passes only
when SymbiYosys reports PASS. A failed or undecided proof, or a job that runs
past ``FORMAL_TIMEOUT`` (240 s), fails the target. The jobs need ``sby`` with
the ``yosys-abc`` and ``bitwuzla`` or ``yices-smt2`` solvers on the path. One
job by hand, from ``dv/formal``:

.. code-block:: sh

   sby -f --prefix ../../build/formal/cfx_timer_wheel cfx_timer_wheel.sby bound
