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
       ``sea_top``, and ``DEVICE_MEM=1`` passes ``make lint`` at d_small,
       d_default and d_large and ``make elab`` at d_small and d_default.
       rnd_bias passes seeds 1 to 12 at d_small. Since the change that sends
       a flip's operations to the front of the replay ring, d_default and
       h_small have not been run, and d_large has not been run since the
       earlier flip fixes of the banks. The bank unit testbench
       builds the H bank only, so the bank's device paths are tested only at
       the top. No bias cache hit or miss counter has a register, and
       ``flip_refused`` is not used because the registers refuse a busy or
       outside command themselves.
   * - stride prefetchers and pointer walkers
     - Connected to the banks, ports and registers. The bank's side passes its
       unit tests (``dv/unit/bank``, ``dir_pf_*``, ``dir_probe`` and
       ``rnd_bank_pf``) and the top-level prefetch tests run at every H
       corner. perf_prefetch misses its coverage target and dir_stride_engine
       miscounts uses at h_small and h_b8m8 (see Failing tests). No test
       drives a walker pointer into a host-bias page. PF_CTRL resets with both
       enables clear, so the top-level tests run without prefetching except
       the prefetch tests (``dv/tests/sea_test_prefetch.svh``), which set it.
   * - maintenance operations
     - ``sea_maint`` drives the banks' line operations through
       ``sea_bank_op_arb``, and the bank performs them (bank unit dir_op_line,
       dir_op_owner, dir_op_setway, dir_op_clean_snoop, dir_op_setway_atomic,
       dir_op_poison, rnd_op_flood and rnd_ops). The top-level maintenance
       tests (dir_maint_range, dir_maint_setway, rnd_maint, rnd_flush_atomics
       and rnd_ecc) run at h_small, h_default and h_large, and
       rnd_flush_atomics also at h_m8. They do not run at h_b8m8, h_b8p8m8 or
       the D corners. A clean of a device-memory line is written to device
       memory in the D build, which no test checks directly.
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
   * - prefetch coverage
     - Missed. ``perf_prefetch`` at ``h_default`` (``make test``) measures
       38.0% coverage against 50% and 100% accuracy against 70%, from
       CNT_PF_USED 509, CNT_PF_LATE 177, CNT_DEMAND_MISS 653 and CNT_PF_ISSUED
       686, which equal the scoreboard's count. CNT_PF_DROPPED reads 136. At
       ``h_small`` the same workload gives 27.1% and 98.8%, and at ``h_large``
       33.4% and 100%.
   * - 533 MHz at the slow corner
     - Missed after the second attempt. ``make synth`` gives a worst setup
       slack of -1,037.4 ps with 30,597 of 128,139 endpoints failing (the
       first attempt gave -1,369.7 ps). The worst paths run in the bank from
       the fill path's active entry through the data array's fill slot
       decision into the S2 and S3 registers (36 levels), and in the port from
       a per-bank queue head through the store offer and enqueue stage into
       the write reorder buffer (54 levels). The path from ``rst_n`` to
       ``apb_pready`` misses by 179.1 ps before placement.
       ``doc/synthesis.rst`` has the figures.
   * - cell budgets
     - Missed for the bank and the port. ``make synth`` at ``h_default`` gives
       150,955 standard cells a bank (budget 80,000) and 53,829 a port (budget
       40,000). The crossbar (17,703), host agent (12,913) and registers
       (5,744) are within theirs. The bank's fill buffer state and wait-buffer
       lists and replay ring are still in flops, after a second attempt that
       moved the MSHR lines and the wait-buffer request fields into RAM. The
       port grew by a two-beat answer queue for the hit-rate target.
   * - synthesis of the hooked bank
     - The bank's line operations, prefetch and probe intake, training events
       and D-build device paths, the prefetch units, ``sea_maint``,
       ``sea_devmem`` and ``sea_bias`` at the top have not been through
       ``make synth``. Their cells and slack are not known, and the figures
       above are those of the bank without them. A top-level synthesis of the
       largest build will stop on the stride unit's 6,080-bit engine table,
       which the flow's memory limit refuses.
   * - ``make pnr``
     - Not run. The default build now maps the bank's wait-buffer request
       fields onto ``fakeregfile_32x46``, which the layout build does not use,
       and ``scripts/pnr.sh`` checks the netlist against the same macro list as
       ``make synth``, so it would stop at that check. The layout build has not
       been split unit by unit. Fast-corner timing and gate-level simulation are
       therefore not run.
   * - stride unit timing
     - ``sea_pf_stride`` at 32 engines meets 533 MHz after synthesis alone
       (``make synth-stride``: 74,002 cells, worst slack +193.4 ps) with an
       ideal clock and no wires, and has not been placed. Its 6,080-bit engine
       table is above the flow's 4,096-bit memory limit, which that run raises
       for the unit, so a top-level ``scripts/synth.sh h_large`` would stop on
       it once the unit is instantiated.
   * - CI time
     - ``.ci/run`` (lint, elab, test, mutants) took 12 minutes 40 seconds on a
       clean clone on this eight-core machine with six build corners, above
       the ten-minute aim. ``make test`` now builds nine corners and runs more
       tests. On a clean clone of this tree lint and elab took about four
       minutes and the nine corner builds about ten, and the whole run has not
       been timed.
   * - ``make coverage``
     - Not written. Line, branch and cover-point coverage is not measured.
   * - ``make formal``
     - Runs six unbounded SymbiYosys proofs of the credit counter, the FIFO and
       the round-robin arbiter with their bound checkers, and all six pass. It
       is not in CI. Per-ID order in the port, single entries per line,
       same-line order and the snoop rule in the bank, and the host agent's
       link reset rule are not proved.
   * - ``make mutants``
     - The table holds 38 deliberate test bugs (``dv/mutants/``): 30 drawn
       over the first units and eight more, two each, for the stride unit, the
       walker unit, the device memory path and the maintenance sequencer. Of the
       38, 31 are killed, M41 and M43 are waived as equivalent, and five
       survive: M05 (port), M12, M18 and M34 (bank) and M39 (regs).
       ``dv/mutants/README.rst`` gives each survivor's cause and the tests it
       survived. M12, M18 and M34 only delay work, and the directed tests
       written for them see no delay on the link or in the counters. M05 needs a device window longer than 64 GiB, and M39 sits in
       the D build's register logic, which no top-level corner builds yet. CI runs the common, host,
       stride, walker, device memory and maintenance rows. ``scripts/mutants.py
       run --ci --jobs 2`` took 826 s on this machine while other builds kept
       its load near 24, well above the three-minute aim for the target. Most
       of it is the unchanged-tree run of each unit test, which ``make test``
       repeats. The port,
       bank and regs rows stay out of CI until their survivors are killed, and
       the crossbar has no row.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Reason
   * - ``dir_tag_syndrome``, every corner
     - The test computes the expected tag check bits over an entry without the
       6-bit stream ID that the tag entry now holds for prefetched lines, so
       the logged ERR_SYNDROME differs (0x71 against 0x44 at h_small). The
       test has to take the field into its layout.
   * - ``dir_fill_store_stream``, h_small seed 1
     - Stores with no gaps, two to each of 640 fresh lines, against a fixed
       160-cycle home. Each of the 79 times the full bank freed an MSHR, its
       next request left 13 to 21 cycles after the fill's last data beat,
       over the MSHR reuse bound of 12. At least 18 stores were outstanding
       at the port throughout, two more than the eight lines in MSHRs hold,
       so a store was waiting in the block. With one store to each line
       (``dir_store_stream_reuse``) the same stream keeps the bound, at 10
       cycles at most, so the delay comes with the waiting store that the
       fill merges. Not yet diagnosed.
   * - ``perf_prefetch``, h_default seed 1
     - Coverage 38.0% against the 50% target (see prefetch coverage under
       Targets missed or not measured).
   * - ``dir_stride_engine``, h_small and h_b8m8, seed 1
     - CNT_PF_USED plus CNT_PF_LATE is above the scoreboard's count while
       CNT_PF_ISSUED agrees: 70 and 42 against 68 and 43 at h_small, 62 and
       42 against 55 and 46 at h_b8m8. The likely cause is the known weakness
       "late and used for one line": a first demand access counted twice,
       where the specification counts it once.
   * - ``dir_reset_midtraffic``, h_large seed 1
     - A fetch-add on line 0x400002 waits on an Upgrade. GrantM arrives, the
       fill performs the add (0xcb + 0x24 = 0xef in byte 0) and a held
       SnpShared forwards the line to the home with RspSFwdM, in the cycle
       the test asserts reset. The reset aborts the atomic before its AXI
       response. The reference model removes an aborted write whose value it
       cannot know, so later loads and writebacks of 0xef fail the check.
       The RTL performed the atomic before the reset, which the interface
       specification (section Reset) allows. The reference model now keeps an
       atomic cut off by a reset as an optional write, and the test has not
       been run again at h_large since that change.

