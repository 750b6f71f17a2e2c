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
     - ``sea_devmem`` and ``sea_bias`` are written and pass their unit
       testbench (``dv/unit/devmem``), and the testbench has a device memory
       model and the home's device side with their self-tests. They are not yet
       connected to the bank, the host agent, the registers or ``sea_top``, and
       the bank has no owner bit, device-memory fills or device victim writes.
       ``DEVICE_MEM=1`` therefore still stops elaboration of ``sea_top`` with an
       error message, lint and elab of the D build cannot run, and the D-build
       top-level tests in ``dv/tests/sea_test_dbuild.svh`` are written but not
       registered and have never run.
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
       dir_op_poison, rnd_op_flood and rnd_ops) and at the top level
       (dir_maint_range, dir_maint_setway, rnd_maint, rnd_flush_atomics and
       the flushes of rnd_ecc). In the bank a clean of a device-memory line
       sends WbClean like a host line, because the bank has no device victim
       writes (see D build). IRQ_STATUS bit 2 never sets.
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
   * - ``dir_reset_midtraffic``, h_large seed 1
     - A fetch-add on line 0x400002 waits on an Upgrade. GrantM arrives, the
       fill performs the add (0xcb + 0x24 = 0xef in byte 0) and a held
       SnpShared forwards the line to the home with RspSFwdM, in the cycle
       the test asserts reset. The reset aborts the atomic before its AXI
       response. The reference model removes an aborted write whose value it
       cannot know, so later loads and writebacks of 0xef fail the check.
       The RTL performed the atomic before the reset, which the interface
       specification (section Reset) allows. The model has to keep an
       aborted atomic's result as a possible value.

Planned tests not written
-------------------------

The verification plan (``doc/verification.rst``) names these tests, which do not
exist yet. The H-build ones are ``dir_write_merge``, ``dir_hints``,
``dir_error_log``, ``dir_retry`` and ``dir_upgrade_invalidated`` as directed
top-level tests, and ``rnd_stress``. ``dir_axi_bursts`` does not yet
drive one snapshot per line, per-ID order or different IDs out of order, and
``dir_link_credits`` starves only the request channel. The others wait for their
features: ``dir_prefetch_store_snoop``, ``dir_walker_bounds``,
``dir_stride_engine`` and ``perf_prefetch`` for the prefetchers. The D-build tests
are written but have not run (see D build above).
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
     - A BiasGrant is passed on without checking that a BiasAcquire is
       outstanding, host write data tag bits above [5:0] are not checked, and
       the H build ignores an h2d REQ instead of logging it.
   * - device memory unit
     - A write-queue head waiting on a same-line write blocks the whole queue
       for up to a write latency, flip writebacks included, and the read queue
       behaves the same way. Reads return at most a line every two cycles. A
       bias-cache miss stalls all lookups for a table read. A host request
       waiting for a busy host flip context has no derived bound. A table read
       error during a flip to device bias ends the flip without a table write
       and without an error in FLIP_STATUS. Unsolicited BiasGrant and host
       write data are ignored rather than logged.
   * - flip bound conditions
     - ``T_flip`` assumes that victim entries held by host-memory DirtyEvicts
       free within one write latency, while they wait for the home's WbAck.
   * - maintenance completion
     - Done pulses carry no identity, so a bank that sent a maintenance done
       for an operation it never took would miscount the command. Only the
       checker would catch it.
   * - line operations and port requests
     - A bank allocates an operation's wait entry only while its arrival queue
       is empty and holds port requests back meanwhile, so a maintenance range
       slows the port requests of every bank it passes. The effect on the hit
       rate has not been measured.
   * - invalidate of a dirty line
     - The home still records the device as holding the line in M. The
       specification does not state how the home answers the device's next
       request for that line. The bank unit's home grants it; the top-level
       home model has not been run against this case.
   * - line operation timing
     - A bank's ``op.ready`` depends on the crossbar's ``valid`` for that bank
       and reaches ``sea_maint`` through ``sea_bank_op_arb``. The path has not
       been synthesized or timed.
   * - maintenance checks
     - The testbench cannot tell which line a set/way command hits, or when
       an invalidate under traffic drops its line, so there the model accepts
       the line either kept or reverted to any value the host side held
       during the command. Only the directed tests, run without other
       traffic, check that an invalidate loses the device's stores. While a
       command runs, writeback data is judged against every value since its
       GO, because a WbClean leaves long after the line takes later stores.
       rnd_ecc arms and triggers each injection with the block quiet, since
       the injection applies to the next write of the bank, and finds the
       error under traffic, and it turns raced snoops off because one could
       drop a target line before its error is read.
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
       arrives.
   * - protocol models
     - The message model leaves out credits, LinkReset, poison and timing; the
       pipeline model runs with at most two requests in flight. Progress is
       checked by draining, which finds deadlocks but not livelocks
       (``model/README.rst``). Neither model covers the reworked S3-to-S0 loop.
