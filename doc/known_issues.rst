Known issues
============

This is the one list of features not yet built, targets missed or not yet
measured, failing tests and known weaknesses. Each entry gives its reason. A
failing test named here still runs in ``make test`` and is reported there as a
known failure (``dv/tests/known_failures.txt``, ``dv/unit/bank/known_failures.txt``).

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Status
   * - D build
     - ``sea_devmem`` and ``sea_bias`` are connected to the banks, the host
       agent, the registers, the operation arbiters and the master ports of
       ``sea_top``, and ``DEVICE_MEM=1`` builds and passes ``make lint`` at
       d_small, d_default and d_large. ``make elab`` lists d_small and
       d_default. The D corners run smoke, rnd_coherence and the D-build
       tests of ``dv/tests/sea_test_dbuild.svh``, and those that fail are
       listed under Failing tests. The bank unit testbench builds the H bank
       only. No bias cache hit or miss counter has a register, and
       ``flip_refused`` is not used because the registers refuse a busy or
       outside command themselves.
   * - stride prefetchers and pointer walkers
     - ``sea_pf_stride`` and ``sea_pf_walker`` are written and pass their unit
       testbenches, but are not connected to the banks, ports or registers.
       At the top, well-formed hints are answered OKAY and dropped, the bank
       answers PREFETCH and PROBE requests with SLVERR and sends no training
       events, and the CNT_PF_* counters count nothing. The tag has no stream ID
       of a prefetched line, which an unused-eviction event needs.
   * - maintenance operations
     - ``sea_maint`` drives the banks' line operations through
       ``sea_bank_op_arb``, and the bank performs them (bank unit dir_op_line,
       dir_op_owner, dir_op_setway, dir_op_clean_snoop, dir_op_setway_atomic,
       dir_op_poison, rnd_op_flood and rnd_ops). No top-level test issues a
       maintenance command yet. A clean of a device-memory line is written to
       device memory in the D build, which no bank unit test covers because the
       bank bench builds the H bank.
   * - both tag copies uncorrectable on a dirty line
     - The line address is lost, so the line cannot be written back poisoned as
       the requirements ask. The way is invalidated and ERR_TAG_UE is logged with
       the uncorrectable-error interrupt.

