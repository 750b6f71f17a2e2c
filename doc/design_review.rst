Seaside-ACC design review
=========================

The architecture was reviewed twice, before its design work, by reviewers who had
no part in it. They worked concrete cases through the plan: operations that meet
on the same state, full queues, errors and resets in mid-operation, and the
budgets. Each fault they could show is listed below with its fix, which the
architecture and the interface specification now contain. Rows DR come from the
first review and rows SR from the second. The last column names the test that
covers each case. A test named here that does not exist yet is in the
known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 7 8 35 32 18

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-01
     - high
     - Two loads to one line miss in consecutive cycles. The younger one checks
       the MSHRs in S2 before the older one's MSHR exists, so the line gets two
       MSHRs, two link requests and two ways.
     - The S2 match includes the entry that the request in S3 allocates in the
       same cycle.
     - dir_same_line_two_ports, bank unit dir_same_line_misses, pipeline
       model
   * - DR-02
     - high
     - An atomic is granted M but must replay, and a snoop from a contending
       agent reaches S0 first each time, so the atomic never completes.
     - The fill path performs every waiter the grant satisfies, atomics and
       partial stores included. A snoop to a just-granted line waits for the
       oldest satisfied waiter.
     - dir_atomic_contention, message model
   * - DR-03
     - high
     - A host-bias line is granted E without data and a SnpInv follows. The
       device must read device memory before it can answer, which has no bound.
     - A grant that must supply data always carries it. The home reads the line
       with HostRd first.
     - dir_host_bias_grant (not yet written)
   * - DR-04
     - high
     - During a flip to device bias, BiasGrant overtakes a recall HostWr. The
       engine reads stale data and writes, and the late HostWr overwrites it.
     - BiasGrant is sent only after the HostWrAck of each recall write, and
       HostWrAck only after the write response on the master.
     - dir_flip_device_recall (not yet written), message model
   * - DR-05
     - high
     - Hits to one bank every cycle keep its data array busy, so its fills never
       write, its fill buffer fills, and the shared host DATA channel stops for
       all banks.
     - A fill buffer entry is reserved at MSHR allocation. A fill that has waited
       two cycles takes the data array from the next S0 winner.
     - dir_hot_bank
   * - DR-06
     - high
     - A software flip to device bias waits for BiasGrant while a host request to
       another device-bias page takes the only flip sequencer and blocks the
       recall HostWr behind it. Deadlock.
     - Separate software and host-triggered flip contexts. Waiting host requests
       are parked, other pages proceed, and per-line order is kept.
     - dir_flip_parking, rnd_bias (both not yet written)
   * - DR-07
     - high
     - A dirty line with a double error is written back poisoned, fetched again
       and installed clean, and later hits return bad data with OKAY.
     - A poison bit in tags and in fill, wait and victim entries, carried on all
       data paths. Hits on poisoned lines get SLVERR. A clean line with a double
       error is refetched once.
     - dir_dirty_victim_dbe, dir_poison_reload, dir_ecc_inject, bank unit
       dir_ecc_data
   * - DR-08
     - high
     - A set/way clean-invalidate lands between the two passes of an atomic on
       that way, and the atomic's write goes into an invalid way.
     - Set/way operations read the tag first and re-enter as line operations
       under the per-line rules.
     - dir_maint_setway, rnd_maint (both not yet written)
   * - DR-09
     - high
     - A range clean sends WbClean, a miss evicts the line silently before
       WbAck, and an earlier SnpInv is answered RspI, so the home serves stale
       memory.
     - A clean copies the line to a victim entry that stays until WbAck, answers
       snoops with data and holds later requests.
     - dir_snoop_victim (DirtyEvict victim only), rnd_maint (not yet
       written)
   * - DR-10
     - medium
     - The device alone is reset with a request outstanding. A new miss reuses
       the MSHR and the old grant fills it with the data of another line. The
       credit counts disagree.
     - LinkReset is sent after the sweep and ingress is dropped until
       LinkResetAck. The home abandons its transactions, poisons device-owned
       lines and re-issues credits. The ports are not ready until then.
     - dir_reset_midtraffic, host agent unit reset_in_traffic,
       dir_reset_first_access, rnd_reset
   * - DR-11
     - high
     - Held snoops were not limited by credits, so a burst of them answers late.
       A prefetched S line with a merged store held a snoop through a whole
       Upgrade round trip.
     - Snoop credits device-wide, kept by a held snoop until its last data
       beat (15 in this review, 8 after DR-16). A snoop waits only for a waiter
       the grant satisfies.
     - dir_snoop_burst, dir_snoop_flood, bank unit dir_grant_s_store_snoop,
       dir_prefetch_store_snoop (not yet written)
   * - DR-12
     - medium
     - A flood of snoops to absent lines takes every S0 slot of a bank, so flips
       and port requests starve and no flip bound exists.
     - Snoops and replays take at most three of every four slots while anything
       else waits. The flip bound is derived from that share.
     - dir_snoop_flood (port share), perf_flip_bound (not yet written)
   * - DR-13
     - high
     - On a single hinted list the walker learns each next node when the engine
       does, and all prefetches are late. Tree searches waste half their
       prefetches.
     - A hint queue lets engines hint later structures while walking the
       current one. The acceptance workload is fixed before any measurement.
     - perf_prefetch (not yet written)
   * - DR-14
     - medium
     - With few MSHRs each is held for the round trip plus 16 cycles and then
       reallocated, giving 88.9% of the streaming target.
     - The MSHR is freed when its last data beat is in the fill buffer, and
       reused within 12 cycles beyond the host latency.
     - perf_stream_m8, perf_stream_b8m8
   * - DR-15
     - medium
     - Choosing the lowest-density engine by cross-multiplication over 32
       engines needs about 14 ns and 62 multipliers.
     - An 8-bit log-domain density per engine, updated only for the engine an
       event touches, and a registered two-stage minimum tree.
     - stride unit test density, dir_stride_engine (not yet written),
       synthesis timing of the stride unit at 32 engines (not yet run)
   * - SR-1
     - high
     - A miss to the same set picks the way of a dirty line whose atomic is
       between its read and its write, and evicts the old data. The
       acknowledged atomic is lost. A pending scrub write has the same gap.
     - A way with a read-modify-write or a scrub in flight is barred from victim
       choice. A scrub holds its line from its read to its write.
     - dir_rmw_evict, dir_scrub_evict
   * - SR-2
     - high
     - A flip to device bias waits to flush a line whose host-bias miss needs a
       HostRd, and the HostRd waits for the flip. Serving the HostRd after
       BiasGrant instead lets the host cache a device-bias line.
     - HostRd and HostWr are served as host bias until BiasGrant. The home ends
       its host requests to the page before BiasGrant and sends none until
       BiasGrantAck.
     - dir_flip_device_recall (not yet written)
   * - SR-3
     - high
     - After a silent eviction and a new miss, a GrantPending snoop that refers
       to an old grant is held for a link round trip, past the 40-cycle bound,
       and its answer depends on request channel progress.
     - GrantPending snoops carry the tag and gen of the granted request. The
       device holds one only if that MSHR still waits for its response. The
       home sets the flag only while that grant can still be in flight.
     - dir_stale_grant_pending, dir_snoop_before_grant, bank unit
       dir_snoop_stale_grant
   * - SR-4
     - high
     - A dirty host-bias victim's device memory write is still queued when a
       SnpInv takes its data and a newer HostWr to the line follows. The old
       write can land last.
     - An unsent victim write whose data a SnpInv took is cancelled. A sent one
       holds HostWr to the line until its write response.
     - dir_victim_hostwr (not yet written)
   * - SR-5
     - high
     - The older of two same-line stores replays for a tag ECC error or a missing
       MSHR, the younger one performs first, and the line ends with the older
       value.
     - When S3 cannot complete a request, it and every younger request in the
       pipeline are killed and replayed in order ahead of new requests.
     - dir_store_replay_order, dir_store_reject_order, bank unit
       dir_same_line_replay, pipeline model
   * - SR-6
     - high
     - A double error in the tag of a dirty line invalidates it without
       writeback, and later reads return stale memory data with OKAY.
     - Each tag entry is stored twice with separate check bits, and an
       uncorrectable first copy is repaired from the second. Only when both
       copies fail is the way invalidated, logged as ERR_TAG_UE and the interrupt
       raised.
     - dir_tag_dbe_dirty, bank unit dir_ecc_tag