Planned tests not written
-------------------------

Every test the verification plan (``doc/verification.rst``) names exists.
``dir_walker_bounds`` does not yet drive a pointer into a host-bias page (D
build).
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
   * - aborted atomics in the reference model
     - An atomic that a reset cuts off may have been performed and its line
       forwarded or written back before the reset, so the model keeps it as an
       optional write. A swap or compare-swap may have written its operand. A
       fetch-add may have written any sum of its operand and an old value the
       model allows, checked byte by byte, and any value when the old values
       have more than 4,096 combinations or one of them is unknown.
   * - known failure list
     - ``dv/run_top.sh`` matches a listed test by name and corner, for every
       seed. A listing meant for one seed therefore hides failures of the
       test's other seeds at that corner.
   * - credit exhaustion
     - The tests use up the device's d2h REQ credits, and its d2h SNPRSP and
       DATA credits only while the home breaks its four-cycle return rule on
       purpose (``dir_link_credits``). The home's h2d SNP credits run out, but
       its h2d RSP and DATA credits never do (at least 5 of 8 and 13 of 16
       stay), because the device returns them within a few cycles and the
       home cannot hold its buffers.
   * - rnd_stress
     - It leaves out the slow snoop channel, where the home decides
       GrantPending as it generates a snoop. Only the directed test
       ``dir_grant_pending_retry`` uses that mode. Its injections are single-bit only, and double-bit errors under
       traffic wait for ``rnd_ecc``.
   * - hidden latency of a used line
     - CNT_LAT_HIDDEN adds, for a first use, the bank's average fill latency of
       prefetch entries rather than the fill latency of that line, because the
       tag entry keeps no latency. Timeliness from the counters is therefore an
       estimate.
   * - unused prefetched lines
     - A flagged line is reported unused when S3 evicts it or a snoop
       invalidates it. One dropped by an uncorrectable data error in S6 is not
       reported.
   * - late and used for one line
     - A demand request that joins a prefetch fill entry after the entry has
       installed its line but before it settles counts as late, and on its
       re-entry it hits the flagged line and counts as used as well. The window
       is the one or two cycles between install and settle.
   * - prefetch intake timing
     - The map check of a prefetch or probe and the test for a port request sit
       on the wait buffer allocation path in the same cycle. The path has not
       been through synthesis.
   * - prefetch unit models
     - The stride unit testbench also has an independent model, written from
       the specifications without the unit's code or its designer's model, and
       its indep tests agree with the unit. They send one event at a time and
       hold the miss latency long, so the queues under load and a distance
       between the cap and 6 that changes as the averages move are checked
       only by the designer's model. The walker unit testbench has an
       independent model too, which walks one hint at a time and never fills
       a frontier, so frontier overflow, the hint queue and walks that share
       the walkers are checked only by the designer's model. The walker
       matches uses only against its last 16 prefetched lines, so a wide tree
       can stall at its depth limit until the timeout.
   * - prefetch scoreboard
     - The top-level scoreboard sees demand accesses at the ports, not at the
       banks. A demand access accepted within a few cycles of a prefetch's
       RdShared, or of its grant, can be counted on the other side of it than
       the bank counts it.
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
       arrives.
   * - maintenance during a flip
     - A maintenance line operation that meets a miss held by a flip's mark
       joins its wait list and keeps its wait entry until the flip ends. Port
       requests leave only one wait entry to line operations, and
       ``sea_bank_op_arb`` holds an offer until the bank takes it, so a
       maintenance range over a page under a flip, with engine requests to
       that page filling the rest of the wait buffer, can keep the flip's own
       operations out for ever. Found by reasoning. No test runs maintenance
       during flips.
   * - wait entry kept for line operations
     - In the D build a port request or prefetch is taken only while more
       than two wait entries were free in the cycle before, so a bank has one
       entry fewer for engine requests than in the H build. The effect on the
       hit rate has not been measured, because the performance tests run at
       the H corners only.
   * - two bias table read errors on one page
     - After a table read error a miss goes to the home as host bias. The
       home's HostRd for its grant looks the bias up again. If that read
       fails too, the HostRd is served from device memory without a flip, and
       the device installs a host-granted copy of a line whose page the table
       gives as device bias, while the page's other lines are filled from
       device memory directly. Found by reasoning. dir_devmem_errors fails the
       table read once only.
   * - flip operation against a held Upgrade
     - A flip's flush passes a held miss only when the line does not hit in
       the tag array. Whether an Upgrade held by a mark, whose shared copy has
       moved to the fill buffer, can still hit there has not been checked. If
       it can, that flush waits for the flip that holds the miss.
   * - stray responses
     - An MSHR counts as having sent its request once the request enters the
       bank's two-entry link request queue, so a stray grant or Retry that
       names it in the few cycles before the request reaches the link is taken
       as its answer. A Retry is taken even after grant beats of the MSHR
       have arrived, which a home that keeps its obligations never does. The
       beats stay, and the beats of the grant that follows the re-issue are
       then reported as strays. A grant's state is not checked against the
       request (a GrantS for RdOwn is taken). The bank's error queue drains
       one report a cycle and drops reports beyond its four entries, so a home
       that sends a stray response and a stray beat in every cycle loses
       reports. Found by reasoning, not tested.
   * - protocol models
     - The message model leaves out credits, LinkReset, poison and timing; the
       pipeline model runs with at most two requests in flight. Progress is
       checked by draining, which finds deadlocks but not livelocks
       (``model/README.rst``). Neither model covers the reworked S3-to-S0 loop.