Targets missed or not measured
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Status
   * - 533 MHz at the slow corner
     - Missed after the second attempt. ``make synth`` gives a worst setup
       slack of -1,074.4 ps with 30,596 of 128,148 endpoints failing (the
       first attempt gave -1,369.7 ps). The worst paths run in the port from a
       per-bank queue head through the store offer and enqueue stage into the
       write reorder buffer (54 levels), and in the bank from the fill path's
       active entry through the data array's fill slot decision into the S2
       and S3 registers (33 levels, with one unbuffered net of 35 loads). The
       path from ``rst_n`` to ``apb_pready`` misses by 154.6 ps before
       placement. ``doc/synthesis.rst`` has the figures.
   * - cell budgets
     - Missed for the bank and the port. ``make synth`` at ``h_default`` gives
       152,360 standard cells a bank (budget 80,000) and 53,520 a port (budget
       40,000). The crossbar (18,690), host agent (12,913) and registers
       (5,744) are within theirs. The bank's fill buffer state and wait-buffer
       lists and replay ring are still in flops, after a second attempt that
       moved the MSHR lines and the wait-buffer request fields into RAM. The
       port grew by a two-beat answer queue for the hit-rate target.
   * - ``make pnr``
     - Not run. The default build now maps the bank's wait-buffer request
       fields onto ``fakeregfile_32x46``, which the layout build does not use,
       and ``scripts/pnr.sh`` checks the netlist against the same macro list as
       ``make synth``, so it would stop at that check. The layout build has not
       been split unit by unit. Fast-corner timing and gate-level simulation are
       therefore not run.
   * - stride unit timing
     - Not measured in the ASAP7 flow. A generic Yosys synthesis of
       ``sea_pf_stride`` at 32 engines gives 36,441 cells and a longest path of
       97 generic gates through the state stage, which is at risk at 533 MHz.
   * - CI time
     - ``.ci/run`` (lint, elab, test, mutants) took 12 minutes 40 seconds on a
       clean clone on this eight-core machine, above the ten-minute aim.
   * - ``make coverage``, ``make formal``
     - Not written. Line, branch and cover-point coverage is not measured and no
       SymbiYosys proof has been run.
   * - ``make mutants``
     - The table keeps 30 deliberate test bugs (``dv/mutants/``). Nine rows
       whose lines the rework removed (M03, M04, M08, M11, M13, M14, M17, M19,
       M26) left it, and nine more (M31 to M39) were drawn and committed
       before any run. ``make mutants`` runs the common and host rows in CI
       (M01, M27, M31, M38), and all four are killed. M31 survived its first
       run and was killed after the SECDED unit test gained the perfect-code
       widths 26 and 57. The port, xbar, bank and regs rows have not been run
       against the reworked RTL. The last run of every row, before the rework,
       left twelve survivors (port rows against ``rnd_coherence``, four bank
       rows and the two event-counter rows). The prefetch and device memory
       units have no rows yet.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Reason
   * - ``rnd_reset``, h_small seed 8
     - A writeback after two resets 16 cycles apart carries data that no write
       explains (not yet diagnosed). ``make test`` runs seed 1.
   * - ``rnd_bias``, D corners
     - Engine accesses to the pool stop getting responses for 20,000 cycles
       after the first flips. At d_small seed 1 the first one is a load of
       line 33 of page 3 issued at cycle 8,487, and after cycle 9,401 the link
       carries only the data of two HostWr.
   * - ``dir_flip_host_misses``, d_small
     - A flip to host bias 20 cycles after 4 stores and 8 loads to lines of its
       device-bias page, with a read latency of 200. None of the 12 accesses
       gets a response within 20,000 cycles, while the specification has the
       flush wait for their fills and the held misses proceed after the flip.
       The test passes at d_default.
   * - ``dir_devmem_errors``, D corners
     - After a bias table read error, a load of a device-bias page is sent to
       the home as host bias, as the specification asks. Its RdShared is never
       granted, because the home's HostRd for the grant needs a host flip of
       the same page while the miss is open. The specification does not say
       how a flip treats a link miss of its own page.

Planned tests not written
-------------------------

The verification plan (``doc/verification.rst``) names these tests, which do not
exist yet. The H-build ones are ``dir_write_merge``, ``dir_hints``,
``dir_error_log``, ``dir_retry`` and ``dir_upgrade_invalidated`` as directed
top-level tests, ``rnd_stress`` and ``rnd_ecc``. ``dir_axi_bursts`` does not yet
drive one snapshot per line, per-ID order or different IDs out of order, and
``dir_link_credits`` starves only the request channel. ``dir_maint_range``,
``dir_maint_setway``, ``rnd_maint`` and ``rnd_flush_atomics`` for maintenance are
not written yet. The others wait for their features: ``dir_prefetch_store_snoop``,
``dir_walker_bounds``, ``dir_stride_engine`` and ``perf_prefetch`` for the
prefetchers. The D-build tests are registered and run in the d_small, d_default
and d_large corners, which build only once the D build is wired into ``sea_top``.
The coverage collector is not written, so no cover point is collected.