Review of the first H-build RTL
-------------------------------

The first H-build RTL and its first synthesis were read against the same
requirements. The faults below were shown on the code and its measured results,
and the architecture was changed for each.

.. list-table::
   :header-rows: 1
   :widths: 7 8 35 32 18

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-16
     - high
     - Fifteen snoops to one bank, each forwarding a dirty line, need 30 d2h
       DATA beats. With the pipeline in front of them the last answer left 41
       cycles after its snoop at the largest build, so the snoop credit limit
       of DR-11 was too high for the bound. A snoop parked on a fill entry also
       waited for an earlier entry's whole wait list.
     - Eight device-wide snoop credits, with the worst-case sum written out in
       the interface specification (Bounds). A parked snoop interrupts the
       wait list being served and is answered right after the oldest waiter
       its grant satisfies.
     - dir_snoop_dirty_burst at h_large, dir_parked_snoop_wait_list, bank unit
       dir_parked_snoop_order, the snoop latency check on every snoop of every
       test
   * - DR-17
     - high
     - Whole lines sat in flop queues at every hop (port, crossbar, bank
       pipeline, response, snoop-answer and victim buffers) and wait data was
       stored twice. The default H build was 1.86 million cells and the 64 KiB
       layout build 0.9 million.
     - Line data is held once on its way. Queues carry indices, deeper line
       storage is in register-file macros, the crossbar adds no request queue,
       and responses move as 256-bit beats. Each unit has a cell budget.
     - ``make synth`` per-unit cell counts against the budgets
       (``doc/synthesis.rst``)
   * - DR-18
     - high
     - S3's kill decision fed S0 arbitration and the wait buffer's RAM address
       in the same cycle, 59 logic levels and -1,370 ps at 533 MHz.
     - The S3-to-S0 loop takes two cycles and S0 holds in the cycle after a
       kill. MSHR, fill, victim and write-queue matches are computed in S2
       from registered state, and S3 compares only against the previous
       cycle's allocations.
     - ``make synth`` slack, dir_store_replay_order, dir_store_reject_order,
       bank unit dir_same_line_replay and dir_replay_ring_order

