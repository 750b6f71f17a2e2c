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
     - S2 computes the hit way, the victim way and the owner entries, and S3
       confirms them against live flags, as the architecture's bank pipeline
       section describes. Not built yet: S3's outputs (tag write, entry tables,
       wait-list updates, allocations and events) still take effect in S3's own
       cycle rather than from a register a cycle later; same-line order against
       replays in S1, S2, the hold register and S6 is still compared in S3; the
       free MSHR, fill and wait entries are still found in S3's cycle by priority
       encoders over registered valid flags, not chosen a cycle ahead (a victim
       entry is counted on only where two are free or S6 reads no dirty line);
       an entry named by a request in S2 or S3 can still free, and S3 replays
       that request instead. The bank unit testbench passes its list at the
       small, default and m8 corners on this tree, and
       ``dv/run_top.sh h_small`` passes its list apart from its listed known
       failure. The other top-level corners have not been run on it.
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
   * - prefetch coverage at ``h_large``
     - ``perf_prefetch`` at ``h_large`` (``make test``) measures 40.9%
       coverage and 100% accuracy (CNT_PF_USED 548, CNT_PF_LATE 39,
       CNT_DEMAND_MISS 752, CNT_PF_ISSUED 587). The target applies to the
       default build only. The likely cause, found by reasoning and not
       measured, is that with three structures a port the first structure of
       each port, which its walk starts together with its engine, is a third
       of the workload.
   * - 533 MHz at the slow corner
     - Missed. ``make synth`` of the whole default H build with every unit
       (the banks with their hooks, stride engines, walkers, maintenance)
       gave a worst setup slack of -1,032.1 ps with 8,550 of 167,150 endpoints
       failing, on the tree before the bank's outputs were registered and
       before the S2 and S3 change. Its worst paths start at S3's registered
       op in a bank and run through the decision into the training and
       prefetch counter events, which then left the bank without a register,
       and on into the stride unit's intake (-921.7 ps) and the registers'
       counters (-1,032.0 ps). The bank's own worst path ran from the host
       agent's response register through the miss latency average
       (-593.5 ps). The port meets the clock in the whole tree (+7.6 ps). The
       bank alone (``make synth-bank``) gave -1,119.5 ps with 2,000 of 26,673
       endpoints failing on the same tree, and -1,085.6 ps with 2,077 of
       26,802 failing on an earlier state of the S2 and S3 change. Since then
       every bank output the training, event, injection and error paths use
       leaves from a flop, the link response is registered before the latency
       average, the prefetch intake starts from registers, and S2 precomputes
       the hit way, victim way and owner entries for S3. Neither ``make
       synth`` nor ``make synth-bank`` has been run on that tree, and the
       default D build (``sea_devmem``, ``sea_bias``) has not been through
       synthesis at all. ``doc/synthesis.rst`` has the figures and paths.
   * - cell budgets
     - Missed for the bank, the port and the registers. ``make synth`` at
       ``h_default`` (tree before the bank's registered outputs) gives about
       181,200 standard cells a bank (budget 80,000), about 40,100 a port
       (budget 40,000) and 6,029 for the registers (budget 6,000). The crossbar
       (17,592) and the host agent (13,284) are within theirs. The bank's fill
       buffer state, wait-buffer lists and replay ring are still in flops. The
       walker has 123,456 cells, and no budget is given for it. The device
       memory path has 126,454 cells at the 64 KiB two-bank D build
       (``scripts/synth.sh --unit devmem d_pnr``), no budget given, most of
       them its write path's victim data RAMs in flops.
   * - ``make pnr``
     - Does not pass. ``scripts/pnr.sh`` takes the 64 KiB two-bank D build
       (``d_pnr``) unit by unit, and the port, the bank and the device memory
       path by their modules (``doc/synthesis.rst``, Layout). The modules it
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
       is given 30% of the cycle outside its ports, the crossbar 20% and the
       bank's decision 10%, which are budgets and not measured shares of the
       top level. Units with many ports are placed at a core utilization far
       below 40% so that their pins fit on the die edge. Of ``d_pnr`` only the
       registers were started through the flow (``scripts/pnr.sh regs``),
       and they met setup and hold after clock tree synthesis with 59 hold
       buffers and after global routing (+77.3 ps setup, +0.5 ps hold). That
       run was stopped in its first detailed routing iteration, so their DRC
       count, routing and final slack are not known. ``make gate`` (the whole build's synthesis, reset check and
       top-level test on the netlist) was started and has not finished, so
       the netlist of the whole build has not run a top-level test.
   * - CI time
     - Missed: ``.ci/run`` took 2,630 s (43.8 minutes) on this machine (eight
       cores, 23 GB) against the 25-minute aim, run once as a whole from a
       clean clone with an empty home folder, while other test builds ran
       beside it. ``make test`` took 2,098 s, ``make mutants`` 532 s, and
       ``make lint`` (240 s), ``make elab`` (351 s) and ``make formal``
       (202 s) ran beside ``make test``. The runners that set the time are the
       large and default corners (``h_large`` 1,117 s, ``d_large`` 1,137 s,
       ``h_default`` 1,068 s) and the 8-bank corners, which build a whole
       top level for two tests (``h_b8p8m8`` 960 s, ``h_b8m8`` 744 s). The
       run used 239 CPU minutes, so on two cores ``.ci/run`` would take about
       two hours, at the limit. That run was of a tree since changed by a
       checker connection and one bank change, after which the failing D
       corner tests were run again and passed; ``.ci/run`` has not been run
       as a whole since.
   * - ``make coverage``
     - Not in CI, because it fails on five cover points. Over the data of the
       one whole ``.ci/run`` (CI time), every unit is above 90%: bank 99.1% of
       lines and 98.9% of branches, common 100% and 100%, devmem 100% and
       98.9%, host 100% and 100%, maint 99.1% and 97.6%, pf_stride 100% and
       94.9%, pf_walker 100% and 98.8%, port 100% and 100%, regs 100% and
       98.6%, top and xbar 100% and 100%, in all 99.6% and 98.8%
       (``make coverage``). Of the 131 cover points 126 were hit. The missed
       points are c_flip_host_page_held_by_sw_flip,
       c_flip_sw_page_held_by_host_flip, c_probe_miss_device_memory,
       c_snoop_device_bias_entry (a snoop to a device-bias line in a fill or
       victim entry, which only a faulty home sends) and c_snoop_entry_stale
       (a snoop whose entry changed between S2 and S3). No test yet aims at
       any of them. The 24 runs of that CI run that stopped on a checker
       connection since corrected left no data, and their reruns were built
       without counters. ``make coverage`` fails on any missed point and has
       no list of known misses, and it fails too if a runner leaves no data.
       The planned points that are not yet written as cover properties (the
       verification plan, section Cover points) are not checked.
   * - ``make formal``
     - Proves per-ID order of R and B and the atomic R and B rules in the port's
       reorder buffers, the host agent's credit counts and link reset rule,
       the wait buffer's entry count and list order, and (bounded, 18 cycles)
       the flip sequencer's completion rule, besides the common cells
       (``doc/verification.rst``, section Formal). Not proved: the port's order
       tables (no request passes an earlier one to its line), one fill or
       victim entry per line and the fill, victim and MSHR entry counts, the
       GrantPending hold rule and one flip context per page. Per-ID order is
       proved at 2 and 3 read slots and 2 write bursts only, because larger
       sizes did not finish. The host agent's credit counts run in the proof
       only, because the host agent testbench returns early credit pulses
       that can run past the LinkResetAck. The flip proof's bound of 18
       cycles does not reach the finish of a flip that writes the table.
       ``make formal`` took 991 s of wall time (354 s of CPU time) on the
       loaded machine and has not been timed on two idle cores.
   * - ``make mutants``
     - The table holds 38 deliberate test bugs (``dv/mutants/``): 30 drawn
       over the first units and eight more, two each, for the stride unit, the
       walker unit, the device memory path and the maintenance sequencer. Of the
       38, 35 are killed, M41 and M43 are waived as equivalent, and M12
       (bank) survives. It only delays snoop admission, and the bank unit test
       ``dir_snoop_hit_stream`` sees the same answer times with it as without.
       A scratch bank unit test, not kept, held the snoop answer channel not
       ready for 10 and for 30 cycles while eight SnpShared waited and hits
       entered every cycle. With M12 the last of the eight was answered 3
       cycles later (12 against 9 cycles after the channel opened) and the
       other seven in the same cycles. A 2,000-cycle stream of SnpShared under
       periodic answer stalls was answered alike (757 snoops either way). No
       bound of the interface specification tells the two apart, so M12 has
       no test that kills it. The whole bank unit run, with the cases of the
       S3 redesign review, gave the same results at all three corners on a copy
       with M12 planted as on the unchanged tree. It cannot be waived, because two rows already
       are. No eqy proof was attempted, and the mutant is not equivalent
       cycle for cycle. ``dv/mutants/README.rst`` gives the tests
       each survived. M05 and M39 are killed by ``dir_dev_window_end:1`` and
       ``dir_bias_base:1`` at d_small (``scripts/mutants.py run M05 M39 M20
       --jobs 1 --no-baseline``), M18 by the bank unit test
       ``dir_upgrade_wait_share`` and M34 by the bank unit entry
       ``rnd_bank:14:1`` at the m8 corner, whose watchdog fires. CI runs the common, host, stride, walker,
       device memory, maintenance, port and regs rows. The bank rows stay out
       until M12 is killed or proved, and the crossbar has no row.
       ``scripts/mutants.py run --ci --jobs 2`` took 826 s before the port and
       regs rows joined, well above the three-minute aim. With them it has not
       been timed: two runs were stopped, after 31 and 26 minutes, with their
       first two baseline builds unfinished, because the machine had run out
       of memory.
       Eight of the new rows (the seven port rows and M39) and five
       baselines are top-level builds, so the target will take several times
       longer.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Reason
   * - bank unit ``dir_store_miss_reuse``, small and default corners
     - 400 full-line store misses to fresh lines, queued at once against a
       home that answers in 60 cycles. At the small corner the first eight
       fills arrive back to back, and the last MSHRs of that round to free
       send their next request 13 to 18 cycles after their last data beat,
       over the MSHR reuse bound of 12, while the other 389 reuses keep it.
       At the default corner (24 MSHRs a bank) 14 of 376 reuses exceed the
       bound, the worst taking 39 cycles. The m8 corner (two MSHRs a bank)
       keeps it, at 7 cycles at most. The cause, traced in this test, is the
       fill path. It takes four cycles a line (pick, perform, install offer,
       install) while back-to-back grants free an MSHR every two cycles, and a
       new miss needs a free fill entry as well as an MSHR, with only two fill
       entries beyond the MSHRs. The later MSHRs of a round therefore wait
       for fill entries. A fill path that offers the install with the last
       waiter's perform and reads the next entry during the offer took two
       cycles a line and brought the worst reuse to 8 cycles at all three
       corners, but with it ``rnd_bias`` seed 6 hangs at ``d_small`` (no
       response for 20,000 cycles from cycle 8,615), for a reason not yet
       found, so it is not in the tree.
   * - ``dir_fill_store_stream``, h_small seed 1
     - Stores with no gaps, two to each of 640 fresh lines, against a fixed
       160-cycle home. Each of the 79 times the full bank freed an MSHR, its
       next request left more than 12 cycles after the fill's last data beat,
       over the MSHR reuse bound, at most 22 (``dv/run_top.sh h_small``).
       With one store to each line (``dir_store_stream_reuse``) the same
       stream keeps the bound, at 10 cycles at most, so the delay comes with
       the waiting store that the fill merges. The same stream in the bank
       unit testbench (two 32-byte stores a line, 160-cycle home, not a listed
       test) shows three causes. Both stores of every line in an MSHR fill the
       wait buffer (``MSHRS/BANKS + 8`` entries), so the next line's stores
       enter the bank only as the fill path performs waiters. Each new line
       costs S3 three cycles, its two stores and a fill install, which holds
       S3 for the tag write port. The fill path takes one cycle more for the
       second waiter, so fill entries run out as well. With the two-cycle
       fill path above, 8 more wait entries a bank, 2 more fill entries and an
       install that holds S3 only for an op that writes a tag, a snoop or a
       line operation, the worst reuse there was 7 cycles, against 16 with
       the two-cycle fill path alone. None of these is in the tree.

Planned tests not written
-------------------------

Every test the verification plan (``doc/verification.rst``) names exists.

Known weaknesses
----------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Status
   * - file size
     - ``sea_bank_decide.sv`` (903 lines) and ``sea_bank_lookup.sv`` (774
       lines) are past the 600 lines of logic at which a module is split.
       ``sea_bank.sv`` (1,649 lines) is mostly declarations and port maps,
       with about 75 lines of logic, after its S0 re-entry, replay ring and
       output queues became units of their own.
   * - mutants of the bank redesign
     - The lines of bank rows M16 and M34 are gone from the RTL after the S2
       and S3 change, and the old text of M36 now matches two lines. Their
       replacements have not been drawn. The bank rows are not in
       ``make mutants``'s CI set, and M12 still survives the bank unit
       testbench.
   * - D build test gaps
     - The bank unit testbench builds the H bank only, so the bank's device
       paths are tested only at the top. rnd_bias runs seeds 1 to 8 at
       d_small and 1 to 3 at d_default and d_large, and only its seed 7 at
       d_small reproduced the hang that sending a flip's operations to the
       front of the replay ring fixed; no directed test does. No bias cache
       hit or miss counter has a register, and ``flip_refused`` is not used
       because the registers refuse a busy or outside command themselves.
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
   * - re-entry order
     - Draining wait lists re-enter in a fixed order, fill entries by index and
       then victim entries. A head that waits for an MSHR, a way or a victim
       entry is retried about every four cycles and holds back every other
       draining list, and each killed retry also replays the port requests
       behind it in S1 and S2. Found by reasoning and never seen: a fill
       entry's head whose miss evicts a dirty line, while every victim entry
       drains a list that waits for a fill entry, would wait for ever. Seen in
       the bank unit testbench at the m8 corner, in rnd_ops with two sets of
       lines, 30% line operations and 15% snoops, on seeds outside the listed
       ones: a victim entry's head waits for a fill entry while the draining
       fill lists that would free one wait behind it, and the test stops on its
       watchdog. Seeds 501 to 580 hang once in 80, on seed 534 before the S3
       redesign and on seed 518 after it.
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
     - A bank takes one fill beat a cycle, and a device memory beat enters only
       in a cycle without a link grant or data beat for that bank. A long run of
       link data into one bank therefore holds the read data stage of
       ``sea_devmem``, and with it device fills and host reads for every bank.
       No bound on that wait is derived and none is checked. The length of such
       a run depends on when the home answers the bank's requests, which the
       specification does not bound, so a bound would need one on the home.
   * - withdrawn bank offers
     - A bias lookup or device memory read offered by a bank and not yet taken
       is withdrawn when a flip marks its page, which departs from the AXI
       rule that a valid is held until its ready. The host request unit holds
       its lookup, read and write offers until taken, and its checkers assert
       it. A fix for the bank was written and run at ``d_default``: the MSHR
       slice keeps a lookup or read on offer under a mark (an answer to a
       lookup taken under a mark is ignored, as now), and a read on offer
       counts as sent for the flip's flush, which then waits for its fill.
       ``sea_mshr_bias_checker`` asserts the withdrawal rule
       (``read_device_bias``, ``lookup_unmarked``, ``read_held``,
       ``lookup_held`` allow a mark to end an offer), so rnd_bias seeds 1 and
       2 stopped on it. Changing that bank checker and verifying the fix under
       rnd_bias did not fit, and the fix is not in this tree.
   * - device-bias snoops in buffers
     - A snoop to a device-bias line found in a fill or victim entry is
       answered as a protocol error, as one found in the cache is, but no test
       reaches the case. The home model never snoops device-bias lines, and the
       bank unit testbench builds the H bank only, so the cover point
       ``c_snoop_device_bias_entry`` is not hit.
   * - S2 choices found out of date
     - A port request whose owner entry changed between S2 and S3 (freed,
       started draining, installed or acknowledged) is replayed, and so are
       the port requests behind it in S1 and S2. A demand request that finds
       every way of its set barred by array work replays at once without
       waiting for a release. Neither was measured separately: the hit-rate,
       streaming and snoop figures of the tests named under 533 MHz include
       them.
   * - device memory unit
     - A write-queue head waiting on a same-line write blocks the whole queue
       for up to a write latency, flip writebacks included, and the read queue
       behaves the same way. Reads return at most a line every two cycles. A
       bias-cache miss stalls all lookups for a table read.
   * - host requests behind the host flip context
     - A host request to a device-bias page that finds the host flip context
       busy is parked, and every parked request looks its page up again when a
       flip ends. The first of them whose answer gives device bias starts the
       next flip. The lookups are granted in a fixed round-robin order over the
       host request slots, and a new request takes the lowest free slot, so a
       request late in that order can lose to new requests for other
       device-bias pages at every flip end. No bound on its wait is derived, and
       rnd_bias does not check one. Found by reasoning, not seen in a test.
   * - failed bias pages
     - The block holds four pages whose table read failed. A fifth failed read
       stalls every bias lookup, and so every device miss that needs one and
       every host request, until a read of its table line succeeds.
   * - flip bound with writebacks outstanding
     - ``T_flip`` now waits ``max(L_w, L_wb)`` for victim entries that other
       lines hold at the start, ``L_wb`` being the home's writeback latency. A
       phase of perf_flip_bound that starts a flip while DirtyEvicts hold
       victim entries was written (``evict_flips``), and at ``d_default`` it
       found no writeback outstanding when the flip started (the flip took 210
       cycles against 592), so it is off and the bound with ``L_wb`` is not
       measured.
   * - maintenance completion
     - Done pulses carry no identity, so a bank that sent a maintenance done
       for an operation it never took would miscount the command. Only the
       checker would catch it.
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
     - ``dv/run_top.sh`` matches a listing by corner and by test name, or by
       test and seed where the listing names one (``rnd_bias:7``). A listing
       by name alone covers every seed of the test at that corner, so it hides
       failures of the seeds it does not describe.
   * - credit exhaustion
     - The tests use up the device's d2h REQ credits, and its d2h SNPRSP and
       DATA credits only while the home breaks its four-cycle return rule on
       purpose (``dir_link_credits``). The home's h2d SNP credits run out, but
       its h2d RSP and DATA credits never do (at least 5 of 8 and 13 of 16
       stay), because the device returns them within a few cycles and the
       home cannot hold its buffers.
   * - D-build test coverage
     - At the D corners the reset tests and every H directed test run with
       the device window closed, so they exercise host memory only, as do
       the maintenance tests other than dir_maint_devmem, dir_maint_flip and
       rnd_maint. No test resets the block while the device memory master
       has reads or writes outstanding. In the mixed random suite the second
       agent flips page 2 to host bias once, and no flip to device bias runs
       (rnd_bias and rnd_maint have both directions).
     - At the D corners the maintenance tests, the reset tests and every H
       directed test run with the device window closed, so they exercise host
       memory only. dir_reset_devmem resets the block with device memory reads
       and writes outstanding and a flip running, at every D corner, with the
       second agent idle. No test runs maintenance commands on device
       memory lines under traffic or during a flip. The maintenance outcome
       model takes an invalidated line's value from the home's memory, which
       for a device memory line is not device memory, so rnd_maint would need
       a device-aware outcome before it could take device lines.
       dir_maint_devmem sets that outcome itself, line by line. In the mixed
       random suite the second agent flips page 2 to host bias once, and no
       flip to device bias runs (rnd_bias has both directions).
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
   * - late count of a lost prefetch
     - A demand request that joins a prefetch fill entry is counted late when
       it joins. If a snoop then takes the entry's copy before the install, the
       request misses again on re-entry and is counted as a demand miss too,
       where the scoreboard counts only the miss. Found by reasoning, not seen
       in a test.
   * - prefetch coverage at the small corners
     - ``perf_prefetch`` at ``h_small`` (``make test``) measures 24.9%
       coverage and 98.7% accuracy (CNT_PF_USED 166, CNT_PF_LATE 66,
       CNT_DEMAND_MISS 435, CNT_PF_ISSUED 235, CNT_PF_DROPPED 178), below the
       27.1% it measured with a four-entry hint queue, a 16-node frontier and
       an idle count restarted by uses alone. The target applies to the
       default build only. Where the coverage is lost at this corner has not
       been measured. Likely causes, found by reasoning: with eight MSHRs and
       the reserve at 4, at most three prefetches are in flight, and a probe
       that finds no MSHR beyond the reserve is dropped, which ends its
       branch. The one walker serves the hints in order, so it can still be
       walking a structure the engine has passed.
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
     - A flip's operations go ahead of maintenance at every bank, so flips
       that follow one another without a gap keep a maintenance command from
       progressing, and ``T_range`` holds only between flips. Found by
       reasoning.
   * - flip bound and wait entries
     - The flush term of ``T_flip`` lets each of the flip's operations in
       within four cycles. When engine requests hold every wait entry but the
       one kept for flips, the operations of a bank pass through that entry
       one at a time, about ``T_line`` each. Found by reasoning, not
       measured.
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
   * - stray responses
     - An MSHR counts as having sent its request once the request enters the
       bank's two-entry link request queue, so a stray grant or Retry that
       names it in the few cycles before the request reaches the link is taken
       as its answer. A Retry is taken even after grant beats of the MSHR
       have arrived, which a home that keeps its obligations never does. The
       beats stay, and the beats of the grant that follows the re-issue are
       then reported as strays. A grant's state is not checked against the
       request (a GrantS for RdOwn is taken). Found by reasoning, not tested.
   * - protocol error reports
     - The bank's error queue drains one report a cycle and drops reports
       beyond its four entries, so a home that sends a stray response and a
       stray beat in every cycle loses reports. Found by reasoning, not
       tested.
   * - link response rules at the top level
     - Responses to a request that has not yet left on the link, grants in a
       state the request does not allow and a Retry after a grant beat are
       sent only by the bank unit testbench's home (dir_stray_unsent,
       dir_stray_retry_beat and dir_stray_grant_state). The top-level home
       model has no mode that sends them.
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
   * - protocol models
     - The message model leaves out credits, LinkReset, poison and timing; the
       pipeline model runs with at most two requests in flight. Progress is
       checked by draining, which finds deadlocks but not livelocks
       (``model/README.rst``). Neither model covers the reworked S3-to-S0 loop.
