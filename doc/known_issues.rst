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
   * - the rest of the S3 redesign
     - Built, as the architecture's bank pipeline section describes: S3's tag
       write, pseudo-LRU write and error reports leave through S3's output
       register and take effect a cycle later, and every pending tag write is
       bypassed into S2 by set. The free MSHR and fill entries are registered
       picks chosen a cycle ahead. No fill or victim entry is released while
       an op in S1, S2 or S3 names it. Same-line order against replays in S1,
       S2, the hold register and the ring is registered as the op enters S3.
       Not built yet: S3's fill, MSHR and victim allocations and its entry
       flag updates (a parked snoop, a lost copy, a snooped victim) still take
       effect at the end of S3's own cycle, and the prefetch unit takes S3's
       training events in that cycle too. The free victim entry is still found
       in S3's cycle by a priority encoder, and counted on only where two are
       free or S6 reads no dirty line. An MSHR named by a GrantPending snoop
       in S2 or S3 can still free, and S3 then answers the snoop against the
       current state. S3 still compares its pending tag write's set and tag
       with its op for the one-cycle hold, and touches the pseudo-LRU bits
       with the update tree. The tag repair now also compares its way with
       the fill install and the other tag writers of its cycle, which has not
       been through synthesis.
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
   * - prefetch coverage at ``h_small`` and ``h_large``
     - Missed. ``perf_prefetch`` checks the target (at least 50% coverage and
       70% accuracy) at every corner it runs at, and fails at these two, where
       it is listed as a known failure. At ``h_small``
       (``dv/run_top.sh h_small perf_prefetch:1``) it measures 25.0% coverage
       and 99.1% accuracy (CNT_PF_USED 167, CNT_PF_LATE 66, CNT_DEMAND_MISS
       434, CNT_PF_ISSUED 235, CNT_PF_DROPPED 187). At ``h_large``
       (``dv/run_top.sh h_large perf_prefetch:1``) it measures 39.0% coverage
       and 100% accuracy (CNT_PF_USED 522, CNT_PF_LATE 29, CNT_DEMAND_MISS
       788, CNT_PF_ISSUED 551, CNT_PF_DROPPED 134). Where the
       coverage is lost has not been measured at either corner. Likely
       causes, found by reasoning: at ``h_small`` eight MSHRs with the reserve
       at 4 leave at most three prefetches in flight, a probe that finds no
       MSHR beyond the reserve is dropped, which ends its branch, and the one
       walker serves the hints in order, so it can still be walking a
       structure the engine has passed. At ``h_large``, with three structures
       a port, the first structure of each port, whose walk starts together
       with its engine, is a third of the workload.
   * - 533 MHz at the slow corner
     - Missed. ``make synth`` of the whole default H build with every unit
       gave a worst setup slack of −472.1 ps with 2,532 of 187,045 endpoints
       failing, 2,514 in the banks and 18 in the ports. The bank's worst
       paths run from S0's held op through the S0 pick into the wait list
       pointers (−472.1 ps), from the fill path's active entry into the wait
       buffer's read address (−235.6 ps), and from the victim and fill entry
       flags into registered choices (−196.8 and −64.8 ps). The ports fail
       (−139.2 ps) on the path from a bank's wait buffer allocation register
       through the crossbar into the port's store offer register, which no
       unit run times. Every other unit meets the clock in the whole tree.
       ``make synth-bank`` on an earlier tree gave −249.5 ps for the bank
       alone. The default D build (``sea_devmem``, ``sea_bias``) has not been
       through ``make synth``. ``doc/synthesis.rst`` has the figures and
       paths.
   * - cell budgets
     - Missed for the bank, the port and the registers. ``make synth`` at
       ``h_default`` (same tree) gives about 211,700 standard cells a bank
       (budget 80,000), about 45,700 a port (budget 40,000), with 32 write
       bursts a port so that a one-port build keeps new lines queued behind
       its busy MSHRs, and 6,781 for the registers (budget 6,000), which grew
       with the error log's counts of further errors and the device window's
       end. The crossbar (17,851) and the host agent (12,938) are within
       theirs. Most of the bank's cells are the fill and wait buffers'
       per-entry fields and lists in flops (``doc/synthesis.rst`` gives the
       breakdown by submodule), and the tag repair of every way adds a tag
       write entry, a bypass register and an encoder a way. The walker has
       122,994 cells, and no budget is given for it. The device memory path
       has 126,454 cells at the 64 KiB two-bank D build (``scripts/synth.sh
       --unit devmem d_pnr``), no budget given, most of them its write path's
       victim data RAMs in flops.
   * - ``make pnr``
     - Does not pass. ``scripts/pnr.sh`` takes the 64 KiB two-bank D build
       (``d_pnr``) at sizes reduced from the interface specification's layout
       corner (4 ways, 2 ports, 8 MSHRs, 4 engines and 1 walker for 8, 4, 96,
       16 and 4) and unit by unit, and the port, the bank and the device
       memory path by their modules (``doc/synthesis.rst``, Layout). The modules it
       relies on are ``sea_port_ar``, ``sea_port_aw``, ``sea_port_order``,
       ``sea_port_enq``, ``sea_port_rrob``, ``sea_port_wrob``,
       ``sea_bank_lookup``, ``sea_bank_decide``, ``sea_bank_data``,
       ``sea_fill_buf``, ``sea_wait_buf``, ``sea_victim_buf``,
       ``sea_mshr_slice``, ``sea_devmem_read``, ``sea_devmem_write`` and
       ``sea_devmem_host``. Their wrappers follow these modules' ports on
       this tree and must follow any change to them. The glue of the bank,
       the port and the device memory path is not placed. ``sea_devmem_write``
       has 86,844 cells (``scripts/synth.sh --unit devmem d_pnr``), past
       40,000 even alone, because its two victim data RAMs are kept in flops
       (44,156 cells), so ``make pnr`` fails on it, and the whole device
       memory path fails setup by 197.6 ps after synthesis. The reset check
       fails on ``sea_wait_buf`` (``peek_a_req_valid``,
       ``peek_a_data_valid``, formed from list heads that are not reset) and
       on ``sea_bank_lookup`` (S3 hit, victim, owner and error results from
       tag arrays that the sweep in the bank's glue clears). Each unit alone
       is given 30% of the cycle outside its ports, a budget that holds only
       where the unit across the port has a flop behind a decode. The crossbar
       and the bank's decision keep 40% between logic that keeps 30% on each
       side, as the measured paths through them require (``doc/synthesis.rst``,
       Constraints). The paths between units and through the glue, which no
       unit run times, are timed on the whole build's netlist by the last
       step of ``scripts/pnr.sh``, which has not run because the whole build
       has no netlist yet. Units with many ports are placed at a core utilization far
       below 40% so that their pins fit on the die edge. Of ``d_pnr`` only the
       registers were started through the flow (``scripts/pnr.sh regs``),
       and they met setup and hold after clock tree synthesis with 59 hold
       buffers and after global routing (+77.3 ps setup, +0.5 ps hold). That
       run was stopped in its first detailed routing iteration, so their DRC
       count, routing and final slack are not known. ``make gate`` (the whole
       build's synthesis, reset check and top-level test on the netlist) was
       started and has not finished, so the netlist of the whole build has
       not run a top-level test.
       Read by slang, three wrappers of ``syn/units`` leave ports of their
       module unconnected: ``sea_fill_buf_syn`` (``peek_last``,
       ``peek_pick_owner``), ``sea_wait_buf_syn`` (``peek_a_pick_owner``,
       ``peek_a_last``) and ``sea_devmem_host_syn`` (``err_lost``), so a layout
       of those units leaves that logic out or undriven until they are
       brought up to their modules.
   * - CI time
     - Missed against the half-hour aim on two cores. One whole ``.ci/run`` of
       this tree on a clean clone with an empty home folder, on this machine
       (eight cores, 23 GB) with little else running, passed in 1,240 s (20.7
       minutes) and 118 CPU minutes: ``make test`` 5,187 CPU seconds (811
       runs), ``make mutants`` 1,341, ``make formal`` 251, ``make lint`` 190,
       ``make elab`` 97 and ``make coverage`` 6. On two cores the same CPU
       time would take about 59 minutes. An earlier run of nearly the same
       lists took 191 CPU minutes, so the figure depends on the machine's
       state by about a factor of two. It was 291 CPU minutes before the lists were cut:
       ``h_m8`` and ``h_b8m8`` and the further unit testbench builds run in
       ``make regress`` only, only the smallest corners and the unit
       testbenches carry coverage counters, the largest corners run their
       random suites and size-bound directed tests, and the default corners
       the tests whose checks depend on their size (verification plan,
       section Builds and corners). The seven top-level builds are about half
       of what is left, and ``make mutants`` spends most of its time on the
       top-level copies.
   * - ``make coverage``
     - Runs in CI after ``make test`` and reads the data files of its runs,
       so it builds nothing. It fails below 90% of lines or branches in any
       unit, on a runner that leaves no data, and on a missed cover point that
       ``dv/coverage/known_misses.txt`` does not list. That file lists no
       point now. dir_snoop_install_cancel and dir_snoop_victim_reuse reach
       ``c_handed_off_install_cancelled`` and ``c_snoop_entry_stale`` at
       ``h_small``, which was read from the data files of their own runs, not
       from a ``make coverage`` report, because that needs a whole ``make
       test``. ``c_snoop_entry_stale`` is hit once, at one offset of the sweep,
       so a change of the bank's timing can move it out of reach. That test
       reaches the point through a victim entry taken over by a re-entered
       waiter. The other way the point counts, a snoop held in S3 while S6
       allocates a victim entry for its line after an uncorrectable error, is
       set up by no directed test.
       dir_flip_same_page, dir_walker_devmem_probe and dir_snoop_device_victim
       hit three points that an earlier whole run missed. A host-triggered
       flip on a page that the software context has marked cannot happen, so
       it has no point (the verification plan, section Cover points). The bank
       unit testbench does not bind the cover points, so the bank's points
       count only in top-level runs. The planned points that are not yet
       written as cover properties (the verification plan, section Cover
       points) are not checked.
   * - ``make formal``
     - Proves, besides the common cells, per-ID order of R and B and the atomic
       R and B rules in the port's reorder buffers, same-line order in the
       port's order tables, the MSHR slice's entry count, the fill and victim
       buffers' entry rules and one entry per line, the hold of a parked
       snoop until its MSHR is answered, the host agent's credit counts and
       link reset rule, the wait buffer's entry count and list order, the
       flip's table write rule and one flip context per page
       (``doc/verification.rst``, section Formal). Not proved: the
       GrantPending condition at the park itself (S3 parks only while the
       MSHR named has sent its request and has no answer), which the fill
       buffer's contract leaves to S3 and no assertion checks yet. The flip's
       line operation rules are bounded at 18 cycles. Per-ID order is proved
       at 2 and 3 read slots and 2 write bursts only, because larger sizes did
       not finish, and the bank buffers, the order tables and the flip
       contexts are proved at the small sizes of that section only. The read
       reorder buffer's proof ties off the kept and return slots of a wrap
       burst that comes back to its first line, so their rules are checked
       in simulation only, by the port checker. The port
       order and flip context proofs use invariants over internal signals of
       ``sea_port_order`` and ``sea_bias_flip``, so a rename there breaks the
       bind and harness. The host agent's credit counts run in the proof
       only, because the host agent testbench returns early credit pulses
       that can run past the LinkResetAck. The checkers of
       ``rtl/check/sea_formal_binds.sv`` run in the top-level tests only,
       because the unit testbench runners list their own bind files.
       ``make formal`` took 473 s of wall time and 364 s of CPU time with two
       jobs on the loaded machine (22 tasks), and has not been timed on two
       idle cores.
   * - ``make mutants``
     - The table holds 38 deliberate test bugs (``dv/mutants/``): 30 drawn
       over the first units, with later draws for rows whose lines went, and
       eight more, two each, for the stride unit, the walker unit, the device
       memory path and the maintenance sequencer. Of the 38, 34 are killed, M49
       (bank) is proved equivalent with eqy, M41 and M43 are waived as
       equivalent, and M12 (bank) survives. M12 only delays snoop admission. The
       bank unit tests ``dir_snoop_hit_stream`` and ``dir_snoop_beats_busy``
       see the same answer times with it as without, and in the worst case that
       the snoop credits allow the answers drain faster than the fault holds
       admission back. By reasoning, it shows only while answers are held back
       beyond what the specification allows the home, where no bound applies.
       No test kills it, eqy cannot prove it because it is not equivalent cycle
       for cycle, and it cannot be waived because two rows already are. CI runs
       the common, host, stride, walker, device memory, maintenance, port and
       regs rows. The bank rows stay out until M12 is killed or proved, and the
       crossbar has no row. Two bank rows, M18 and M20, sit in
       ``sea_bank_decide.sv`` and ``sea_bank_lookup.sv``, which a rework of the
       bank's S3 can remove. The bank rows and the top-level rows run their one
       killing test. The other unit runners (common, host agent, stride,
       walker, device memory, maintenance, registers) take no test argument, so
       their rows build and run the whole runner up to the first kill.
       ``scripts/mutants.py run --ci --jobs 2 --no-baseline`` took 3,204 s
       (21 killed, 2 waived) on this machine under a load of 14 to 17 with the
       memory gate full, against 532 s for ``make mutants`` in the last whole
       CI run. Most of the time went to the eight top-level copies, which
       waited for room at the gate. The run with its own baselines was not
       timed to its end.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Reason
   * - ``perf_prefetch``, h_small and h_large seed 1
     - Coverage below the 50% target (25.0% at ``h_small``, 39.0% at
       ``h_large``), with accuracy met. The entry "prefetch coverage at
       ``h_small`` and ``h_large``" under Targets missed gives the figures.
       ``h_small`` runs in ``make test`` and ``h_large`` in ``make regress``.
   * - bank unit ``dir_interleaved_pair_reuse:94``, ``m8`` build
     - MSHR reuse over the bound at two MSHRs a bank, in the bank's replay and
       S0 arbitration (``dv/unit/bank/run.sh m8 dir_interleaved_pair_reuse``,
       which runs in ``make regress`` only). MSHR 1 takes its last data beat
       at cycle 435, and its next request leaves at 451, 16 cycles later
       against the bound of 12. Misses of three older lines wait in the replay
       ring for an MSHR. At 439 the ring's replay of a store to MSHR 1's own
       line is killed in S3 because the fill entry it matched in S2 changed
       state before S3, and the kill takes the ring's next miss back from S2.
       S0 then takes a fresh port store, which is killed at 444 for the line
       order against a ring entry of its line and takes the same miss back
       again. A fresh miss of a newer line, taken by S0 at 446, gets MSHR 1 at
       449, and the older miss is killed for want of an MSHR at 451. The other
       637 reuses of the run are within the bound. A freed MSHR is not kept
       for the oldest replay that waits for one, and S0 takes port requests
       between the ring's replays, so the fix belongs to the replay ring's
       resource waits.

Planned tests not written
-------------------------

Every test the verification plan names exists, and every counterexample of
the message model has a directed test of its own. The Findings section of the
protocol models' description names the test of each.

Known weaknesses
----------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Status
   * - file size
     - No bank file is past the 600 lines of logic at which a module is split.
       S2's entry match (``sea_bank_match.sv``), S3's confirmation against the
       live flags (``sea_bank_confirm.sv``) and the return of killed ops
       (``sea_bank_return.sv``) are units of their own. That leaves
       ``sea_bank_decide.sv`` at 720 lines, about 540 of them logic after its
       ports and declarations, and ``sea_bank_lookup.sv`` at 670 lines, about
       500 of them logic. ``sea_bank.sv`` is mostly declarations and port
       maps.
   * - cancelled fill install
     - An install offered after its entry handed the fill engine on is
       cancelled by a snoop that parks in the entry or by the loss of the
       entry's shared copy, and the line goes back to the fill buffer.
       dir_snoop_install_cancel sets up the first cause only. No directed test
       has a SnpInv take an Upgrade's shared copy in that window, and
       ``c_handed_off_install_cancelled`` counts both causes together.
   * - D build test gaps
     - The bank unit testbench builds the H bank only, so the bank's device
       paths are tested only at the top. rnd_bias runs seeds 1 to 8 at
       d_small and 1 to 3 at d_default and d_large in ``make regress``.
       Seeds 9 to 40 at d_small
       (``dv/run_top.sh d_small $(seq -f rnd_bias:%g 9 40)``) and 3 to 8 at
       d_default pass as well. Only its seed 7 at d_small reproduced the hang that sending a flip's operations to the
       front of the replay ring fixed; no directed test does. No bias cache
       hit or miss counter has a register, and ``flip_refused`` is not used
       because the registers refuse a busy or outside command themselves.
       At ``d_large`` the flip tests and dir_snoop_device_fill run in ``make
       regress`` only. dir_flip_same_bias, dir_flip_failed_home,
       dir_flip_waiter_same_bias, dir_flip_failed_miss and
       dir_flip_same_bias_wait passed there once, seed 1, on the build of a
       whole ``.ci/run``. dir_flip_held_upgrade_sweep, dir_snoop_device_fill,
       dir_reset_devmem, dir_reset_devmem_host and rnd_bias passed there on
       seed 1 in one run of ``dv/run_top.sh d_large`` on the tree before the
       tag repair of every way, and rnd_bias seeds 1 to 3 and the reset tests
       at ``d_default`` on the same tree. dir_flip_errors places table read
       errors during software flips to device bias of host-bias pages.
   * - message model counterexample tests
     - dir_bias_ack_overtake and dir_hostwr_victim_order place their cases
       through two hooks of the home model, because its default behaviour
       never produces them. The home takes a BiasGrantAck only when the test
       releases it, which stands for a slow d2h RSP channel, and serves the
       second agent from data a snoop has just forwarded. Without that second
       hook the home reads the line with HostRd, which waits for the HostWr's
       write, and defers the device's Upgrade behind it. The write order test
       detects a victim write issued too early through the memory model's
       per-line order check, the order of the two writes and the final image.
       No planted design fault has been run against either test.
   * - victim entry freed by a write response
     - The design review's case of an op joining a victim entry that the AXI
       write response frees (DR-21) needs the D bank, which the bank unit
       testbench does not build. Its WbAck form is tested (bank unit
       dir_join_victim_ack), and no test places a request on the write
       response's cycle.
   * - prefetching in the other tests
     - PF_CTRL resets with both enables clear, so the top-level tests run
       without prefetching except the prefetch tests
       (``dv/tests/sea_test_prefetch.svh``) and ``dir_walker_host_bias``,
       which set it.
   * - replay ring and new requests
     - Re-entries and new requests are not held back while the replay ring
       waits for a resource, so they can take a released MSHR, fill entry,
       victim entry or way ahead of the ring's head. Found by reasoning, never
       seen beyond the bound. Keeping the first released resource of the kind
       the ring waits for from every request outside the ring (for up to 32
       cycles, or until a ring request passed S3) hung rnd_bias seed 2 at
       ``d_small`` (``dv/run_top.sh d_small rnd_bias:2``), with a port read
       of a device memory line never answered, so this tree does not keep
       anything. A copy of this tree with that keep put back hangs the same
       way at cycle 23,552 whether or not the port's read path has the
       start rule of a burst with a kept slot, so the hang is the keep's own. On the same copy ``rnd_bias:1`` at ``d_small``
       stops on the bank checker's fill reuse assertion, because the keep
       hides a free fill entry from a draining fill list's head, which then
       takes its own entry back. A keep would have to leave the heads of
       draining lists out, and one for fresh requests alone has not been
       tried.
   * - resource waits
     - A draining list's head woken by a release can lose the resource to a
       fresh request, and no bound on the number of such losses is derived.
       The progress bounds that the bank checker asserts (64 cycles for each
       owner of the bank for a draining list's head, 256 cycles for the
       ring's head) are allowances for S3's holds and the higher S0 sources,
       not derived cycle by cycle. Its wakeup assertions cover waits for an
       MSHR or a fill entry only, so a lost wakeup of a wait for a victim
       entry or a way is caught by the test watchdogs alone. No directed test
       builds the case of a draining fill list's head that needs a victim
       entry while every victim list's head needs a fill entry. The rule that
       keeps a victim entry spare is exercised by the random tests alone. On
       this tree rnd_ops at the m8 corner of the bank unit testbench (the
       binary that ``dv/unit/bank/run.sh m8`` builds, run with ``+test``,
       ``+seed`` and ``+sets``) passed on seeds 1 to 500 with one set and the
       default mix, and on seeds 1 to 500 with two sets and with three sets,
       30% line operations and 15% snoops (``+ops=30 +snoops=15``). A flip's
       operation may take the last spare victim entry by reasoning about the
       D build, and the bank unit testbench builds the H bank, so that case
       has run only in the D-build top-level tests. The spare count feeds
       S3's victim availability and has not been through synthesis.
   * - bank response write port
     - S6 and the fill path share one write port into the response and
       snoop-answer queues. S6 wins, and a blocked fill answer stops S0
       admissions until it is written. Hitting stores that read the wait buffer
       take every other cycle from the fill path while they last. Writeback
       data leaves at one beat every other cycle.
   * - read-modify-write queue
     - Two entries, which limits partial stores and atomics on hits.
   * - port store offer
     - Each port has one store offer register and one claim register for all
       its bank queues. While they hold stores for a full bank, the port's
       stores to other banks wait. A store that finds both registers empty takes
       two cycles from its queue entry to the offer register, one more than a
       load takes to its queue head.
   * - port answer register
     - A beat on the crossbar's second lane waits in one register until a
       cycle without a first-lane beat for the port, and the second lane takes
       no other beat meanwhile. No bound on that wait is derived.
   * - read hold queue
     - Two entries. A third held read waits at the head of the read pipe and
       holds the reads behind it.
   * - write merging
     - A load entering a bank queue closes every store in that queue to
       merging. The offered store, the claimed store and, while the claim
       register is free, the next store of each queue up for a claim do not
       merge. Fewer writes merge than the specification allows, which is not
       visible at AXI.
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
     - A bank that refuses a device memory beat holds its new MSHR requests
       until the line is in, which bounds the read data stage by ``T_stage``
       for any home latency. Host memory misses of that bank therefore pause
       for up to ``T_stage + 1`` cycles for each of its device memory lines.
       The streaming target is measured in the H build, where nothing is
       held, and the cost of the pause to host streaming in a D build is not
       measured. A line whose read has an error response also waits for the
       error log, which ``T_stage`` does not count. The longest wait of a line
       at the master's R channel was 12 cycles against 26 at ``d_small``
       (``dv/run_top.sh d_small dir_stage:1``, and rnd_bias on seeds 1 to 3)
       and 40 against 74 at ``d_default`` (dir_stage on seed 1, rnd_bias on
       seeds 1 and 2).
   * - device-bias snoops in buffers
     - A snoop to a device-bias line found in a fill or victim entry is
       answered as a protocol error, as one found in the cache is. The faulty
       home mode's snoops in dir_snoop_device_victim reach the victim entry
       case (answered RspI and logged, cover point
       ``c_snoop_device_bias_entry``). dir_snoop_device_fill snoops
       device-bias lines across the arrival of their fill data and passes at
       ``d_small`` and ``d_default``. Which of its rounds found the fill entry
       rather than the cache is not visible at the ports, and the bank unit
       testbench builds the H bank only.
   * - S2 choices found out of date
     - A port request whose owner entry changed between S2 and S3 (started
       draining, installed or acknowledged) is replayed, and so are the port
       requests behind it in S1 and S2. An entry no longer frees under such a
       request. A demand request that finds every way of its set barred by
       array work replays at once without waiting for a release. A request
       that entered S3 behind a tag write of its set waits there one cycle
       when that write touches a way its decision reads. None of these was
       measured separately: the hit-rate, streaming and snoop figures of the
       tests named under 533 MHz include them.
   * - device memory unit
     - A write-queue head waiting on a same-line write blocks the whole queue
       for up to a write latency, flip writebacks included, and the read queue
       behaves the same way. Reads return at most a line every two cycles. A
       bias-cache miss stalls all lookups for a table read.
   * - host flip wait bound
     - ``dir_host_flip_wait`` measures ``T_host`` in the worst case its
       derivation names: eight HostRds to eight device-bias pages whose 64
       lines are all dirty, with the bound's assumptions. Worst HostRd wait
       4,522 cycles against 11,064 at ``d_small``, 1,762 against 6,096 at
       ``d_default`` and 1,498 against 5,880 at ``d_large``
       (``dv/run_top.sh d_small dir_host_flip_wait:1``, likewise the other two
       corners). The bound takes ``L_wb`` as the home model's 160-cycle
       latency, so ``L_held`` is 160, not the 40 of the specification's
       figures. Its HostWrs find the pages in host bias and wait for no flip
       (58 cycles at most), because the home holds dirty data only of lines
       the second agent took under host bias. No test builds a HostWr that
       waits for the host context. The random phase of rnd_bias checks every
       HostRd and HostWr against ``T_host`` plus an allowance of the test's own
       for the request's service, outside the assumptions of ``T_flip`` (a
       master ready 70% of the time, random extra latency, engine traffic on
       the master), so it is a progress check. Worst seen there for a HostRd:
       574 cycles against 33,600 at ``d_small`` (``dv/run_top.sh d_small
       rnd_bias:1 rnd_bias:2 rnd_bias:3``), 365 against 17,592 at
       ``d_default`` (seeds 1 and 2). ``sea_bias_checker`` asserts in every
       D-build run that at most ``HOST_SLOTS - 1`` other host-triggered flips
       start while a host request waits for the host context.
   * - failed bias pages
     - The block holds four pages whose table read failed, as the interface
       specification states. A fifth failed read stalls every bias lookup, and
       so every device miss that needs one and every host request, until a
       read of its table line succeeds. A table that keeps failing therefore
       stops device memory traffic. The devmem unit test
       ``failed_pages_full`` covers the stall and its end.
   * - flip bound with writebacks outstanding
     - The writeback phase of perf_flip_bound fills every victim entry but
       the spare one (seven of eight) in every bank with DirtyEvicts whose
       WbAck the home holds back 200
       cycles, and starts a flip while they wait. The DirtyEvicts come from a
       range clean-invalidate of dirty host lines, not from evictions, because
       the interface specification does not state the replacement order and
       conflict misses at ``d_default`` evicted the dirty lines before the
       home held their WbAck. The clean-invalidate command stays open until
       those WbAcks arrive, so it is still running, though issuing nothing,
       while the flip runs. No test starts a flip while DirtyEvicts of
       evicted lines hold the victim entries.
   * - flip bound and victim entries held by waiting reads
     - Found by review (design review, RR-04), not yet seen in a run. A read
       of a flushed line that joins its writeback victim entry during a flip,
       and after the write response finds every MSHR held by the flip's mark,
       keeps that entry until the flip ends. With five such reads at the
       smallest D build and write latencies of 200 cycles, a flip of a page
       with 56 dirty lines takes at least 3,824 cycles against ``T_flip`` of
       2,776. No test builds the case. At ``d_default`` and ``d_large``
       dir_flip_drain_victim and dir_flip_drain_upgrade cannot hold every
       MSHR of a bank with one page's lines, so there they check only that
       the flip and the accesses end.
   * - stale flip flag at the ring's head
     - The fix of design review RR-03 (a release and a kill in one cycle) is
       covered by the re-entry checker's ``assert_op_wait_in_ring_wait`` in
       every run. No directed test builds the cycle, and the assertion has not
       been run against the RTL before the fix.
   * - maintenance completion
     - A done pulse carries only its source. ``sea_maint`` counts the
       operations its banks took against the done pulses they return, so a
       done for an operation never taken would end the command one operation
       early, before that operation's writeback is acknowledged, or, with none
       outstanding, wrap the count so that the command never ends. Rejecting
       such a pulse needs an identity carried with every operation through the
       bank's input register, operation queue, wait entry, victim entry and
       done queue, and a table of open identities in ``sea_maint``, which is
       more than a local change. In simulation ``sea_maint_checker`` flags a
       done pulse from a bank with no maintenance operation open
       (``a_bank_done_owed``), but not one from a bank with others open.
   * - line operations and port requests
     - A bank allocates an operation's wait entry only while its arrival queue
       is empty and holds port requests back meanwhile, so a maintenance range
       slows the port requests of every bank it passes. The effect on the hit
       rate has not been measured.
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
     - ``dv/run_top.sh`` and the bank unit runner take a failure as known only
       where ``dv/tests/known_failures.txt`` (or the bank's list) names its
       test, corner and seed and a pattern that matches its FAIL message and
       every error line of its log. Any other failure of a listed test fails
       the runner.
   * - credit exhaustion
     - The tests use up the device's d2h REQ credits, and its d2h SNPRSP and
       DATA credits only while the home breaks its four-cycle return rule on
       purpose (``dir_link_credits``). The home's h2d SNP credits run out, but
       its h2d RSP and DATA credits never do (at least 5 of 8 and 13 of 16
       stay), because the device returns them within a few cycles and the
       home cannot hold its buffers.
   * - D-build test coverage
     - At the D corners the reset tests of the H suite (dir_reset_first_access,
       dir_reset_midtraffic, dir_reset_link_reset, rnd_reset) and every H
       directed test run with the device window closed, so they exercise
       host memory only. Three tests reset the block with the window open.
       dir_reset_devmem and dir_reset_devmem_host reset it with device memory
       reads and writes outstanding and a flip running, and
       dir_reset_devmem_host also with engine traffic to both device-bias
       pages and the second agent's loads waiting on HostRd. rnd_reset_dev
       adds random engine traffic, the second agent's stores and atomics,
       flips in both directions and host-triggered flips. No test writes
       FLIP_CMD during the sweep or the link reset, and no reset test injects
       device memory errors or poison. At LinkReset the home model records a
       device memory line that the device held in E or M as poisoned in its
       own memory, where the specification keeps device memory's value. The
       home reads such a line with HostRd before it grants it or hands it to
       the second agent, but the reference model takes the poison mark too.
       rnd_reset_dev clears that mark after LinkReset, while
       dir_reset_devmem and dir_reset_devmem_host keep it and so would accept
       SLVERR on such a line. In the mixed random suite the second
       agent flips page 2 to host bias once, and no flip to device bias runs
       (rnd_bias, rnd_maint and rnd_reset_dev have both directions).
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
   * - first use of a line with an uncorrectable data error
     - A demand access that hits a prefetched line is counted as a use in S3.
       If S6 then finds an uncorrectable error in the clean line, the line is
       dropped and the access misses again, so it is also counted in
       CNT_DEMAND_MISS, where the scoreboard counts only the miss. Found by
       reasoning, not seen in a test.
   * - late count registers
     - Each fill entry keeps the hidden cycles of its late demand access in 16
       flops until its fill finishes. They have not been through ``make
       synth``.
   * - long lists
     - A walker stays at most the hint's depth (15 at most) nodes ahead of the
       last used node of a list, and it learns each next node a fill latency
       after the last. Once the engine reaches a list it gains on the walker,
       and the later nodes of a long list are late or missed. A walk held at
       its depth limit keeps its walker until the idle timeout, while hints
       for other structures wait.
   * - walker storage
     - The frontier (64 entries of 56 bits a walker) and the hint queue (four
       125-bit entries a port, 4,000 bits at eight ports) are flops, below the
       4,096-bit size from which arrays go through the RAM wrappers. Neither
       has been through ``make synth``.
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
       hinted with a depth below its own can stall at its depth limit until
       the timeout.
   * - prefetch scoreboard
     - The top-level scoreboard sees demand accesses at the ports, not at the
       banks. A demand access accepted within a few cycles of a prefetch's
       RdShared, or of its grant, can be counted on the other side of it than
       the bank counts it.
   * - specification gaps found by the testbench
     - The specification does not say what happens to a host-bias grant in flight when BiasGrant
       arrives, so dir_flip_failed_miss does not store to its missed line
       after the flip. A master error response is logged
       ERR_DECODE, while the fill it poisons is consumed as ERR_POISON, and
       which one an access records first is not stated, so dir_devmem_errors
       accepts either. perf_flip_bound polls FLIP_STATUS.DONE or
       STATUS.FLIP_BUSY, so a flip time it measures can count up to one
       register read beyond the rise of DONE.
       dir_flip_errors counts the failed table reads at the memory model,
       because how many lookups a flip makes of a page whose table line keeps
       failing is left to the design.
   * - wait entries kept for line operations
     - While line operations run at a bank, and for 16 cycles after the last
       one was offered, a port request or prefetch is taken only while more
       than two (H build) or three (D build) wait entries were free in the
       cycle before. Otherwise the D build keeps one entry for flips and the H
       build none. During a maintenance command a bank therefore has one or
       two entries fewer for engine requests. The effect on the hit rate
       during maintenance has not been measured, and the performance tests
       run at the H corners only.
   * - maintenance runs not yet made
     - dir_maint_flip has not been run on a bank without the wait entry kept
       for line operations, so it is not shown to fail there. The maintenance
       tests at h_m8, h_b8m8 and h_b8p8m8 (rnd_maint seeds 1 to 3 at h_b8m8,
       seed 1 elsewhere) ran by hand on the present bank and passed; in
       ``make regress`` they are not yet run as one list.
   * - maintenance behind flips
     - The operation arbiter offers a waiting maintenance operation once the
       bank has taken four flip operations since the last one, and the bound
       of a range while flips run rests on that. It does not bound the wait of
       a maintenance operation in the bank's input register for more than two
       free wait entries, which flip operations pass. No case has been found
       in which flips keep that many entries taken, and dir_maint_flips shows
       only that the range ends within its bound at d_small and d_default.
       Without the test's snoop flood an arbiter that lets maintenance in only
       between flip operations still finishes the range in time, because both
       flip contexts are seldom between flushes at once, so the test shows the
       old fault only with the flood. The count stops at four. When the bank
       takes four flips after a maintenance operation before the sequencer
       offers the next one (sea_maint loads one bank's slot a cycle, so at the
       default build the offer can come three cycles after the take), a
       further flip taken before that offer is not held back by the full
       count, and the next maintenance operation can find more than four flip
       operations ahead of it in the bank. Found by reasoning, not seen in a
       run.
   * - flip bound and wait entries
     - The flush term of ``T_flip`` lets each of the flip's operations in
       within four cycles. When engine requests hold every wait entry but the
       one kept for flips, the operations of a bank pass through that entry
       one at a time, about ``T_line`` each. Found by reasoning, not
       measured.
   * - link response rules at the top level
     - The top-level home's faulty mode (dir_home_stray) cannot see which
       MSHRs are allocated and unsent. It holds the request credits back so
       that misses wait in MSHRs, and names an MSHR whose last request is
       answered with the next gen, which is the waiting miss's tag only if
       that MSHR was allocated again. A response in the few cycles between a
       request entering the bank's link request queue and leaving on the
       link is sent only by the bank unit testbench's home
       (dir_stray_unsent).
   * - host request bound
     - ``T_rd`` and ``T_wr`` hold only for a master that is always ready and
       returns reads in order, with no bias cache miss but the request's own.
       A slave that reorders reads can keep one read waiting without a bound.
       The bounds count every queue entry and read slot as taken by another
       line, and no test builds that case. The final phase of rnd_bias and
       dir_stage check every HostRd and HostWr of a phase that meets the
       assumptions against them. Worst seen at ``d_small`` (``dv/run_top.sh
       d_small rnd_bias:1 rnd_bias:2 rnd_bias:3 dir_stage:1``): 228 cycles
       for a HostRd against 3,330 and 201 for a HostWr against 1,826. At
       ``d_default`` (rnd_bias on seeds 1 and 2, dir_stage on seed 1): 229
       against 8,050 and 202 against 2,858.
   * - coverage figures
     - Verilator's line coverage counts the statements of procedural blocks
       and the decision arms, not continuous assignments or the terms of a
       condition, so a unit built of assignments alone has no figure and the
       branch figure says nothing of expression terms. A point counts as
       covered when any instance ran it in any corner, so one bank or one
       corner can cover a line for all. A run that stops on an error, an
       assertion or a time-out writes no data, so a known failure such as
       ``rnd_bias`` adds nothing. ``make coverage`` needs the data of every
       runner of ``make test``, so it fails after a partial run.
   * - cover point precision
     - The line-state points follow the tag writes of each way, so a write of
       another line into a valid way counts as an eviction and an install, and
       an Upgrade counts S to M across the fill buffer, where the way holds
       nothing meanwhile. ``c_probe_miss_device_memory`` counts a walker probe
       miss on device memory whatever its bias, and the flip points of the
       MSHRs do not tell the flip's direction. ``c_walker_hint_dropped``
       counts hints dropped for a full queue and malformed hints together.
       Cover points are bound only in the top-level build, so the unit
       testbenches add to the line and branch figures but hit no point.
   * - tag repair of every way, timing
     - A lookup repairs every way of its set with a tag error in one write, so
       the tag write port, S3's output register, the lookup's bypass
       registers and the array's encoders are one per way. ``make synth`` of
       the whole default H build includes it (``doc/synthesis.rst``), and none
       of its paths is among the bank's worst. ``make synth-bank`` has not
       been run on it.
   * - port timing alone
     - ``make synth-port`` on the present port gives −324.6 ps with 330 of
       11,984 endpoints failing and 46,544 cells (budget 40,000). Every
       failing endpoint starts or ends at a crossbar port, which the unit run
       times with 70% of the cycle outside: the response valid into the write
       reorder buffer's atomic value, a bank queue's line RAM into
       ``bank_req`` and ``bank_ready`` into that RAM's read enable. The whole
       tree's ``make synth`` has not been run on the present port.
   * - dir_ops_closure
     - The test has not been run on an arbiter that moves its offer, and no
       cover point shows that it produces a maintenance offer held while a
       flip's operation arrives.
   * - protocol models
     - The message model leaves out credits, LinkReset, poison and timing. The
       pipeline model runs with at most two requests in flight, takes the bypass
       of S3's registered outputs into S2 as complete rather than modelling its
       register timing, chooses victim ways and free entries in S3, and models
       the arbitration share for flip operations only. Progress is checked by
       draining, which finds deadlocks but not livelocks, so the model keeps the
       ring-front rule for a flip's operations without showing that it is
       needed (``model/README.rst``). Timed one at a time under a machine load
       of 10 to 23 on eight cores, ``make -C model`` took 271 s for link_h,
       1,027 s for link_d, 632 s for pipeline_two_ways, 252 s for
       pipeline_one_way and 312 s for pipeline_flip, so three runs passed the
       five-minute limit. They were not cut, because link_d's verifier took
       291 s under a lighter load, and no run has been timed on an idle
       machine.
   * - port slot counts in the interface specification
     - The interface specification does not give the number of read slots
       or store slots of a port, so a test cannot be shown from it alone to
       fill them. The architecture gives 32 of each (the read slot fields and
       the line buffer). dir_wrap_slots_full applies reads of 31 lines ahead
       of the WRAP read, and dir_wrap_write_slots_full writes of 16, 30 to
       33, 48 and 64 lines ahead of the WRAP write. At 31, 32 and 64 lines the
       WRAP write's B comes about 560 cycles after the long write's, one home
       latency, which shows the store slots full
       (``dv/run_top.sh d_default dir_wrap_write_slots_full:1``).