The reworked datapath was then run against the same tests, which showed two
more faults in it. Both changed the crossbar's behaviour, so they are kept here.

.. list-table::
   :header-rows: 1
   :widths: 7 8 35 32 18

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-19
     - medium
     - Random single-beat hits from four ports reach 2.43 a cycle (target 2.6).
       Each port takes one response beat a cycle, so when two banks' head
       answers are for one port, one bank stalls, its answers for other ports
       wait behind its head, its response queue fills and S0 stops taking port
       requests.
     - Each port has a second response lane from the crossbar for a single or
       last beat of another bank, into a two-beat answer queue that passes one
       beat a cycle to the reorder buffers in arrival order.
     - perf_hit_rate at h_default, port unit testbench
   * - DR-20
     - high
     - With one MSHR a bank and a full wait buffer, the bank is only ever ready
       for a grant the crossbar holds, and the round-robin pointer moved only
       on a grant taken in its first cycle. The pointer froze and one port never
       got a request into that bank (rnd_coherence hangs at h_b8m8 and
       h_b8p8m8).
     - While a grant is held only that port is offered, and when the bank takes
       it the pointer moves past that port.
     - dir_full_bank_fairness, rnd_coherence at h_b8m8 and h_b8p8m8

Connecting the line operations, the link response checks and the D build to the
reworked bank showed these faults. Each changed what the bank does at its
interfaces, so they are kept here, numbered CR.