Known weaknesses
----------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Status
   * - re-entry order
     - Draining wait lists re-enter in a fixed order, fill entries by index and
       then victim entries. A head that waits for an MSHR, a way or a victim
       entry is retried about every four cycles and holds back every other
       draining list, and each killed retry also replays the port requests
       behind it in S1 and S2. Found by reasoning and never seen: a fill
       entry's head whose miss evicts a dirty line, while every victim entry
       drains a list that waits for a fill entry, would wait for ever.
   * - replay ring and new requests
     - Re-entries and new requests are not held back while the replay ring
       waits for a resource, so they can take a freed MSHR ahead of it. Found
       by reasoning, never seen beyond the bound.
   * - bank response write port
     - S6 and the fill path share one write port into the response and
       snoop-answer queues. S6 wins, and a blocked fill answer stops S0
       admissions until it is written. Hitting stores that read the wait buffer
       take every other cycle from the fill path while they last. Writeback
       data leaves at one beat every other cycle.
   * - read-modify-write queue
     - Two entries, which limits partial stores and atomics on hits.
   * - port store offer
     - Each port has one store offer register for all its bank queues. While it
       holds a store for a full bank, the port's stores to other banks wait.
   * - read hold queue
     - Two entries. A third held read waits at the head of the read pipe and
       holds the reads behind it.
   * - write merging
     - A load entering a bank queue closes every store in that queue to
       merging, and the offered store does not merge. Fewer writes merge than
       the specification allows, which is not visible at AXI.
   * - port order tables
     - They keep 12 page bits, so pages 16 MiB apart can wait on each other.
       This delays and never reorders.
   * - malformed burst list
     - The ports answer SLVERR to AxSIZE above 5 and to AxBURST 3, which the
       specification's list of malformed bursts does not name.
   * - host agent checks
     - Host write data tag bits above [5:0] are not checked, and the H build
       ignores an h2d REQ instead of logging it.
   * - device memory fills
     - A bank takes one fill beat a cycle, and a device memory beat enters only
       in a cycle without a link grant or data beat for that bank. A long run of
       link data into one bank therefore holds the read data stage of
       ``sea_devmem``, and with it device fills and host reads for every bank.
       No bound on that wait is derived.
   * - device-bias snoops in buffers
     - A snoop to a device-bias line is answered as a protocol error only when
       the line is in the cache. A victim or fill buffer entry of such a line
       answers the snoop as it would for a host-bias line. The home never
       snoops device-bias lines, so only a faulty home reaches this case.
   * - withdrawn bank offers
     - A bias lookup or device memory read offered by a bank and not yet taken
       is withdrawn when a flip marks its page, which departs from the AXI
       rule that a valid is held until its ready.
   * - device memory unit
     - A write-queue head waiting on a same-line write blocks the whole queue
       for up to a write latency, flip writebacks included, and the read queue
       behaves the same way. Reads return at most a line every two cycles. A
       bias-cache miss stalls all lookups for a table read. A host request
       waiting for a busy host flip context has no derived bound. A table read
       error during a flip to device bias ends the flip without a table write
       and without an error in FLIP_STATUS. Unsolicited host write data are
       ignored rather than logged.
   * - flip bound conditions
     - ``T_flip`` assumes that victim entries held by host-memory DirtyEvicts
       free within one write latency, while they wait for the home's WbAck.
   * - maintenance completion
     - Done pulses carry no identity, so a bank that sent a maintenance done
       for an operation it never took would miscount the command. Only the
       checker would catch it.
   * - prefetch unit models
     - The transaction-level models of the stride and walker unit testbenches
       were written by the units' designer from the specification, not
       independently. The walker matches uses only against its last 16
       prefetched lines, so a wide tree can stall at its depth limit until the
       timeout.
   * - specification gaps found by the testbench
     - LinkReset asks the home to poison lines the device owned "in its
       memory", which device-memory lines do not have. The specification does
       not say what happens to a host-bias grant in flight when BiasGrant
       arrives. It also leaves open a software flip of a page that a
       host-triggered flip is flipping, so rnd_bias passes over a page with a
       host request in the device. A master error response is logged
       ERR_DECODE, while the fill it poisons is consumed as ERR_POISON, and
       which one an access records first is not stated, so dir_devmem_errors
       accepts either. The flip time ends at the clearing of a mark that is
       not visible at the ports, so perf_flip_bound reads FLIP_STATUS.DONE or
       STATUS.FLIP_BUSY and counts up to one register read beyond it.
   * - protocol models
     - The message model leaves out credits, LinkReset, poison and timing; the
       pipeline model runs with at most two requests in flight. Progress is
       checked by draining, which finds deadlocks but not livelocks
       (``model/README.rst``). Neither model covers the reworked S3-to-S0 loop.
