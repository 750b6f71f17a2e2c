Seaside-ACC verification plan
=============================

The block is verified at the top level by a class-based SystemVerilog testbench
in Verilator, without the UVM library. Its reference model and tests are written
from the interface specification. Where the design and the specification
disagree, the specification decides which one is fixed. Expected values come from
the reference model, the home and memory models, or an independent
implementation, not from the design. The common cells, the port, the bank and
the host agent also have unit testbenches.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Component
     - Job
   * - AXI drivers
     - One per port. Generate bursts, atomics and hints from a constrained
       transaction class, keep the atomic ID rule, and drive random R and B
       backpressure. Monitors record every address handshake and response with
       its cycle.
   * - APB driver
     - Register reads and writes, with PSTRB and error checks, and an interrupt
       monitor.
   * - home agent model
     - Directory per line for the device and a second caching agent, memory
       image, credits with a configurable return delay, separate latency per
       channel so a snoop can overtake a grant, random Retry, GrantPending by
       the home rules of the specification, writeback discard, link reset with
       poisoning, and in the D build HostRd, HostWr and BiasGrant. It checks
       every device message against the link protocol (one request per line,
       tags and gens, credit use, legal answers).
   * - second caching agent
     - Issues loads and stores to a small shared pool through the home model, so
       the device is snooped and the home sees competing owners.
   * - device memory model
     - D build. A 512-bit AXI4 slave with configurable latencies
       (``L_r = L_w = 40`` unless a test says otherwise), reordering across IDs,
       random ready, poison user bits and injected error responses.
   * - reference model
     - Transaction level. Keeps the global write order per byte address, with
       the cycle each write joined it, and the atomic semantics. For each load it
       computes the set of values current at some instant between the address
       handshake and the response. It also predicts every response code from the
       window, burst, atomic, hint and poison rules.
   * - scoreboard
     - Compares every R beat, atomic old value and response code with the
       reference model, and the final memory images with the model's image.
   * - invariant checkers
     - Single writable copy across the device and the second agent (from the
       home directory and the device's messages), snoop answer latency, MSHR
       reuse, flip time, per-ID response order.
   * - watchdog
     - Fails a test when any AXI transaction, snoop, host request or flip
       outlives its bound, or when nothing completes for 20,000 cycles.
   * - coverage collector
     - Cover points below, as covergroups and SVA cover properties.

RTL assertions sit in bound checker modules and stay on in every test. Every
random test runs on fixed seeds, from a random initial state
(``+verilator+rand+reset+2``), with backpressure on every ready and credit.

Builds and corners
------------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Build
     - Use
   * - H and D, default
     - every test
   * - H and D, smallest
     - random suites, reset, perf_stream_mshr8
   * - H and D, largest
     - random suites, reset, perf_stream_bank8
   * - layout (64 KiB, 2 banks)
     - one top-level test on the synthesized netlist

Tests
-----

Directed tests start with ``dir_``, random suites with ``rnd_`` and measurement
tests with ``perf_``. A test marked D runs in the D build only.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - unit_common
     - FIFO, arbiter and credit counter against models, the SECDED encoder and
       decoder on all single and double error positions of both code widths,
       and RAM wrapper read and write timing with the 1R1W old-data rule.
   * - unit_port
     - Burst splitting, merging, per-ID release, atomic and hint decoding and
       every port-level error response, against a bank model.
   * - unit_bank
     - Pipeline hazards, replay order, wait lists, fill path, victim buffer and
       ECC handling, against a line-level model with a link stub.
   * - unit_host_agent
     - Credits, egress priority, routing by tag and line, snoop buffer credit
       return, link reset and dropping.
   * - dir_reset_first_access
     - Reset alone, with sweep progress, LinkReset and credits from
       LinkResetAck. An access held valid through reset is accepted in the
       first cycle of ``LINK_UP``. APB is used during the sweep.
   * - dir_reset_mid_traffic
     - Reset with MSHRs outstanding, snoops held and writebacks in flight.
       Stale grants and credits from before the reset are ignored. The home
       poisons as specified and no data is lost after the link reset.
   * - dir_apb_regs
     - Reset values, access types, PSLVERR cases, PSTRB, H build read-as-zero.
   * - dir_axi_bursts
     - INCR and WRAP with every size, narrow and unaligned transfers, line
       splitting, one snapshot per line, RLAST, per-ID order, different IDs
       out of order.
   * - dir_axi_errors
     - DECERR outside the windows, SLVERR for FIXED, 4 KiB crossing, bad WRAP,
       malformed atomics and reserved opcodes, with all beats returned and
       nothing written.
   * - dir_write_merge
     - Merging within and across bursts and IDs, and no merge across a read.
   * - dir_atomics
     - Each operation at 32 and 64 bits, hit and miss, in each MESI state, failing
       compare-swap, operand and compare lanes, R and B in either order.
   * - dir_hints
     - Descriptor decoding, OKAY with walkers off, queue full and bad descriptor
       drops, SLVERR on a malformed hint.
   * - dir_same_line_misses
     - Back-to-back misses to one line from two ports allocate one MSHR and send
       one request.
   * - dir_same_line_replay
     - Two same-ID stores to one line with a tag ECC replay, and with no free
       MSHR, on the older one. The younger does not pass it.
   * - dir_snoop_before_grant
     - A GrantPending snoop naming the outstanding request is held and answered
       within the bound of the grant arrival. The oldest satisfied waiter is
       performed first.
   * - dir_snoop_stale_grant
     - A GrantPending snoop whose tag names a freed or reused MSHR (other gen, or
       after a silent eviction and a new miss) is answered at once, within the
       bound of its own arrival.
   * - dir_snoop_victim
     - SnpInv and SnpShared on a DirtyEvict and a WbClean victim entry. The home
       discards the late writeback data.
   * - dir_upgrade_invalidated
     - Upgrade whose S copy is snooped away. GrantM with data is installed.
   * - dir_retry
     - Retry on RdShared, RdOwn and Upgrade, re-issued with the same tag and gen.
   * - dir_atomic_progress
     - Atomics against a second agent that steals the line on each grant. All
       atomics complete.
   * - dir_rmw_victim_bar
     - An atomic and a scrub on the PLRU victim way while a same-set miss picks a
       victim. The result of the atomic survives.
   * - dir_ecc_data
     - Injected single and double errors in data: correction and scrub, clean
       refetch once, dirty poisoned writeback, log and counters.
   * - dir_ecc_tag
     - Single error in the first copy, double error in the first copy repaired
       from the second with the dirty data kept, both copies uncorrectable.
   * - dir_poison_victim
     - Double error on a dirty victim, with poison on DirtyEvict, snoop data and
       the master user bit. A poisoned fill gets SLVERR on hit.
   * - dir_error_log
     - First error capture, overflow, saturation, clearing, interrupt.
   * - dir_maint_range
     - Clean, invalidate and clean-invalidate by range, done status and
       interrupt, refused commands.
   * - dir_maint_setway
     - Set/way operations, including one on a line under atomics.
   * - dir_link_credits
     - Initial credits, one pulse a cycle, exhaustion on every channel, 15 held
       snoops.
   * - dir_hot_bank_fill
     - One port hits one bank every cycle while misses to it fill and snoops
       arrive. Fills complete and the snoop bound holds.
   * - dir_prefetch_store_snoop
     - A prefetched S line, a store and a snoop. The snoop is not held through
       the Upgrade.
   * - dir_host_bias_grant (D)
     - A snoop right behind a grant of a host-bias line. The grant carries data.
   * - dir_flip_device_recall (D)
     - Flip to device bias with delayed recall HostWr and an outstanding
       host-bias miss whose grant needs HostRd. There is no hang and no stale
       data, and BiasGrantAck follows.
   * - dir_flip_host_misses (D)
     - Flip to host bias while the page has misses outstanding.
   * - dir_flip_parking (D)
     - A software flip to device bias waits while host accesses to other
       device-bias pages trigger flips and proceed.
   * - dir_victim_hostwr (D)
     - A SnpInv takes the data of a victim. The unsent victim write is cancelled and
       a sent one holds HostWr until its response, with the memory model
       reordering writes.
   * - dir_devmem_errors (D)
     - Master read and write error responses, poisoned read data, bias table
       read error.
   * - dir_walker_bounds
     - Walker pointers that are null, unmapped, into a host-bias page (D), and a
       new hint for the same stream, and reserve drops.
   * - dir_stride_engine
     - Confidence transitions, predicted addresses, distance cap, density
       selection with more streams than engines, affinity rebase.
   * - rnd_coherence
     - Loads, stores, atomics and snoops from all ports and the second agent on
       a small pool. Each load and atomic matches the scoreboard, a single
       writable copy holds, and each snoop latency is measured.
   * - rnd_stress
     - As rnd_coherence with Retry, channel reordering, credit starvation,
       backpressure and error injection.
   * - rnd_maint
     - Range and set/way maintenance concurrent with traffic, snoops and
       evicting misses.
   * - rnd_flush_atomics
     - Range clean-invalidate concurrent with atomics to the same range. After a
       final clean-invalidate host memory equals the model image.
   * - rnd_ecc
     - Random single and double injections under traffic. Each single error is
       corrected and each double error logged.
   * - rnd_bias (D)
     - Host and engine traffic to the same pages with a flip forced every 200 to
       500 cycles. No write is lost and no line is writable on both sides.
   * - rnd_reset
     - Resets at random points of random traffic, then traffic again.
   * - perf_random_hit
     - Hit throughput.
   * - perf_stream_miss
     - Host read data occupancy with streaming misses, and MSHR reuse.
   * - perf_stream_mshr8
     - Streaming at 8 MSHRs in one bank.
   * - perf_stream_bank8
     - Streaming at 8 MSHRs over 8 banks.
   * - perf_snoop_burst
     - 15 snoops with data at once, repeated, with each latency within the bound.
   * - perf_flip_bound (D)
     - Flips with a snoop flood into all banks, with the flip time checked
       against ``T_flip``.
   * - perf_prefetch
     - Coverage and accuracy on the prefetch workload, counters against the
       scoreboard count.

Each counterexample of the protocol models becomes a directed test of its own.

Measured targets
----------------

Targets are the requirements' figures. Every measurement test fails when its
target is missed.

.. list-table::
   :header-rows: 1
   :widths: 28 32 22 18

   * - Target
     - Figure
     - Test
     - Make target
   * - random hits, four ports, single-beat whole-word accesses, default build
     - at least 2.6 accesses a cycle
     - perf_random_hit
     - ``make test``
   * - streaming misses, 160-cycle host latency, default build
     - host read data channel at least 90% busy
     - perf_stream_miss
     - ``make test``
   * - streaming misses with M MSHRs
     - at least 90% of ``min(32, M * 64 / 160)`` bytes a cycle
     - perf_stream_mshr8, perf_stream_bank8
     - ``make test``
   * - MSHR reuse
     - within 12 cycles beyond the host latency
     - perf_stream_miss
     - ``make test``
   * - snoop answer
     - 40 cycles from arrival or from the grant's arrival, every snoop
     - rnd_coherence, rnd_stress, perf_snoop_burst
     - ``make test``
   * - flip of a page with no misses in flight
     - ``T_flip`` of the interface specification
     - perf_flip_bound
     - ``make test``
   * - prefetch, default build
     - coverage at least 50% and accuracy at least 70%, with the counters within
       2 percentage points of the scoreboard count
     - perf_prefetch
     - ``make test``
   * - injected errors
     - every single-bit error corrected, every double-bit error logged
     - rnd_ecc, dir_ecc_data, dir_ecc_tag
     - ``make test``
   * - RTL coverage
     - 90% of lines and branches, every cover point hit
     - all tests
     - ``make coverage``
   * - timing
     - no negative slack at 533 MHz
     - full size, and the stride unit at 32 engines
     - ``make synth``, ``make pnr``

The prefetch workload is fixed before the first measurement. Its 64-byte nodes
are scattered over 64 MiB, and the host latency is 160 cycles. Engines walk
independent lists of 8 to 64 nodes and full depth-first traversals of binary
trees of depth 5 to 8. They do 48 cycles of work per node and hint each
structure three structures ahead. The
scoreboard counts a line read (on the link or the master) that no outstanding
demand access to its line explains as a prefetch, a later first demand access to
its line as a use, and one that arrives before its grant as late.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Group
     - Points
   * - ports
     - every burst type, size and length class, narrow, unaligned, line-crossing
       bursts, merge taken and refused, every opcode, each atomic operation,
       width and outcome, R before B and B before R, each error response, full
       per-bank queue, full reorder buffer
   * - bank
     - hit in each state, miss with clean, dirty and no victim, secondary miss,
       tag ECC replay with a younger same-line request, S3 reject for no MSHR,
       no wait entry and no victim entry, read-modify-write hold, victim bar by
       a read-modify-write and by a scrub, fill blocking the data array, PLRU
       with every way but one reserved, arbitration share in force
   * - link
     - each message type in each direction, zero credits on each channel, 15
       snoops outstanding, held snoop released by grant and by Retry,
       GrantPending answered at once for a gen mismatch and for a sent-less
       MSHR, snoop on each line state and on each victim entry kind, Upgrade
       granted with data, poisoned beats each way, gen wrap
   * - errors
     - every error type logged, overflow, counter saturation, injection into
       each target with single, double and both-copy flips
   * - bias (D)
     - flip each way from APB, host-triggered flip, flip with misses outstanding,
       HostRd and HostWr during a flip to device bias, parked host request,
       victim write cancelled and HostWr held, bias cache miss and eviction
   * - prefetch
     - every stride engine state and transition, density replacement, affinity
       rebase, prefetch dropped for reserve and window, walker stop on null,
       unmapped pointer, new hint and timeout, hint queue full
   * - maintenance and reset
     - each operation by range and by set/way, refused command, reset during
       sweep, during link reset and under traffic, access in the first cycle

Protocol models
---------------

``make model`` runs two rumur models outside CI. The message model holds two
lines, three agents (the device, a second caching agent and the home) and page
bias with flips. A message that a state does not expect is an error. The
pipeline model follows one bank cycle by cycle, with its tables and only the
stated stalls and bypasses. Both check single ownership, data values, per-line
order and deadlock. What each leaves out is written beside it.

Formal
------

``make formal`` runs SymbiYosys at small sizes. Each property is also a
concurrent assertion in the bound checkers, so every simulation checks it too.

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Property
     - Unit and size
     - Proof
   * - credit counter never spends at zero or exceeds its maximum
     - ``sea_credit_counter``
     - unbounded (induction)
   * - FIFO loses, duplicates and reorders nothing
     - ``sea_fifo``, depth 4
     - unbounded (induction)
   * - snoops and replays leave one slot in four
     - bank arbiter
     - unbounded (induction)
   * - R and B leave in per-ID order
     - ``sea_port``, 2 banks, 4 IDs
     - bounded, depth 24
   * - at most one MSHR, fill or victim entry per line
     - ``sea_bank``, 2 sets, 2 ways, 2 MSHRs
     - bounded, depth 24
   * - same-line requests are performed in arrival order
     - ``sea_bank``, as above
     - bounded, depth 24
   * - a snoop is held only for a matching sent request and answered within
       the bound
     - ``sea_bank``, as above
     - bounded, depth 48
   * - nothing but LinkReset leaves before LinkResetAck
     - ``sea_host_agent``, 1 bank
     - unbounded (induction)

Coverage
--------

``make coverage`` reruns the test list with line, branch and user coverage and
fails below 90% of lines or branches, or when a cover point is missed. Every
exclusion is listed with its reason.

Mutants
-------

``make mutants`` applies 30 one-line RTL faults, one at a time, to a copy of the
design and runs each against the test named for it. A script draws the lines once
with ``shuf`` across the units, half of them in control logic, and picks each
fault from a fixed operator list: invert a condition, swap ``&&`` and ``||``,
replace a comparison, change a constant by one, drop a term of an expression,
tie a signal to 0 or 1. The table (old text, new text, catching test) is
committed before any run. A row leaves it only if it does not build or its line
is gone, and later draws only add rows. A surviving mutant gets a new test or is
shown equivalent with eqy or mcy. At most two are waived, each with a reason. A
unit's share joins CI when the tests of the unit first pass.

The same target also applies deliberate testbench faults, each of which must
make its test fail, so that no checker is unable to fail.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Testbench fault
     - Test that must fail
   * - reference model drops one store
     - rnd_coherence
   * - scoreboard inverts one bit of one expected beat
     - dir_axi_bursts
   * - reference model expects OKAY for a reserved opcode
     - dir_axi_errors
   * - home model grants M to the second agent while the device holds M
     - rnd_coherence (single writable copy)
   * - snoop latency bound lowered to 5 cycles
     - perf_snoop_burst
   * - home model withholds one DATA credit for good
     - dir_link_credits (watchdog)
   * - flip bound lowered by half
     - perf_flip_bound
   * - prefetch counters read from swapped offsets
     - perf_prefetch
   * - error log check expects no overflow
     - dir_error_log