.. list-table::
   :header-rows: 1
   :widths: 7 8 35 32 18

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - CR-1
     - high
     - A line operation is allocated while a port request to its line waits in
       the bank's arrival queue. The operation goes ahead of it at S0 and is
       performed before an older store to the line.
     - An operation takes its wait entry only while the arrival queue is
       empty, and port requests are held back while it waits.
     - bank unit dir_op_setway_atomic and rnd_ops, the bank checker's line
       order assertion
   * - CR-2
     - high
     - An operation at the head of a fill entry's wait list needs a victim
       entry for its writeback. Every victim entry waits behind one whose line
       another owner still drains, so the operation re-enters for ever.
     - While a replay waits for a resource, draining victim lists re-enter
       ahead of fill lists, and acknowledged victim entries start draining
       round robin.
     - bank unit rnd_ops (default corner, seeds 33 and 34)
   * - CR-3
     - high
     - A range clean sends WbClean for an M line. Before the WbAck a SnpShared
       is answered RspSFwdM and the home records the device as S. A SnpInv
       that follows is answered RspIFwdM with data again, a forward from a
       device the home holds as S.
     - A victim entry forwards its data to one snoop only. Later snoops are
       answered from the cache state without data.
     - bank unit dir_victim_forward_once, rnd_ecc and rnd_maint at h_small
   * - CR-4
     - medium
     - A grant whose tag names an idle MSHR reaches the bank and is taken as
       the answer of whatever request that MSHR holds next. A WbAck for an idle
       victim entry is taken silently.
     - A grant, Retry or WbAck is taken only when its tag names an entry that
       waits for it, with the same generation. Any other is logged
       ERR_PROTOCOL and changes no state.
     - dir_error_log, bank unit dir_stray_idle, dir_stray_live and
       dir_stray_victim

Review of the S3 redesign
-------------------------

The redesign in which S3 selects from values computed in S2 from registered
state was reviewed by a reviewer who had no part in it. The plan had assumed that
only S3's own decision of the cycle before changes state under S2. The fill
path, link ingress and write responses change it too, and the faults below
follow from that. The architecture carries each fix. Of the fixes, S3's tag
write from its output register with the set bypass, the registered free MSHR
and fill picks, the rule that no fill or victim entry is released while an op
in S1 to S3 names it, and the confirmation of every S2 choice against the live
flags are in the RTL. S3's allocations still take effect in its own cycle, and
an MSHR named by a snoop in S2 or S3 can still free (``doc/known_issues.rst``,
the rest of the S3 redesign). The bank unit tests named below pass at the
small, default and m8 corners on this tree (``dv/unit/bank/run.sh``), and
rnd_ecc passes at ``h_small`` (``dv/run_top.sh h_small``).

.. list-table::
   :header-rows: 1
   :widths: 7 8 35 32 18

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-21
     - high
     - A SnpInv in S2 reads fill entry F as clean E while the fill path merges
       a waiting store into F in the same cycle. In S3 the snoop answers RspI
       without data and the store is lost. In variants F installs and frees
       under an op in S2, which then joins a freed list (the request is lost)
       or answers against a stale entry while the line is valid in the tags
       (two owners), or a victim entry is freed by WbAck or the AXI write
       response under an op that joins it.
     - S3 ANDs each precomputed one-hot owner with the entry's live registered
       flags (valid, open, awaiting its response, dirty) and replays the op
       when they disagree. An entry does not free while an op in S2, S3 or
       S3's output register names it.
     - bank unit dir_snoop_fill_merge, dir_join_fill_install and
       dir_join_victim_ack. The AXI write response variant needs the D build,
       which the bank unit testbench does not build, and has no test yet.
   * - DR-22
     - high
     - A GrantPending SnpInv decides in S2 to hold on MSHR M while the GrantM
       without data reaches M and M frees. The snoop parks in a free MSHR and
       is never released, so its credit is lost and the home hangs. With a
       Retry in place of the grant the snoop is answered a host latency late.
     - The hold is confirmed in S3 against M's live awaiting-response flag. A
       parked snoop is released whenever its MSHR has been answered, and M
       does not free while a snoop in S2 or S3 names it.
     - bank unit dir_grant_in_snoop_s2 and dir_retry_in_snoop_s2, the snoop
       latency check of every bank unit test
   * - DR-23
     - high
     - A tag write decided in S3 reaches the register file a cycle later, so
       the op two behind reads the old row and neither the bypass nor S3's
       one-op correction covers it. A store hits a line that a SnpInv has just
       invalidated, and four back-to-back misses to one set reserve way 0
       twice.
     - Every tag write not yet in the rows an op read, from S3 and from the
       fill path, is bypassed into S2 by set for as many cycles as the read
       timing needs. Free-way picks are corrected the same way.
     - bank unit dir_set_misses_after_reset and dir_snoop_then_store
   * - DR-24
     - high
     - Store A and load B to one line from one port. A in S3 finds no wait
       entry and is returned while B in S2 takes an entry freed that cycle, so
       B joins the fill's list before A and returns the value from before the
       store.
     - A kill or return at S3 takes the younger ops of the same sources in S1
       and S2 back with it, in order.
     - bank unit dir_wait_last_entry
   * - DR-25
     - medium
     - In one streaming cycle the fill entry payload has three writers (S3's
       allocation, an ingress beat and the fill path's pop) and two readers,
       which 1R1W register files cannot serve. Making the fill path yield its
       read starves the drain and stretches a parked snoop past 40 cycles. The
       replay ring's lines are matched in S2 and cannot be in a register file.
     - A field goes into a register file only with one writer that never
       waits and one reader, duplicated where two readers cannot wait. Fields
       written by ingress or the fill path, matched fields and the ring's lines
       stay in flops.
     - ``make synth`` cell breakdown of the bank, and the streaming and snoop
       latency tests (not yet run on the redesign)
   * - DR-26
     - low
     - Two ops read a row with a double-bit tag error. The first invalidates
       the way and logs the error, and the second, computed from the old row,
       invalidates and logs it again, so the count no longer matches the
       injections.
     - The set bypass clears the ECC flags of the ways a pending tag write
       rewrote.
     - bank unit dir_tag_error_twice, rnd_ecc's exact count of injected
       against logged errors

Review of the resource waits, the stage hold and the maintenance turn
---------------------------------------------------------------------

The round-robin re-entry with waits by resource kind and the spare victim entry,
the device memory read stage hold and the maintenance turn of the bank's
operation arbiter were reviewed by a reviewer who had no part in them, from the
requirements, the architecture and the interface specification, with the RTL
where the text did not decide a case. The faults below were shown. RR-01 and
RR-02 are fixed as their rows state. The cases worked through that held are not
listed here.

.. list-table::
   :header-rows: 1
   :widths: 7 8 35 32 18

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - RR-01
     - high
     - D build, eight MSHRs in one bank. Line X of page P sits in a victim
       entry with a load waiting on its list. A flip of P marks the page, and
       eight engine misses to other lines of P take every MSHR and are held
       by the mark. The victim entry drains, and the load is killed for want
       of an MSHR, so the list sits out until one is released. The flip's
       clean-invalidate of X joins that list behind the load. No MSHR is
       released before the flip ends, so the flip never ends. A store behind
       GrantS on a fill entry of P that needs an Upgrade gives the same case
       for a flip to device bias.
     - A flip's operation never waits behind another request of its line.
       It passes the waiters of a settled fill entry or an acknowledged
       victim entry and acts on the line as the cache holds it, and the
       waiters run after it. Where it still waits for a fill or a write
       response it waits at the front of the entry's list and re-enters
       first. The same fix covers a third form, a store behind GrantS that
       misses again and takes its fill entry back for a miss that the mark
       holds, with the flip's operation behind it.
     - dir_flip_drain_victim and dir_flip_drain_upgrade at ``d_small``, one
       for each form, and ``sea_bank_flip_wait_checker`` in every run
   * - RR-02
     - low
     - The maintenance turn counts only flip offers made while a maintenance
       operation waits with room. A flip operation already in the bank's
       input registers, or held at the arbiter when the room returns, is not
       counted, so up to six flip operations can pass between two maintenance
       operations, where ``T_range_flip`` assumes four.
     - The arbiter counts every flip operation the bank takes after a
       maintenance operation, up to four, so one taken while the previous
       maintenance operation is in the input registers, held past the return
       of the room, or taken before the sequencer offers again counts as
       well. A waiting maintenance operation is offered at four.
     - Bank unit op_intake (the arbiter in front of ``sea_bank_ops``, seeds 1
       to 3), which measures six on the old count, and
       ``sea_maint_arb_checker``. dir_maint_flips at d_small and d_default.

Review of the flip pass, the wait list re-entry, the wrap return and the maintenance turn
-----------------------------------------------------------------------------------------

A reviewer who had no part in them read the flip operation's pass of a draining
list (RR-01's fix), the wait list re-entry with its resource waits and spare
victim entry, the port's wrap return mend and the maintenance turn count, from
the requirements, the architecture, the interface specification and the RTL,
and the merge of the bank changes. Nothing was run for the review. The wrap
return held in every case worked through: one-line and two-line WRAP bursts of
every size, WRAP bursts inside and outside the map, back-to-back WRAP reads of
one ID and of several, full read slots and order entries, the write side's
like cases and reset in mid-burst. The flip pass and the re-entry held for
passed waiters re-entering in S1 to S3, both flip directions, two flips at
once, the spare victim entry taken by a flip and a maintenance clean together,
and every MSHR held by a flip's mark, except for the two faults below.

.. list-table::
   :header-rows: 1
   :widths: 7 8 35 32 18

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - RR-03
     - high
     - D build, one bank of eight MSHRs and eight victim entries. A port miss
       is killed for want of an MSHR, so the replay ring waits for one. In the
       cycle after an MSHR's last data beat, S3 kills a flip's
       clean-invalidate of a modified line for want of a victim entry. The
       release clears the ring's wait and drops the victim wait of that cycle,
       while the flag that holds a flip's operation at the ring's head is set.
       The operation's retry then completes, and nothing clears the flag.
       Engine misses to the page take every MSHR and are held by the mark. A
       port miss killed for an MSHR sends the flip's next operation to the
       ring's head, where the stale flag holds it behind the ring's MSHR wait.
       No MSHR is released before the flip ends, so the flip never ends.
     - A release clears the ring's wait and the flip flag, and the kill of
       the same cycle then sets them, so the flag is set only while the ring
       waits for the resource the flip's operation lacked.
     - ``assert_op_wait_in_ring_wait`` in ``sea_bank_reentry_checker`` (the
       flag implies a ring wait), in every run. No directed test builds the
       cycle, and the assertion has not been run against the old RTL.
   * - RR-04
     - medium
     - Smallest D build with read and write latencies of 200 cycles, where
       ``T_flip`` is 2,776 cycles. A device-bias page has 56 modified lines
       cached and 8 uncached, and no miss in flight. During its flip to host
       bias the port reads the 8 uncached lines, whose misses take every MSHR
       and are held by the mark, and reads five flushed lines before their
       write responses, each joining its line's victim entry. After each write
       response the read re-enters, finds no MSHR and sits out, so five victim
       entries stay taken until the flip ends. The other 48 dirty lines leave
       through three entries, and the flip takes at least 3,824 cycles. The
       writeback term of ``T_flip`` assumes every entry frees at its write
       response.
     - Not built. Proposed: close every victim entry a flip's operation takes,
       as the spare entry is closed, so that a request to its line waits for a
       victim entry release instead of joining, or state ``T_flip`` with the
       entries that waiting port requests can keep taken.
     - No test yet. A directed test at the smallest D build with this
       traffic, checked against ``T_flip``, is planned.
