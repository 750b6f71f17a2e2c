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
       the home rules of the specification, Retry for a request that meets an
       unanswered GrantPending snoop to its line (home rule 8), writeback
       discard, link reset with poisoning, and in the D build HostRd, HostWr
       and BiasGrant. A test can slow the snoop channel, so that GrantPending
       is decided when the snoop is generated and the snoop is held back
       before it reaches the device. Its snoop credits are the receiver's
       buffer depth of the design package. It checks
       every device message against the link protocol (one request per line,
       tags and gens, credit use, legal answers).
       A faulty home mode sends stray link messages that match nothing the
       device waits for (grants and Retry for MSHRs it guesses have not sent,
       a Retry after grant beats, a GrantS for RdOwn, a snoop to a line of
       the tests' choosing and host write data with no HostWr), and the link
       checker lets exactly those pass.
   * - second caching agent
     - Issues loads and stores to a small shared pool through the home model, so
       the device is snooped and the home sees competing owners.
   * - device memory model
     - D build. A 512-bit AXI4 slave (``dv/tb/devmem``) with a memory image and
       a poison bit per line. A read answers ``L_r`` cycles after its address
       handshake and a write ``L_w`` cycles after the later of its AW and W
       handshakes (both 40 unless a test says otherwise), plus an optional
       random delay. Responses of different IDs leave in random order, a write
       takes effect as its response is presented and a read samples memory as
       its data is presented. Every ready is random. It injects SLVERR or
       DECERR on chosen lines and poison on read data. It checks the master's
       side: one 64-byte INCR beat, a line-aligned address inside device
       memory, ``wlast``, stable valid and payload until ready, full strobes
       unless a HostWr or a bias table write explains them, and no read or
       write to a line while an earlier write to it has no response.
   * - home device side
     - D build. The home reads a host-bias line with HostRd before every grant
       with data and before the second agent takes a copy, writes dirty data
       back with HostWr under the mask of the changed bytes, recalls a page from
       the second agent on BiasAcquire and sends BiasGrant only after every
       HostRd and HostWr to the page has its answer, sends nothing to the page
       between BiasGrant and BiasGrantAck, and holds a second BiasAcquire and
       the second agent's accesses to the page until then. It checks that a
       host request is answered only while the page is in host bias in the
       table, that HostWrAck follows the device memory write response, that
       the device reads a host-bias line only for a HostRd, and that
       BiasGrantAck follows the table write.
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
     - Single writable copy across the device and the second agent, checked
       every cycle. The device's level of a line comes from the home directory
       and the device's link messages, and in the D build also from its own
       master reads and writes of device-bias lines, which count as writable
       copies until the table write that ends the page's flip to host bias.
       The second agent holds no line of a device-bias page. Also snoop answer
       latency, MSHR reuse, flip time, per-ID response order.
   * - watchdog
     - Fails a test when any AXI transaction, snoop, host request or flip
       outlives its bound, or when nothing completes for 20,000 cycles.
   * - cover properties
     - The cover points below, as named ``cover property`` statements in
       bound modules of ``rtl/check`` (``sea_*_cover``), counted in
       Verilator's coverage data.

RTL assertions sit in bound checker modules and stay on in every test. Every
random test runs on fixed seeds, from a random initial state
(``+verilator+rand+reset+2``), with backpressure on every ready and credit.

Builds and corners
------------------

``dv/run_top.sh`` builds one corner once and runs its tests on that binary.
The seed also sets the random initial state of the design. The D corners open
an eight-page device window and place the bias table in device memory before
their traffic starts. ``make test`` runs each corner's own list, which CI runs,
and ``make regress`` runs that list and the further seeds and entries in the
last column. ``dv/run_top.sh <corner> --list`` prints a corner's list, and
other seeds run on the same binary when named, for example
``dv/run_top.sh h_b8p8m8 $(seq -f rnd_coherence:%g 1 10)``.

CI runs both builds at the smallest, default and largest corners, and
``h_b8p8m8`` for one MSHR a bank with eight banks and eight ports. At the
smallest and default corners every test runs on seed 1, and the acceptance
suites on seeds 1 and 2 as the table shows. A run at the largest corners takes
minutes, so ``make test`` runs there the random suites and the directed tests
whose checks depend on the number of banks, ports or MSHRs, and ``make regress``
runs the rest of their lists. ``h_m8`` and ``h_b8m8`` build a whole top for
two or three tests that ``h_small`` and ``h_b8p8m8`` repeat, so they run in
``make regress`` only. perf_stream_m8 measures the 8-MSHR streaming target at
``h_small``, which has 8 MSHRs, and perf_stream_b8p8m8 at ``h_b8p8m8``.
dir_prefetch_yield needs several ports and a few MSHRs a bank, so it runs at
``h_m8`` in ``make regress``, and the bank unit test dir_pf_reserve checks the
prefetch reserve in ``make test``.

``h_default`` runs in ``make test`` the directed tests whose checks or figures
depend on its four ports, four banks or 96 MSHRs: dir_port_order,
dir_same_line_two_ports, dir_atomic_contention, dir_hot_bank,
dir_reset_midtraffic, dir_reset_first_access, rnd_reset, dir_snoop_burst,
dir_snoop_flood, dir_snoop_dirty_burst, dir_store_reject_order,
dir_grant_pending_retry, dir_parked_snoop_wait_list, dir_axi_bursts,
dir_link_credits, dir_full_bank_fairness, dir_stride_engine and
dir_home_stray. These contend from every port, fill every MSHR of a bank or
of the device, or report a figure that scales with the size. The other
directed tests of the H build run at ``h_small`` in ``make test`` and at
``h_default`` in ``make regress``.

dir_full_bank_fairness does not run at ``h_small`` and ``d_small``, which have
one port. The directed tests written
for mutants of the port and the bank (dir_snoop_poison, dir_tag_syndrome,
dir_atomic_decerr_stall, dir_upgrade_no_mshr, dir_fill_store_stream,
dir_store_stream_reuse, dir_snoop_answer_hold) run at ``h_small`` only.
dir_home_stray, dir_err_overflow and dir_snoop_entry_stale run at ``h_small``
and the D corners, dir_home_stray also at ``h_default``, and
perf_hit_rate_stores at ``h_default``.

Only the builds of the smallest corners carry the coverage counters that
``make coverage`` reads, and every unit testbench build. The other corners
build without them, which is cheaper to compile and to run
(``TOP_COVERAGE=1`` puts them back). The default corners add three port
branches to the coverage of the smallest corners and of the unit
testbenches, the clamps of an AXI size above 32 bytes in ``sea_port_ar``,
``sea_port_aw`` and ``sea_port_order_table``. Without them the port unit
keeps 99.1% of its branches.

.. list-table::
   :header-rows: 1
   :widths: 14 18 38 30

   * - Corner
     - Build
     - ``make test``
     - ``make regress`` adds
   * - ``h_default``
     - default
     - the directed tests that depend on the size (see above), the maintenance
       tests, smoke, rnd_stress, rnd_coherence_pf, perf_hit_rate,
       perf_hit_rate_stores, perf_stream_miss, perf_prefetch, rnd_maint and
       rnd_ecc, rnd_coherence and rnd_flush_atomics on seeds 1 and 2
     - the other directed tests, smoke on seeds 2 and 3, rnd_coherence on
       seeds 3 to 8, rnd_stress, rnd_maint and rnd_coherence_pf on seed 2,
       perf_prefetch on seeds 2 and 3
   * - ``h_small``
     - smallest
     - every directed test, smoke, rnd_stress, rnd_coherence_pf, perf_prefetch
       perf_stream_m8, rnd_maint and rnd_ecc, rnd_coherence and
       rnd_flush_atomics on seeds 1 and 2
     - smoke on seeds 2 and 3, rnd_coherence on seeds 3 to 6, rnd_stress,
       rnd_maint and rnd_coherence_pf on seed 2
   * - ``h_large``
     - largest
     - smoke, rnd_coherence, rnd_stress, dir_snoop_dirty_burst,
       dir_full_bank_fairness, dir_hot_bank and dir_snoop_flood
     - every other directed test, rnd_maint, rnd_flush_atomics, rnd_ecc,
       perf_prefetch, smoke on seeds 2 and 3, rnd_coherence on
       seeds 2 to 4
   * - ``h_b8p8m8``
     - default with 8 banks, 8 ports and 8 MSHRs
     - perf_stream_b8p8m8, rnd_coherence
     - every directed test but dir_stale_grant_pending, smoke on seeds 1 to
       3, rnd_coherence on seeds 2 and 3, rnd_maint, rnd_flush_atomics and
       rnd_ecc. With one MSHR a bank, every new miss of the bank clears
       GrantPending at the home, so no stale GrantPending snoop can be set up.
   * - ``h_m8``
     - default with 8 MSHRs
     - none (``make regress`` only)
     - perf_stream_m8, dir_prefetch_yield, every directed test, smoke on seeds
       1 to 3, rnd_coherence on seeds 1 to 3, rnd_coherence_pf on seeds 1 and
       2, rnd_maint, rnd_flush_atomics and rnd_ecc
   * - ``h_b8m8``
     - default with 8 banks and 8 MSHRs
     - none (``make regress`` only)
     - perf_stream_b8m8, and the rest as at ``h_b8p8m8``
   * - ``d_small``
     - smallest, ``DEVICE_MEM=1``
     - every D test and every directed test, smoke, rnd_stress,
       rnd_coherence_pf, rnd_dmix, rnd_flush_atomics and rnd_ecc,
       rnd_coherence and rnd_bias on seeds 1 and 2, rnd_maint on seeds 1 to
       3. The random suite runs with device memory lines in its pool.
       perf_hit_rate, the perf_stream tests and perf_prefetch carry the H
       build's targets and run at the H corners only.
     - smoke, rnd_stress and rnd_coherence_pf on seed 2, rnd_dmix on seeds 2
       and 3, rnd_bias on seeds 3 to 8
   * - ``d_default``
     - default, ``DEVICE_MEM=1``
     - as ``d_small``, less the directed tests of the H build, which
       ``h_default`` runs at the same size and ``d_small`` in the same build,
       and with rnd_maint on seed 1
     - the directed tests of the H build, smoke, rnd_stress and
       rnd_coherence_pf on seed 2, rnd_dmix on seeds 2 and 3, rnd_bias on
       seed 3
   * - ``d_large``
     - largest, ``DEVICE_MEM=1``
     - smoke, rnd_coherence, rnd_stress, rnd_bias, perf_flip_bound,
       dir_snoop_dirty_burst
     - every other test of ``d_default``'s list, smoke, rnd_stress and
       rnd_coherence_pf on seed 2, rnd_coherence and rnd_bias on seed 2,
       rnd_dmix on seeds 1 to 3, rnd_bias on seed 3
   * - layout (64 KiB, 2 banks)
     - layout
     - one top-level test on the synthesized netlist
     -

Tests
-----

Directed tests start with ``dir_``, random suites with ``rnd_`` and measurement
tests with ``perf_``. A test marked D runs in the D build only. A test marked
"not yet written" is planned and is on the known-issues list.

Unit testbenches
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Testbench
     - Checks
   * - common cells (``dv/unit/common``)
     - FIFO, arbiter and credit counter against models, the SECDED encoder and
       decoder on all single and double error positions of both code widths,
       RAM wrapper read and write timing with the 1R1W old-data rule, and each
       rule of the common checkers firing on its violation.
   * - port (``dv/unit/port``)
     - Two ports and the crossbar against bank models with random ready and
       out-of-order answers, and a reference model per port that applies bursts
       in address handshake order: dir_bursts, dir_narrow, dir_merge,
       dir_id_order, dir_atomics, dir_hints, dir_errors, dir_read_pass,
       dir_long_burst, dir_device_cap, dir_closed, dir_reset, perf_store_rate,
       dir_wrap_write and dir_wrap_read (a wrap burst that comes back to its
       first line, against a whole-line write or read of that line from the
       other port) and rnd_mix on five seeds. Every R beat and B is checked for data, code,
       order and RLAST.
   * - bank (``dv/unit/bank``)
     - At the smallest corner, at one bank of the default build and at one
       bank of the build with two MSHRs a bank: sweep,
       dir_basic, dir_atomics, dir_same_line_misses, dir_secondary_miss,
       dir_store_after_grant_s, dir_eviction, dir_snoop_victim,
       dir_snoop_before_grant, dir_snoop_stale_grant, dir_retry, dir_ecc_data,
       dir_ecc_tag, dir_same_line_replay, dir_miss_after_snoop,
       dir_upgrade_victim, dir_grant_s_store_snoop, dir_victim_waiters,
       dir_victim_race, dir_upgrade_race, dir_parked_snoop_order and rnd_bank
       on fixed seeds, against a line-level model with a home stub. Line
       operations: dir_op_line (each operation on M, E, S and I lines),
       dir_op_owner (an operation behind an MSHR and fill, and behind a victim
       entry), dir_op_setway (every way of a set, valid and invalid),
       dir_op_clean_snoop (snoops of a cleaned line before its WbAck),
       dir_op_setway_atomic (set/way clean-invalidates racing atomics),
       dir_op_poison (a clean of a line with a double-bit error), rnd_op_flood
       (a snoop flood during 64 operations, with the snoop bound and the
       operations' time checked) and rnd_ops (random traffic with operations
       mixed in, ending with a clean-invalidate of every line and memory
       compared with the model). ``sea_bank_op_arb`` runs alone with three
       sequencers and a bank model on three seeds (op_arb).
       The cases of the design review's "Review of the S3 redesign"
       place a snoop or a stream of requests around the cycle a grant, Retry
       or WbAck reaches the bank and sweep that placement over a range of
       cycles, because the testbench cannot see the pipeline:
       dir_snoop_fill_merge (a snoop while the fill path merges waiting
       stores), dir_join_fill_install and dir_join_victim_ack (requests
       joining a fill entry that installs or a victim entry that its WbAck
       frees), dir_grant_in_snoop_s2 (a GrantPending snoop meeting its GrantM
       or Retry), dir_retry_in_snoop_s2 (the same snoop arriving before a
       Retry, with the re-issued request answered 60 cycles later),
       dir_set_misses_after_reset (four misses to one empty set in
       consecutive cycles), dir_snoop_then_store, dir_wait_last_entry (a store
       and a load of one port with one wait entry left) and
       dir_tag_error_twice (ops reading a row with an injected tag error in
       consecutive cycles, which must log it once), dir_tag_errors_two_ways
       (single-bit tag errors in two ways of a set, a load repairing the lower
       and a snoop or store of the upper M line 0 to 8 cycles behind) and
       dir_tag_repair_install (a tag repair decided in the cycle before a fill
       install into the same way). dir_grant_s_count checks one hit or miss
       event per request when a store is replayed behind GrantS,
       dir_pf_grant_e that a prefetch or probe granted E is installed S, and
       dir_interleaved_pair_reuse the MSHR reuse bound with the wait buffer
       full of waiters of busy MSHRs. A snoop's answer places it
       among the line's requests by the value it carries, and every request
       placed after a SnpInv, or write after a SnpShared, must have sent a new
       link request.
       sequencers and a bank model on three seeds (op_arb). Link responses
       that match no waiting request: dir_stray_idle, dir_stray_live and
       dir_stray_victim (tags of idle entries, other generations and repeated
       grants), dir_stray_unsent (a faulty home mode answers requests and a
       writeback that the bank offers while the link holds them back),
       dir_stray_retry_beat (a Retry after a grant beat) and
       dir_stray_grant_state (GrantM for RdShared, GrantS for RdOwn, GrantE
       and GrantS for Upgrade). Each must give one ERR_PROTOCOL report per
       message, leave the request unanswered and sent once, and let the
       home's own grant complete it in the state that grant names.
       dir_store_miss_reuse queues 400 full-line store misses against a
       home of fixed 60-cycle latency and checks every MSHR reuse against
       the bound.
       dir_store_pair_reuse queues two half-line stores to each of 640
       fresh lines against a home of fixed 160-cycle latency, so every fill
       performs a waiting store after the one that missed, and checks every
       MSHR reuse against the bound.
       dir_fill_livelock runs at the two-MSHR corner only, because its case
       fills the wait buffer of a bank with few MSHRs. Below, these are named
       "bank unit" followed by the test.
   * - stride unit (``dv/unit/pf_stride``)
     - At 1 bank with 4 engines, 4 with 16 and 8 with 32, besides the
       designer's tests: indep_random, indep_crowded (more streams than
       engines), indep_backpressure (60% ready), indep_distance and
       indep_enable against a transaction-level model written from the
       specifications alone. Random streams of misses, uses, merges, unused
       evictions, jumps of the same stride and one-off misses are sent one
       event at a time, and each stream's prefetched lines are compared in
       order with the model's, with the walker uses, counter increments and
       PF_DISTANCE.LATENCY. The miss latency is held long, so the distance is
       the state's cap, and indep_distance checks distances 1 to 6 from fixed
       access intervals. The random runs must reach an affinity rebase and,
       when crowded, PEM in TC and in HC4 or HC6.
   * - walker unit (``dv/unit/pf_walker``)
     - At 1, 4 and 8 ports, banks and walkers, besides the designer's tests:
       indep_walk, indep_uses and indep_backpressure (50% ready) against an
       independent breadth-first model. Sixty hinted lists, binary and
       ternary trees a run, with one to four offsets, depth 1 to 15, null,
       out-of-map and payload words, and probes the bank stand-in answers
       DROPPED, each walked alone with probes answered out of order. The probe
       and prefetch multisets, the bank of each request and the dropped
       pointer count must equal the model's, and in indep_uses each use of a
       list node moves the depth limit on. The structures never fill a
       frontier, and an unused walker starts at level 0.
   * - host agent (``dv/unit/host_agent``)
     - At 1, 4 and 8 banks, in the H and D builds: link_reset, routing_by_tag,
       routing_by_address, credit_starvation, data_credit_starvation,
       writeback_order, writeback_pairing, snoop_data_priority,
       snoop_credit_timing, eight_snoop_credits, device_memory_routing,
       protocol_errors, error_overrun (H build), reset_in_traffic,
       request_rate and random_mix. In error_overrun a stray response and a
       stray write data beat arrive together for six cycles, and every error
       must be either reported or counted on the error port's lost signal.
   * - device memory unit (``dv/unit/devmem``)
     - ``sea_devmem`` and ``sea_bias`` at 1, 4 and 8 banks against bank, host
       and AXI slave stand-ins: host_read_write, raw_waw_reorder,
       host_write_behind_victim, victim_cancel, flip_to_host,
       host_flip_parking, flip_to_device, flip_same_bias, flip_refused,
       table_miss, table_error, failed_pages_full, master_errors,
       outside_window, random, reset_mid_traffic, flip_time, flip_contexts,
       host_write_poison and host_flip_order. In host_flip_order sixteen host
       reads of device-bias pages, sent 200 cycles apart with at most eight
       outstanding while the bank stand-ins take a line operation in one cycle
       of five, must be flipped in the order they were sent and read the
       preloaded lines.
   * - host models (``dv/tb/host/selftest``)
     - The home model, the second agent and the link checkers against a
       behavioural device in fixed, race, random, stress and reset modes, and
       each deliberate fault of the home model caught by its checker. In the
       dmem mode the behavioural device also plays a D-build device over the
       device memory model: it answers HostRd and HostWr, flips pages both
       ways (BiasAcquire, table write, BiasGrantAck) and accesses device-bias
       lines, and the final device memory equals the expected image. Faults
       caught: HostWrAck before the write response, a host request served in
       device bias, BiasGrantAck without the table write, and a read issued
       behind an unanswered write.
   * - device memory model (``dv/tb/devmem/selftest``)
     - The memory model against a behavioural master in fixed (latency exactly
       40), random (reordering, delays, poison), error-injection and reset
       modes, with every read checked and the final image compared. Faults
       caught: a read or write behind an unanswered write, a wrong size, an
       unaligned address, a missing ``wlast``, a payload change before ready,
       unexplained partial strobes, same-ID reordering in the model and a read
       latency of 39.

Top-level tests
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks
   * - smoke
     - ID, CONFIG0, CONFIG1 and STATUS, PSLVERR on an unmapped offset and on a
       write to ID, and on every port full-line, narrow and partial accesses,
       each atomic operation, a failing compare-swap, DECERR outside the
       window, and SLVERR for a misaligned atomic, a reserved opcode, a FIXED
       burst and an unaligned WRAP burst. Every output is quiet from the first
       clock edge of reset to the first cycle after it.
   * - dir_reset_first_access
     - Three resets alone. An access presented on every port in the first
       cycle after each reset (a load, a partial store or a fetch-add) is
       accepted within two cycles of LinkResetAck and not before it. During the
       sweep STATUS reads neither SWEEP_DONE nor LINK_UP and SWEEP advances.
       After link up SWEEP reads the number of sets. Outputs are quiet in
       reset.
   * - dir_reset_midtraffic
     - Three resets in random traffic from all ports and the second agent,
       each with misses outstanding. An access presented on every port before
       link up is accepted within two cycles of LinkResetAck. Outputs are quiet
       in reset, the home poisons the lines it recorded as device-owned, and
       SLVERR is accepted only on lines poisoned during the access. Every load
       after the resets matches the scoreboard.
   * - dir_reset_link_reset
     - Six lines are stored, and the device is reset. The home holds
       LinkResetAck back for 1,500 cycles, and while it waits STATUS reads
       SWEEP_DONE without LINK_UP and no port is ready. A second reset then
       comes before the ack. The second sweep ends in a third LinkReset, the
       link stays down until its ack, and no ack reaches the device between
       the two resets. The six lines were poisoned at the home and load with
       SLVERR, and six fresh lines are stored and read back through the
       model.
   * - dir_apb_regs
     - ID, CONFIG0, CONFIG1, STATUS and SWEEP refuse writes with PSLVERR and
       keep their values. HOST_LIMIT_LO takes only the bytes whose PSTRB bit is
       set, and HOST_BASE_HI keeps its reserved bits zero. In the H build the
       device window, bias table and flip registers read 0 and ignore writes
       without error. Unmapped and misaligned offsets answer PSLVERR with
       data 0 for reads and writes. In the D build the device window, bias
       table and flip page registers read 0 after reset and keep exactly
       their writable bits and the bytes whose PSTRB bit is set, FLIP_CMD
       reads 0 and does nothing without GO, and GO with an empty device
       window sets FLIP_STATUS.ERROR without BUSY, cleared by W1C. The reset
       values of the other registers are not yet checked.
   * - dir_axi_bursts
     - INCR and WRAP bursts with every size from 1 to 32 bytes, narrow,
       unaligned, line-crossing and full 4 KiB bursts, each in a page of its
       own, written with random strobes and read back with the same shape.
       Every written byte reads back, every beat is OKAY and RLAST ends the
       burst. Before that, one port rewrites two lines whole, every byte of a
       line with one version, while another reads them 40 times with narrow,
       wrapping and line-crossing bursts, and no read sees a line torn (not
       driven at one port). Two rounds post, with one ID, a read and a write
       that miss and then reads and writes that hit, and reads with other IDs.
       R and B of one ID come in request order, and the B of the missing write
       comes after its line's grant. How many reads of other IDs pass the miss
       is reported.
   * - dir_axi_errors
     - On every port: DECERR outside the window for reads, writes and atomics,
       and SLVERR for FIXED, 4 KiB crossing, unaligned and three- and 32-beat
       WRAP bursts, misaligned, 16- and 128-bit, two-beat, WRAP and
       short-strobe atomics, reserved opcodes 5 to 7 and a 16-byte hint. A
       malformed request outside the window gets SLVERR. Every beat carries the
       code and zero data, and the lines read back unchanged.
   * - dir_write_merge
     - Four rounds. Seven writes of one port to a missing line (a whole line, a
       partial beat, three single bytes and two bursts, over three IDs) are
       posted together. Each gets OKAY in per-ID order, the line reads back as
       the writes laid over the initial image in order, one RdOwn is sent, and
       after eviction exactly one DirtyEvict leaves the same image in home
       memory. Then a write, a read of the whole line and a second write, and
       a write, a fetch-add and a second write, each accepted after the one
       before: the read and the fetch-add see the first write and not the
       second, and the line ends with the second.
   * - dir_atomics
     - Fetch-add, swap, and compare-swap that succeeds and fails, at 32 and 64
       bits, on lines absent, S, E and M, at lane offsets across the line. The
       old value, the zero lanes of the R beat and the memory word read
       afterwards match values computed in the test from the initial image.
       R and B in either order are accepted but not forced.
   * - dir_hints
     - OKAY with the walkers off and nothing read or counted, SLVERR for a
       two-beat, 16-byte and WRAP hint, OKAY and one CNT_PF_DROPPED count for
       each of six out-of-range descriptors, one read of a good hint's node
       base, and OKAY for every hint of a burst of 24 that overflows the queue.
   * - dir_port_order
     - A read accepted after a write to the same line of its port, while the
       write data is still arriving, returns the written data.
   * - dir_same_line_two_ports
     - Loads to one line presented in one cycle on every port send one link
       request. A load and a partial store send at most two.
   * - dir_store_replay_order
     - Two same-ID stores to one line with a load between them. The older store
       meets a single-bit tag error and replays. The load returns the older
       store and the line ends with the younger one. ERR_TAG_CE is logged.
   * - dir_store_reject_order
     - As dir_store_replay_order, with every MSHR of the bank held by slow
       misses, so the older store finds no MSHR in S3. The line is absent or
       held S.
   * - dir_snoop_before_grant
     - Loads, stores and atomics to fresh lines while the home times a snoop
       to overtake each grant. At least eight GrantPending snoops arrive before
       their grant. Each is answered within the bound of the grant's arrival.
   * - dir_stale_grant_pending
     - A line is granted, used and evicted silently, then missed again while
       the home snoops it with GrantPending naming the old grant. Every snoop
       that names a grant already received is answered within 40 cycles of
       its arrival.
   * - dir_snoop_victim
     - A dirty line is evicted while request credits are withheld, so its
       DirtyEvict waits, or, in alternate rounds and in banks with fewer MSHRs
       than ways, its DirtyEvict leaves and the home holds back the WbAck. A
       SnpInv or SnpShared of the second agent meets the victim entry and is
       answered RspIFwdM. The home discards the late writeback data.
   * - dir_snoop_entry_stale
     - Three sweeps of 24 rounds. In the first two a modified line is
       evicted, the home holds its WbAck for 300 cycles after the DirtyEvict,
       and the second agent's store snoops the line 1 to 24 cycles before the
       WbAck leaves, so the snoop meets the victim entry as the WbAck frees
       it. In the second sweep every port also sends partial-store hits
       (read-modify-writes) to other lines of the bank meanwhile. At least one
       snoop must forward the victim's data. In the third a load miss is
       granted after the fixed 160-cycle latency and the home snoops the line
       from 12 cycles before the grant leaves to 11 cycles after it, so the
       snoop meets the MSHR as it is granted and the fill entry as it
       installs, and the answer is RspI or RspS. Every snoop meets its bound
       and the lines read back as the model says. Runs at ``h_small``,
       ``h_default`` and the D corners.
   * - dir_snoop_burst
     - Snoops to 40 dirty lines at once, then stores to 40 shared lines, each
       Upgrade raced by a snoop. Every snoop meets its bound.
   * - dir_snoop_flood
     - The second agent takes 192 clean lines of one bank at once, so SnpInv
       arrive as fast as the snoop credits turn over, while every port hits
       modified lines of the same bank. The flood must reach as many snoops per
       40 cycles as there are snoop credits, and the ports get at least one access in four cycles of it.
       The snoop and port rates are reported.
   * - dir_snoop_dirty_burst
     - Twice as many SnpInv and SnpShared as there are snoop credits, to
       modified lines of bank 0 at once, while every port loads and stores
       lines of the other banks (bank 0 at one bank) with dirty evictions.
       Six rounds. Every snoop forwards data, every snoop credit is in use at
       some instant of each round, and every answer with its data meets the
       bound. The largest latency and the credits in use are reported.
   * - dir_parked_snoop_wait_list
     - A miss (a store or a load) whose request is raced by a SnpInv with
       GrantPending, held back until loads, partial stores and fetch-adds from
       every port wait on the line. GrantS in some rounds, so stores behind it
       are not satisfied. The snoop is answered within the bound of the
       grant, and at least half of the snoops arrive before their grant.
   * - dir_grant_pending_retry
     - A line granted E is snooped with GrantPending while the snoop channel
       is slowed. The line is evicted silently by fills of its set, and the
       bank misses elsewhere until the next allocation of the named MSHR
       carries the named gen, then misses the line again. The request gets
       Retry (home rule 8) and is sent again with its tag. A snoop that names
       the re-miss's tag is answered only after the Retry, within the bound of
       it. At least one of four rounds must re-miss with the named tag.
   * - dir_read_pass
     - A write burst whose data is held, then a read of the same line and reads
       of other lines, one with the read's ID and five with other IDs. The
       other-ID reads finish before the write data is given, the same-ID read
       finishes after the earlier read, and the overlapping read returns the
       written data.
   * - dir_upgrade_invalidated
     - Six rounds. A line is held S, and a store or a fetch-add to it sends an
       Upgrade while the second agent's SnpInv to the line waits on the snoop
       channel. The home answers the Upgrade after the RspI, with GrantM and
       data. The access gets OKAY, a fetch-add returns the granted word, and
       the line reads back as the granted data with the access performed on
       it.
   * - dir_upgrade_shared
     - Four rounds. A line loaded under GrantS takes a store or a swap, which
       sends exactly one Upgrade and no read, and the home then records M.
       Loads and a partial store after it hit with no request, and the second
       agent's load gets the device's data. Every load matches the model.
   * - dir_retry
     - Four rounds of RdShared (a load), RdOwn (a partial store) and Upgrade (a
       store or a fetch-add to a line held S), each refused with Retry once or
       three times. The same request goes again with the same tag after each
       Retry, the last one is granted, the access completes, and CNT_RETRY
       counts every Retry.
   * - dir_atomic_contention
     - Fetch-adds from every port to one line at 32 and 64 bits while the
       second agent keeps taking the line. Every add completes, the old values
       are distinct and the final sums are exact.
   * - dir_rmw_evict
     - An atomic or a partial store to the dirty next victim of a full set and
       a miss to the same set, presented together. The result of the
       read-modify-write survives.
   * - dir_scrub_evict
     - A single-bit error in the dirty next victim of a full set. A load finds
       it, and a partial store to the bad word and a miss to the set follow.
       The store survives the scrub, nothing uncorrectable is logged and the
       evicted line reaches the home intact.
   * - dir_ecc_inject
     - Single-bit data errors corrected, logged with their word and scrubbed,
       so a second read counts nothing. Double-bit errors on clean lines
       logged ERR_DATA_UE with the interrupt and refetched. Single-bit tag
       errors logged ERR_TAG_CE.
   * - dir_tag_dbe_dirty
     - A double-bit error in the first tag copy of a dirty line is repaired
       from the second copy and the dirty data is kept (ERR_TAG_CE). Both
       copies uncorrectable drops the clean line with ERR_TAG_UE and the
       interrupt.
   * - dir_poison_reload
     - A double-bit error on a dirty line. The read gets SLVERR, the line is
       written back poisoned, and a later load, store and load all get SLVERR.
   * - dir_dirty_victim_dbe
     - A double-bit error on a dirty line that a miss then evicts. Both
       DirtyEvict beats carry poison, ERR_DATA_UE names the victim line, and a
       reload gets SLVERR.
   * - dir_clean_victim_dbe
     - A double-bit error is injected into the fill of a line granted E, and
       misses to its set then evict the line. The clean eviction sends nothing,
       logs nothing and counts nothing, and a reload reads the line from the
       home once and returns the model's value.
   * - dir_snoop_poison
     - A double-bit error injected into a dirty line, then the second agent's
       store. The SnpInv is answered RspIFwdM, both snoop data beats carry
       poison, and ERR_DATA_UE names the line.
   * - dir_tag_syndrome
     - Single-bit errors injected into the first tag copy at tag, state,
       Hamming and parity bits. ERR_SYNDROME equals the syndrome of the
       testbench's own SECDED code of the tag entry for the flipped bit.
   * - dir_atomic_decerr_stall
     - Four to eight atomics outside both windows back to back on each port
       while RREADY is held low for 200 cycles (BREADY too in one round).
       Each gets exactly one R beat and one B, both DECERR.
   * - dir_upgrade_no_mshr
     - Stores to a shared line while every MSHR of its bank waits on a home
       of 1,500 cycles. The line gets one Upgrade, the two stores complete in
       order and a load returns the second.
   * - dir_fill_store_stream
     - Stores with no gaps to 640 fresh lines of distinct sets, two to each
       line, against a fixed 160-cycle home, so every fill merges a waiting
       store. Whenever a bank whose every MSHR is busy frees one, its next
       request leaves within the MSHR reuse bound. The largest gap is
       reported.
   * - dir_store_stream_reuse
     - As dir_fill_store_stream with one store to each line, so no store waits
       on a fill.
   * - dir_snoop_answer_hold
     - The home keeps every snoop answer credit for 600 cycles, beyond its
       credit return limit, while the second agent stores to 32 lines the
       device holds modified and the ports hit 8 other lines of the bank.
       Every snoop forwards its data, and after the credits return every
       answer comes within 40 cycles of its snoop's arrival or of the return,
       whichever is later.
   * - dir_error_log
     - One run through every error kind the H build produces. A tag CE fills
       the record (type, line address, bank, set) with VALID and without UE. A
       data CE and then a data UE on a clean line only set OVERFLOW and leave
       the record, writing 0 to ERR_STATUS clears nothing, and the UE raises
       IRQ_STATUS.UE and ``irq``, which follows IRQ_ENABLE and clears by W1C.
       W1C of VALID clears the whole record. Then tag UE (both copies), data UE
       on a dirty line (SLVERR) and the poison it leaves (SLVERR on reload,
       ERR_POISON) each fill a cleared record with UE set. A load outside the
       map logs nothing, and any write clears ERR_CE_COUNT and ERR_UE_COUNT.
       Last, a WbAck for an idle victim entry and a GrantS for an idle MSHR must
       each be logged ERR_PROTOCOL, and every h2d credit must come back.
       ERR_DECODE needs the device memory master (D build). Saturation of the
       counts and an event in the cycle of a clear are not driven.
   * - dir_err_burst
     - A stray response and a stray grant beat to bank 0 in the same cycle are
       both logged, with OVERFLOW and UE and without LOST. Then the home sends
       a stray WbAck and a stray grant beat to bank 0 in each of 8 cycles. The
       bank's error queue holds four events and passes one a cycle, so of the
       16 events at least 8 and at most 12 are counted, LOST is set, and so
       are VALID, OVERFLOW and UE. W1C of LOST clears only LOST. After a
       second burst, W1C of VALID leaves LOST set, and W1C of LOST clears it.
   * - dir_err_overflow
     - One stray grant beat a cycle to an idle MSHR of bank 0 for 32 cycles.
       The bank's error queue passes one event a cycle, so ERR_UE_COUNT rises
       by exactly 32 and LOST stays clear. The record keeps the first event
       (ERR_PROTOCOL, bank 0, zero line) with VALID, OVERFLOW and UE. Writing
       1 to OVERFLOW and a later store and load without errors leave OVERFLOW
       set, and W1C of VALID clears it. A second burst of six sets it again.
   * - dir_home_stray
     - The faulty home mode of the home model sends each kind of stray link
       message. With the request credits held back, misses wait in allocated
       MSHRs, and the home guesses two of them (MSHRs whose last request is
       answered, with the next gen) and sends one a GrantE and the other a
       Retry. A Retry follows the grant beats of a RdShared, and a GrantS with
       data comes ahead of the GrantM of a RdOwn. In the D build the home also
       snoops a device-bias line held M and one held E, which must be answered
       RspI and stay present (the next loads hit), and sends two host write
       data beats of a tag with no HostWr. Each message is one ERR_PROTOCOL
       event (ERR_STATUS, ERR_TYPE, the bank in ERR_LOC, a zero line for a
       response, ERR_UE_COUNT), every miss sends its request once and
       completes with the home's own grant, and loads, stores and second-agent
       accesses on the same lines then match the model. Runs at ``h_small``,
       ``h_default`` and the D corners.
   * - dir_wrap_line_once
     - WRAP bursts (AWSIZE 5, AWLEN 3, starting 32 bytes into an even line L)
       raced with a whole-line access of L from port 1, over delays of 0 to 11
       cycles, L cached or not: WRAP write against a write, WRAP write against
       a read, WRAP read against a write. L holds one write whole, each read
       sees one snapshot, and CNT_HIT plus CNT_MISS rises by the number of
       line requests. With one port only the count is checked.
   * - dir_store_stream_one_bank
     - As dir_fill_store_stream, from every port to 640 fresh lines of bank 0,
       160 a port, up to 32 outstanding a port. Every MSHR reuse in a full
       bank must keep the MSHR reuse bound, measured at the link.
   * - dir_upgrade_count
     - A load miss, then a store or fetch-add to the line 1 to 3 cycles later,
       answered GrantS and then GrantM. CNT_HIT plus CNT_MISS rises by 2 and
       CNT_DEMAND_MISS by the number of link requests.
   * - dir_prefetch_e_store
     - A stride stream whose prefetches the home grants E, then a store to
       each prefetched line never demanded. Each store must send an Upgrade
       (or RdOwn) answered GrantM before it completes.
   * - dir_inject_rewrite, dir_inject_rewrite_bank
     - ERR_INJECT written again 0 to 27 cycles after a full-line store that
       applies the first injection, to the same bank or (``_bank``) to
       another. The first injection is applied and the second stays armed
       until the next write of its bank, or the second replaces the first
       before the store reaches the array, and the corrected-error counts
       match.
   * - dir_tag_ce_pair
     - Single-bit tag errors in two ways of one set, one of them M, a lookup
       of one line, then 0 to 7 cycles later a SnpInv, a store or two
       evicting misses. Snoops forward the dirty data, no line held is
       requested again, no writeback names a wrong line, no clean data is
       poisoned, and each error is corrected and logged once.
   * - dir_tag_ce_fill
     - A tag injection (single, or double in the first copy) into a full set
       while a store miss to a fifth line fills, with a lookup of the set
       swept from 12 cycles before to 8 after the grant. The stored line is
       read back with one link request, no writeback and no poison.
   * - dir_link_credits
     - d2h DATA credits withheld while dirty evictions wait (six a bank in up
       to four banks), then d2h SNPRSP credits withheld while the second agent
       snoops 28 modified lines. Both withholdings break the home's four-cycle
       rule on purpose, with no snoop bound or other test depending on them,
       and the latency bound is lifted while answers wait. The device sends
       at most its credits (data beats and answers are reported), every snoop
       credit ends up held at the device, and everything completes once the
       credits return. Then request credits withheld while 40 misses wait:
       the device sends exactly its request credits (MSHRs free as grants
       return) and no more, and every miss completes once credits return.
       Every response, snoop and data credit of the host-to-device channels
       is back at the home after link up and whenever the link is idle, and
       the fewest h2d credits left are reported. One pulse a cycle and credit
       use are checked on every test by the link monitors.
   * - dir_hot_bank
     - One port hits one bank every cycle while misses to that bank and another
       fill and the second agent snoops dirty lines. The misses complete, at
       least 64 hits complete meanwhile, and every snoop meets its bound.
   * - dir_full_bank_fairness
     - Every port but one floods bank 0 with misses, so the bank takes a
       request only as a wait entry frees. One load from the remaining port is
       done before more than twice the bank's wait entries plus the ports of
       flood loads complete. Each port takes the load in turn. Not run at
       h_small, which has one port.
   * - dir_maint_range
     - In a host window of 16 pages: clean, invalidate and clean-invalidate of
       one line, of a range across the banks from an odd line with modified,
       clean and absent lines, and of the whole window. BUSY right after GO,
       DONE, IRQ_STATUS.MAINT and ``irq``, all cleared by W1C. A clean sends
       one WbClean per modified line and leaves the line valid and E (a load
       and a store send nothing), a clean-invalidate sends one DirtyEvict per
       modified line and the line misses afterwards (a granted request on the
       link and CNT_MISS), and an
       invalidate sends no writeback and the line reads the memory value
       again. Home memory equals the model. Registers rewritten while a
       command runs do not change it. Operation 0, 0 lines, more than 2^24
       lines, a command while one runs and a range outside the windows are
       refused with ERROR, and the refused range sends nothing.
   * - dir_maint_setway
     - Set, way and bank beyond the build are refused. Every way of an empty
       set completes without a link message. In a full set of modified lines,
       each way's clean writes back exactly one line, every line once in all
       with WbClean, and clean-invalidate of every way sends one DirtyEvict
       per line and drops every line. An
       invalidate of every way loses a store. Fetch-adds from every port to
       one line while its set's ways are cleaned and clean-invalidated at
       random lose no increment (DR-08).
   * - dir_maint_devmem (D)
     - Dirty lines of a device-bias page and of a host-bias page, four for
       each operation. A range clean writes each line once to device memory,
       whole and unpoisoned, sends nothing to the home, raises CNT_WRITEBACK
       by the lines written, and leaves the line present and writable (a load
       and a store fetch nothing). A clean-invalidate writes the same way, and
       each line is fetched once on reload. An invalidate writes nothing, and
       the reload fetches the line and returns the device memory value from
       before the command. Device memory equals the stored data and the
       model. Then, in each bias, a double-bit error injected into a dirty
       line: its clean-invalidate writes it poisoned, ERR_DATA_UE names the
       line, ERR_UE_COUNT rises by one and a reload gets SLVERR.
   * - dir_prefetch_store_snoop
     - A walker probe's RdShared, a store that joins its MSHR, GrantS, and the
       second agent taking the line around the grant, in six rounds. The store
       completes OKAY, each snoop meets the bound (the snoop is not held
       through the Upgrade), CNT_PF_LATE counts the merged stores and the lines
       read back as the model says.
   * - dir_prefetch_yield
     - At ``h_m8`` with ``PF_CTRL.RESERVE`` 1: bursts of demand misses from
       every port but one while a stride stream and hinted lists ask for
       prefetches. At each prefetch read, the bank's other reads on the link
       leave more than the reserve free, and every demand miss completes.
   * - dir_host_bias_grant (D)
     - A snoop right behind a grant of a host-bias line. The grant carries data.
       Runs in the D corners.
   * - dir_flip_device_recall (D)
     - Flip to device bias with delayed recall HostWr and an outstanding
       host-bias miss whose grant needs HostRd. There is no hang and no stale
       data, and BiasGrantAck follows. Runs in the D corners.
   * - dir_flip_host_misses (D)
     - Flip to host bias while the page has misses outstanding. Runs in the D corners.
   * - dir_flip_parking (D)
     - A software flip to device bias waits while host accesses to other
       device-bias pages trigger flips and proceed. Runs in the D corners.
   * - dir_victim_hostwr (D)
     - A SnpInv takes the data of a victim. The unsent victim write is cancelled
       and a sent one holds HostWr until its response, with the memory model
       reordering writes. Runs in the D corners.
   * - dir_devmem_errors (D)
     - Master read and write error responses, poisoned read data, bias table
       read error. Runs in the D corners.
   * - dir_bias_error_page (D)
     - A device-bias page whose table read fails: the second agent's store
       served by HostRd, then an engine load of that line, and two failed reads
       on one miss (the bank's and the HostRd's). The device reads no line of
       the page directly without a HostRd for it while the failure holds, the
       later misses of the page go through the home, and every load matches
       the model. Runs in the D corners.
   * - dir_flip_table_error (D)
     - A flip to device bias whose table update read fails after BiasGrant.
       FLIP_STATUS shows DONE and ERROR, ERR_BIAS_TABLE is logged,
       BiasGrantAck closes the home's acquisition, the table keeps host bias
       and the page's misses go through the home, until a second flip writes
       the table. Runs in the D corners.
   * - dir_host_data_stray (D)
     - Two host write data beats with no HostWr are logged as ERR_PROTOCOL,
       one event each, and the second agent's later HostWr with the same tag
       writes its own data. Runs in the D corners.
   * - dir_flip_held_upgrade (D)
     - A flip to host bias of a failed page while an engine store upgrades a
       shared copy of the page under the flip's mark. The flush passes the held
       Upgrade, the flip ends, and the store is granted M without data after
       it. Runs in the D corners.
   * - dir_reset_devmem (D)
     - Three resets, each with device memory reads and writes outstanding and
       a flip running, then an access on every port for the first cycle of link
       up, accepted within two cycles of LinkResetAck. Device memory lines
       restart from device memory in the model. Runs in the D corners.
   * - dir_reset_devmem_host (D)
     - As dir_reset_devmem, with the second agent's loads of a host-bias page
       waiting on HostRd and engine loads and stores of both device-bias pages
       at each reset. The first access on every port after each reset goes to
       host memory, a host-bias line or a device-bias line (a load, a partial
       store or a fetch-add) and is accepted within two cycles of
       LinkResetAck. The host loads finish after link up, and device memory
       and every load match the model.
   * - dir_flip_same_page (D)
     - 24 rounds on one device-bias page with four dirty lines. The second
       agent's load or store of the page, which starts a host-triggered flip,
       and a software flip of the page to host bias come a swept number of
       cycles apart, from the host access 12 cycles first to the software
       flip 11 cycles first. Every software flip ends DONE without ERROR,
       the host access finishes, and the table holds host bias. A flip to
       device bias returns the page before each round. Later engine and host
       traffic on the page and device memory match the model.
   * - dir_flip_same_bias (D)
     - As dir_flip_same_page for 12 rounds, with the software flip to device
       bias, which the page already has and which therefore completes at
       once, from the host load 6 cycles first to the flip 5 cycles first.
       The page may end in either bias, but the host load must be answered
       only once the table holds host bias, and no line may be writable on
       one side while valid on the other.
   * - dir_walker_devmem_probe (D)
     - A hint whose root node lies in a device-bias page and names one child
       in the same page. The root probe and the child prefetch each read
       device memory once and send nothing on the link, CNT_PF_ISSUED rises by
       2, and loads of both lines then hit and return device memory's values.
   * - dir_snoop_device_victim (D)
     - A modified device-bias line is clean-invalidated with 800-cycle device
       memory writes. While its write waits for the response, the faulty home
       sends a SnpInv (first round) or a SnpShared (second round) to it. The
       answer is RspI, one ERR_PROTOCOL event is logged for the line's bank,
       the command ends, and the reload and device memory hold the stored
       data.
   * - dir_snoop_device_fill (D)
     - Snoops of the faulty home mode to device-bias lines whose fill from
       device memory (120-cycle reads) is in flight: two while the read is
       out, then one a cycle from 14 cycles before to 14 cycles after the
       read data is due, SnpInv and SnpShared in turn. Each is answered RspI
       without data and logs at most one ERR_PROTOCOL event, which names the
       line. A snoop that arrives 8 or more cycles after the read data, when
       the line is in a fill entry or the cache, must log exactly one. The
       load completes with device memory's data, and a later load and store
       of the line send nothing on the link and read device memory no more.
   * - dir_flip_failed_miss (D)
     - A load of a device-bias line whose bias table read fails goes to the
       home as RdShared, and the home holds its HostRd for 60 cycles while
       software flips the page to device bias. The flip must end within
       ``T_flip`` plus the home's BiasAcquire-to-BiasGrant time, without
       ERROR and with the table in device bias, and the load and later
       engine loads and stores of the page must match the model.
   * - dir_flip_same_bias_wait (D)
     - The second agent's load of a dirty line of a device-bias page waits
       for the host context, which a host-triggered flip of another page
       holds while device memory stalls its writes, and an engine store to
       the line completes meanwhile. Software then flips the page to device
       bias, the bias it has, 5 to 90 cycles after the load's HostRd (four
       rounds) or 20 to 64 cycles after the other page's table write (one
       round a cycle). The load must return the engines' last store, a second
       load after a further engine store must see that store, and no line may
       be valid on both sides with either copy writable.
   * - dir_flip_failed_home (D)
     - A shorter form of dir_flip_failed_miss: a load whose table read
       fails goes to the home, whose HostRd is held while software flips the
       page to device bias. The flip and the load must finish.
   * - dir_flip_waiter_same_bias (D)
     - A HostRd waiting for the busy host context, then a software flip of
       its page to the device bias it has, swept over the flip's offset. The
       HostRd must not be answered while the table holds device bias.
   * - dir_flip_held_upgrade_sweep (D)
     - A store to a shared line of a page under a flip to host bias, whose
       Upgrade the flip's mark holds, over 20 offsets. The flush passes the
       held Upgrade, the flip ends and the store completes.
   * - dir_ops_closure (D)
     - A clean-invalidate range, then a flip, on one page whose engine misses
       are slowed so that they hold wait entries. The flip's operations must
       get into the banks and the flip must end, and the range completes.
   * - dr03 (D)
     - Design review DR-03. Loads of host-bias lines granted E, each with a
       snoop sent right behind the grant. Every grant carries data read by
       HostRd, and every snoop is answered within its bound.
   * - dr04 (D)
     - Design review DR-04. Flip to device bias of a page the second agent
       holds modified, with recall writes answered late and out of order. The
       engines then read and store every recalled line, and device memory ends
       equal to the model image.
   * - dr06 (D)
     - Design review DR-06. A software flip to device bias waits for its
       recall writes while random host accesses to other device-bias pages
       trigger host flips. Every host access and the flip finish.
   * - dr12 (D)
     - Design review DR-12. A flood of snoops into one bank during flips to
       host bias, each flip timed against ``T_flip``.
   * - dir_walker_host_bias (D)
     - A hint whose root node, in host memory, points into a host-bias page,
       into a device-bias page, far outside the map and into the first page
       past the device window. The host-bias node is fetched with exactly one
       RdShared, and device memory reads it only for the home's HostRd. The
       device-bias node is read once from device memory and not on the link.
       Neither outside pointer is read, and CNT_PF_DROPPED rises by 2.
       CNT_PF_ISSUED equals the three reads seen. Loads of the three nodes
       then hit and return their memory values.
   * - dir_walker_bounds
     - A null pointer ends a list after its three nodes, an unmapped pointer
       is never read and adds one to CNT_PF_DROPPED, depth 3 without uses
       reads at most levels 0 to 3 and uses move the limit on, a 64-cycle idle
       timeout stops a walk that a 4,080-cycle one finishes, and a new hint
       with the same stream ID ends the old walk. Pointers into device memory
       are driven by dir_walker_host_bias.
   * - dir_walker_poison
     - A two-node list is walked to its child. The same list with its first
       node poisoned in host memory is probed once, and the child it names is
       never read. A demand load of the poisoned node then hits the prefetched
       line, gets SLVERR and is logged ERR_POISON.
   * - dir_stride_engine
     - A stream of stride 3 lines, then two streams at once (strides 2 and
       -5) on two ports, 40 loads each with the host latency at 160 cycles. At
       least 30 of the first stream's loads and 20 of each of the other two
       find their line fetched (the two share the banks' MSHRs under the
       reserve). CNT_PF_USED and CNT_PF_LATE count at least 70 of them (loads
       150 cycles apart meet their prefetch in flight), CNT_PF_ISSUED,
       CNT_PF_USED and CNT_PF_LATE equal the scoreboard's count, and with
       STRIDE_EN clear the same kind of stream fetches nothing ahead. The
       state machine, density and affinity are checked in the stride unit
       testbench.
   * - rnd_coherence
     - Loads, stores, partial stores, bursts, atomics and snoops from all ports
       and the second agent on a small pool, with random Retry, credit
       starvation and backpressure. Each load and atomic matches the
       scoreboard, a single writable copy holds, and each snoop latency is
       measured. A run has 1,200 operations a port up to four ports, and
       4,800 in all beyond four. In the D corners, rnd_coherence, rnd_stress
       and rnd_coherence_pf open the device window and add 16 lines of two
       device-bias and two host-bias pages to their pool. The second agent
       uses the pool without page 0, so page 0 stays in device bias for the
       whole run, while the second agent's first accesses to device-bias
       page 2 flip it to host bias under the engines' traffic. Device memory
       then ends equal to the model image.
   * - rnd_coherence_pf
     - rnd_coherence with both prefetchers on and a hint over the pool every
       100 to 300 cycles. Every load still matches the scoreboard and every
       snoop meets the bound, and the prefetchers issue at least one
       prefetch.
   * - rnd_stress
     - As rnd_coherence at its heaviest: 1,500 operations a port up to four
       ports (6,000 in all beyond four) with bursts, partial and narrow
       stores, atomics, 16 IDs a port and early write data, random host
       latency up to 300 cycles, Retry on 10% of requests, 30% of grants raced
       by a snoop, data beats of a line swapped or interleaved, delayed
       WbAck, starved credits on every d2h channel (the snoop answer and data
       channels within the home's four-cycle rule) and random R and B
       backpressure. A single-bit tag or data error is injected about every
       400 cycles. Every load and atomic matches the scoreboard and no
       uncorrectable error is logged. The injections and corrected events are
       reported.
   * - rnd_maint
     - The rnd_coherence traffic and snoops on its pool, with at least twelve
       range and set/way commands one after another, their kinds and
       operations in rotation, on pool lines, conflict lines and spans over
       them. Every range command is done within ``T_range`` of the interface
       specification (Maintenance, progress under traffic), with the home's
       largest latency as ``L`` and every pool line of the range counted in
       ``n``. Each load and atomic matches the scoreboard and each snoop
       meets its bound. The model lets a load see an invalidated line either
       kept or dropped, because the instant of a drop is not known while
       evictions are in flight. In the D build device memory lines of both
       biases join the pool, every third command covers a device memory page
       or a few of its pool lines, and software flips of pages 1 to 3 run
       meanwhile. A dropped device memory line reverts to device memory or the
       second agent's modified copy, and device memory matches the model at
       the end.
   * - dir_maint_flip
     - D build. A flip of a device-bias page to host bias starts with a slow
       table read, engine requests to 16 lines of the page are held by its
       mark and fill the wait buffer, and a clean of the whole page meets
       the held misses. The flip, the clean and every request finish, and the
       table shows host bias.
   * - dir_maint_flip_bound (D)
     - As dir_maint_flip with an always-ready memory of ``L_r = L_w = 40``:
       16 dirty lines of a device-bias page, its flip to host bias, 40 engine
       requests to 16 absent lines of the page held by the mark, and a range
       clean of the whole page. The flip must end within ``T_flip``, timed
       from the FLIP_CMD write to the first FLIP_STATUS read that shows DONE.
       The clean must end within ``T_range`` (64 lines, 32 of them counted in
       ``n``, the home's longest latency in the test as ``L``) plus the flip's
       ``T_line`` terms and the flip's measured time, because the clean waits
       on the held misses until the flip ends. Every request finishes, the
       table holds host bias and device memory matches the model.
   * - dir_maint_inv_dirty
     - Invalidate of a modified host line, after which the home still records
       the device in M. The device's next read misses, is served from memory
       and returns the value before the dropped store. For two more lines a
       SnpInv (second agent's store) and a SnpShared (second agent's load)
       come between the invalidate and the read, are answered RspI without
       data, and leave memory unchanged.
   * - rnd_flush_atomics
     - Stores, partial stores and atomics (45%) on a pool with conflict lines,
       and fetch-adds from every port to counter lines, while range clean and
       clean-invalidate commands run one after another over the same lines.
       After a final clean-invalidate of the whole span home memory equals the
       model image, every counter equals its exact sum, the lines miss
       afterwards, and every atomic's old value matched the model.
   * - rnd_ecc
     - Episodes on fresh lines in sets the traffic does not use: with the
       block quiet, one injection into the tag or data array of a bank (a data
       and a tag injection per bank, and each of single-bit data, double-bit
       on a clean and on a dirty line, single-bit tag, double-bit in the
       first tag copy and in both, at least twice). The error is then found
       while random traffic, snoops and a range flush of the pool run, or, for
       every other dirty double-bit error, by a clean of the line. The error
       log holds exactly that event (type, line, bank, data word, no
       overflow), ERR_CE_COUNT and ERR_UE_COUNT equal the injected count
       exactly, a dirty line's error reaches the home poisoned, and a second
       read of a corrected line adds no event.
   * - rnd_bias (D)
     - Host and engine traffic to the same pages with a flip forced every 200 to
       500 cycles on pages of the pool, in both directions. Every load matches
       the scoreboard, device memory ends equal to the model image, and the
       single-writable-copy check holds every cycle. Every HostRd and HostWr
       is answered on d2h RSP within a bound from its h2d REQ. The bound is
       ``T_host`` with the run's worst memory latencies (``L_r = L_w = 100``)
       and home writeback latency, the flush and writeback terms of
       ``T_flip`` doubled for a software flip beside it and one more
       ``T_flip`` for a software flip of the request's own page. A HostRd
       then adds ``T_look``, ``L_r`` and ``READ_SLOTS`` times ``T_stage``
       and 16 cycles for snoop data ahead of it, and a HostWr ``T_look``,
       two write latencies and 16 cycles. Those service terms are this test's
       allowance, because ``T_host`` ends at the clearing of the page's mark,
       which the ports do not show. The run breaks the assumptions of
       ``T_flip`` and ``T_stage`` (a memory that is not always ready, engine
       traffic on the master, a home faster than ``T_stage``), so the bound
       is a check of progress rather than of the specification's figure.
   * - rnd_dmix (D)
     - The rnd_coherence mix on a pool of host lines and device memory lines
       of both biases, without software flips.
   * - rnd_reset
     - Five resets of 1 to 20 cycles at random points of random single-line
       traffic from all ports and the second agent, with random Retry and
       raced snoops. Every other reset is followed by a second one of 1 to 8
       cycles during the sweep or the link reset. Outputs are quiet in reset,
       the link comes up after each, the number of LinkReset messages is
       between one per reset and one per reset pair, and every load matches the
       scoreboard.
   * - perf_hit_rate
     - Single-beat loads to 1,024 written lines from every port, with no gaps,
       over 4,000 cycles.
   * - perf_hit_rate_stores
     - As perf_hit_rate, with every third access of a port a store of a whole
       32-byte beat, which writes whole words and needs no read of the line.
       Runs at ``h_default``, where seed 1 measures 3.109 accesses a cycle
       against 3.312 for perf_hit_rate in the same build
       (``dv/run_top.sh h_default perf_hit_rate perf_hit_rate_stores``).
   * - perf_stream_miss
     - Host read data occupancy with streaming misses from every port and a
       fixed 160-cycle host latency. The MSHR reuse time is reported.
   * - perf_stream_m8
     - As perf_stream_miss with 8 MSHRs over 4 banks. Each time a bank with
       every MSHR busy frees one, its next request must leave within 12 cycles
       of the grant's last beat.
   * - perf_stream_b8m8
     - As perf_stream_m8 with 8 banks of one MSHR each.
   * - perf_stream_b8p8m8
     - As perf_stream_b8m8 with 8 ports.
   * - perf_flip_bound (D)
     - Flips to host bias of pages with every line dirty and no misses in
       flight, three alone and three under a snoop flood into all banks, with
       ``L_r = L_w = 40`` and an always-ready memory. The time runs from the
       FLIP_CMD write to the first FLIP_STATUS read that shows DONE, and each
       flip must end within ``T_flip``. At one bank two more flips start while
       DirtyEvicts of host memory hold victim entries and the home holds each
       WbAck 200 cycles after the writeback arrives. Their bound is
       ``T_flip`` with ``L_held`` set to the longest writeback latency seen
       on the link (DirtyEvict on d2h REQ to WbAck on h2d RSP). At four banks
       the eviction misses open no DirtyEvict within 4,000 cycles, so that
       phase is off there.
   * - perf_prefetch
     - Coverage and accuracy on the prefetch workload (six structures a port
       at the default corner), from the counters, with CNT_PF_ISSUED,
       CNT_PF_USED plus CNT_PF_LATE and CNT_DEMAND_MISS equal to the
       scoreboard's count. A read sent within 8 cycles of the acceptance of a
       demand to its line may be a demand miss or a prefetch that the demand
       joined late, because the link does not show which reached the bank
       first, so each such read may move from the scoreboard's demand misses
       to the counters' issued and late prefetches. The targets are checked
       in the default build, and the figures are printed at ``h_small`` and
       ``h_large`` too.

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
     - perf_hit_rate
     - ``make test``
   * - random hits, four ports, one access in three a whole-beat store, default
       build
     - at least 2.6 accesses a cycle
     - perf_hit_rate_stores
     - ``make test``
   * - streaming misses, 160-cycle host latency, default build
     - host read data channel at least 90% busy
     - perf_stream_miss
     - ``make test``
   * - streaming misses with M MSHRs
     - at least 90% of ``min(32, M * 64 / 160)`` bytes a cycle
     - perf_stream_m8, perf_stream_b8m8, perf_stream_b8p8m8
     - ``make test``
   * - MSHR reuse
     - within 12 cycles beyond the host latency
     - perf_stream_m8, perf_stream_b8m8, perf_stream_b8p8m8
     - ``make test``
   * - snoop answer
     - 40 cycles from arrival or from the grant's arrival, every snoop
     - every top-level test, with rnd_coherence, rnd_stress, dir_snoop_burst,
       dir_snoop_dirty_burst, dir_parked_snoop_wait_list and dir_snoop_flood as
       the loads
     - ``make test``
   * - flip of a page with no misses in flight
     - ``T_flip`` of the interface specification
     - perf_flip_bound, dr12
     - ``make test``
   * - prefetch, default build
     - coverage at least 50% and accuracy at least 70%, with the counters equal
       to the scoreboard count
     - perf_prefetch
     - ``make test``
   * - injected errors
     - every single-bit error corrected, every double-bit error logged
     - dir_ecc_inject, dir_tag_dbe_dirty, dir_poison_reload,
       dir_dirty_victim_dbe, rnd_stress (single-bit errors under traffic),
       rnd_ecc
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
structure three structures ahead. Each structure has a stream ID of its own,
which its hint and its loads carry, and each hint has depth 15. The test
sets ``PF_CTRL.WALK_TIMEOUT`` to 255 and leaves the other prefetch fields at
their reset values. A tree of depth
``D`` has levels 0 to ``D - 1``. The
scoreboard counts a line read (on the link or the master) that no outstanding
demand access to its line explains as a prefetch, a later first demand access to
its line as a use, and one that arrives before its grant as late. A first
access that sends a read of its own finds the prefetched copy gone and is no
use. CNT_PF_USED may differ from the scoreboard only by the uses accepted
within 8 cycles of the grant, which the ports cannot place on either side of
it. Where a bank has four MSHRs or fewer (``h_m8``, ``h_b8m8``), the prefetch
tests set ``PF_CTRL.RESERVE`` to one less than the bank's MSHRs, because the
reset value 4 would refuse every prefetch and probe.

``perf_prefetch`` seed 1 (``make test``) measures the following, with every
counter equal to the scoreboard's count. The test checks the targets at every
corner it runs at, and ``h_small`` and ``h_large`` miss the coverage target
(listed in the known issues).

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Corner
     - Coverage
     - Accuracy
     - CNT_PF_USED
     - CNT_PF_LATE
     - CNT_DEMAND_MISS
     - CNT_PF_ISSUED
   * - ``h_small``
     - 25.0%
     - 99.1%
     - 167
     - 66
     - 434
     - 235
   * - ``h_default``
     - 77.7%
     - 100%
     - 1,040
     - 193
     - 106
     - 1,233
   * - ``h_large``
     - 39.0%
     - 100%
     - 522
     - 29
     - 788
     - 551

Cover points
------------

Cover points are ``cover property`` statements in the modules
``rtl/check/sea_*_cover.sv``, which ``rtl/check/sea_cover_binds.sv`` binds
into the design, and ``rtl/check/sea_pf_cover_binds.sv`` into the stride and
walker units. The stride and walker unit testbenches bind the prefetch points
too. Covergroups are not used, because Verilator's
``get_coverage()`` returns 0. ``make coverage`` reads each point's count from
the merged coverage data and reports it hit or missed. A point counts as hit
when any instance in any test of any corner hits it. The first table lists the
points that are collected, the second the points of the plan that are not yet
written as cover properties.

.. list-table:: Collected cover points
   :header-rows: 1
   :widths: 24 26 50

   * - Group
     - Module
     - Points
   * - ports
     - ``sea_top_cover``
     - fetch-add, swap and compare-swap on 32 and 64 bits, a walker hint,
       SLVERR and DECERR on B and on R
   * - link
     - ``sea_top_cover``
     - every device request (RdShared, RdOwn, Upgrade, DirtyEvict, WbClean,
       BiasAcquire, LinkReset), every host response (GrantS, GrantE, GrantM
       with and without data, Retry, WbAck, BiasGrant, LinkResetAck), SnpInv
       and SnpShared with and without GrantPending, every snoop answer, each
       kind of device data beat, poisoned beats in each direction, HostRd,
       HostWr, HostRdData, HostWrAck and BiasGrantAck, the interrupt
   * - line states
     - ``sea_bank_cover``
     - every change of the device state table: I to S, E and M, S to M and I,
       E to M, S and I, M to E, S and I, from the tag writes of each way (a
       write of another line into a valid way counts as an eviction and an
       install)
   * - snoops
     - ``sea_bank_decide_cover``, ``sea_fill_buf_cover``,
       ``sea_bank_data_cover``
     - a GrantPending snoop held in its MSHR (snoop before grant), a
       GrantPending snoop answered at once, a snoop waiting for a granted fill,
       a parked snoop released by Retry and answered after its grant, SnpInv
       and SnpShared answered by a victim entry, SnpInv taking the shared copy
       of an Upgrade
   * - bank
     - ``sea_bank_cover``, ``sea_bank_data_cover``, ``sea_mshr_cover``
     - prefetch miss, walker probe miss on device memory, read-modify-write,
       Upgrade copy, Retry re-issue, every MSHR of a bank busy
   * - errors
     - ``sea_bank_data_cover``, ``sea_err_log_cover``
     - double-bit error on a dirty victim, on a clean victim, under a request
       to a dirty line, on a clean line (refetch) and under a snoop, scrub of a
       single-bit error, hit on a poisoned line, every error type reported,
       log overflow
   * - bias (D)
     - ``sea_bias_flip_cover``, ``sea_mshr_cover``
     - software flip to host and to device bias, host-triggered flip, a flip
       of a page the other context holds (each context), table read error in
       a flip, a flip meeting a sent miss of its page, a flip holding an unsent
       miss
   * - prefetch
     - ``sea_pf_stride_cover``, ``sea_pf_walker_cover``,
       ``sea_pf_walk_cover``
     - every engine state from SD to HC6, affinity rebase (AFD to HC1),
       confidence lowered from HC2, HC4 or HC6, walker null and unmapped
       pointers, dropped and poisoned probe answers, dropped hint, walk ended
       by timeout, by completion and by a new hint, frontier overflow
   * - maintenance and reset
     - ``sea_maint_cover``, ``sea_bank_cover``, ``sea_top_cover``
     - clean, invalidate and clean-invalidate by range and by set and way, a
       refused command, reset during the sweep, during the link reset and
       under AXI traffic, a read and a write accepted in the first cycle a
       port is ready after reset

.. list-table:: Planned cover points not yet collected
   :header-rows: 1
   :widths: 24 76

   * - Group
     - Points
   * - ports
     - burst types, sizes and length classes, narrow, unaligned and
       line-crossing bursts, merge taken and refused, compare-swap outcome, R
       before B and B before R, full per-bank queue, full reorder buffer
   * - bank
     - hit in each state, miss with clean, dirty and no victim, secondary
       miss, tag ECC replay with a younger same-line request, S3 reject for no
       MSHR, no wait entry and no victim entry, read-modify-write hold, victim
       bar by a read-modify-write and by a scrub, fill blocking the data array,
       PLRU with every way but one reserved, arbitration share in force
   * - link
     - zero credits on each channel, every snoop credit in use, GrantPending
       answered at once split by gen mismatch and by unsent MSHR, snoop on
       each line state, gen wrap
   * - errors
     - counter saturation, injection into each target with single, double and
       both-copy flips
   * - bias (D)
     - which bias a flip's outstanding miss is sent under (the MSHR points do
       not tell a flip to host bias from one to device bias), HostRd and
       HostWr during a flip to device bias, parked host request, victim write
       cancelled and HostWr held, bias cache miss and eviction
   * - prefetch
     - a walker pointer into a host-bias page (the probe point counts any
       device memory probe miss, whichever its bias), every engine
       transition, density replacement, prefetch dropped for reserve and
       window, hint queue full

Five collected points need a directed case of their own. At ``d_small``
(seed 1, ``dv/run_top.sh d_small``, counts read from the coverage data of each
run) dir_flip_same_page hits ``c_flip_sw_page_held_by_host_flip`` (a
software flip that starts while the host context flips its page),
dir_walker_devmem_probe hits ``c_probe_miss_device_memory`` and
dir_snoop_device_victim hits ``c_snoop_device_bias_entry``. Two points were hit
by no run. ``c_flip_host_page_held_by_sw_flip`` (a host-triggered flip that
starts while the software context marks its page) stayed at zero in
dir_flip_same_page and dir_flip_same_bias, whose host accesses came from 12
cycles before to 11 cycles after the software flip's GO write. The interface
specification parks a host request to a page that a flip to host bias marks
and serves it as host bias during a flip to device bias, so no host request
should need a flip of a page that the software context marks, unless the
design looks the bias up before it sees the mark. ``c_snoop_entry_stale`` stayed at
zero in dir_snoop_entry_stale, whose snoops met a victim entry as its WbAck
freed it, with and without read-modify-write traffic in the bank, and an MSHR
and fill entry as their grant arrived, each swept one cycle at a time. No
legal or faulty-home stimulus that reached it was found.

Protocol models
---------------

``make model`` runs two rumur models outside CI. The message model
(``model/link.m``) holds two lines, three agents (the device, a second caching
agent and the home) and, in the D run, page bias with flips to device bias (by
software) and to host bias (by software and by a host access). A message that a
state does not expect is an error. The pipeline model (``model/pipeline.m``)
follows one bank cycle by cycle, with its tables and only the stated stalls and
bypasses: the two-cycle S3-to-S0 loop, S3 confirming the match and way that S2
computed with the bypass of S3's registered outputs, and a flip's operations at
the front of the replay ring. Both check single ownership, data values,
per-line order and deadlock. ``model/README.rst`` says what each leaves out and
names the test of each counterexample. Every run passed.

.. list-table::
   :header-rows: 1
   :widths: 22 40 14 12 12

   * - Run
     - Configuration
     - States
     - Verifier
     - Target
   * - link_h
     - host memory, two MSHRs
     - 8,762,046
     - 230 s
     - 271 s
   * - link_d
     - device memory page with flips, one MSHR
     - 19,887,836
     - 817 s
     - 1,027 s
   * - pipeline_two_ways
     - two ways
     - 3,813,048
     - 605 s
     - 632 s
   * - pipeline_one_way
     - one way
     - 1,198,944
     - 234 s
     - 252 s
   * - pipeline_flip
     - one way, one MSHR, flips
     - 2,922,984
     - 296 s
     - 312 s

The target time is that of ``make -C model <run>`` (generation, compilation
and the verifier with four threads). The runs were timed one at a time on this
machine while other builds and a synthesis run kept its load between 10 and 23
on eight cores. Under that load link_d, pipeline_two_ways and pipeline_flip ran
past five minutes. link_d's verifier took 291 s in an earlier measurement with
a lighter load and 817 s in this one, so the runs were not cut.

Formal
------

``make formal`` runs ``scripts/formal.sh``, which runs every task of every
SymbiYosys file in ``dv/formal``, two tasks at a time, each under its own
wall-time limit set in the script. A task passes only when its proof is
complete, or for a bounded proof when no assertion fails up to its stated
depth. A failed or undecided task fails the target, and so does a task that
runs past its limit or has none. Each harness in ``dv/formal`` drives the
module's inputs freely, starts in reset and binds the module's checker, so the
properties proved are the checker's own assertions, which the simulations run
wherever the bind files bind that checker (see In simulation below). Yosys
reads only clocked assertions of one expression, so the checkers write each
property that way over helper state. CI runs ``make formal``.

The checkers of the port, bank buffers, host agent and flip sequencer
(``rtl/check/sea_*_formal_checker.sv``) have a parameter ``ASSUME_INPUTS``.
The harness sets it, and the checker's contract on the module's inputs then
becomes ``assume``. In simulation it stays ``assert``, so every run checks that
the rest of the design keeps the contract the proof relies on.

.. list-table:: Proofs (``make formal``)
   :header-rows: 1
   :widths: 34 22 20 12 12

   * - Property
     - Module and sizes
     - Engine
     - Depth
     - CPU time
   * - count follows loads, spends and gives, stays within the limit, and every
       credit is either in the counter or spent and not yet given back
     - ``sea_credit_counter``, limit 5 and 7
     - abc pdr
     - unbounded
     - under 1 s each
   * - a full FIFO takes nothing, an empty one gives nothing, and every entry
       leaves once, in order and unchanged (``head_in_order``)
     - ``sea_fifo``, depth 3 and 4, 2-bit entries, with flush
     - abc pdr
     - unbounded
     - under 1 s each
   * - a grant goes to one requester that requests, and a held request is
       granted before N − 1 grants to others are taken (``wait_bounded``)
     - ``sea_rr_arb``, 3 and 4 requesters
     - abc pdr
     - unbounded
     - under 1 s each
   * - read lines of one ID leave in acceptance order (``release_in_id_order``),
       only live lines leave, and each R beat carries its line's ID
     - ``sea_port_rrob``, 2 and 3 slots, 2 atomic slots
     - abc pdr
     - unbounded
     - 1 s, 104 s
   * - B of one ID leaves in acceptance order (``b_in_id_order``); an atomic's
       R beat names its own burst, comes once, with its completion, and before
       the burst's B (``amo_r_of_its_burst``, ``amo_r_once``,
       ``amo_r_with_completion``, ``b_after_amo_r``); every burst waits for
       exactly its live line requests (``pending_counts_rows``)
     - ``sea_port_wrob``, 2 bursts, 2 store slots
     - abc pdr
     - unbounded
     - 10 s
   * - a read line is held by every earlier write burst that has still to
       queue a line of it (``read_line_after_earlier_writes``), a write burst
       by every earlier read burst that has still to queue a line it shares
       (``write_after_earlier_reads``), and a read burst counts as clear only
       when no such write burst is left (``read_clear_after_earlier_writes``)
     - ``sea_port_order``, 8 read and 8 write bursts, addresses in two pages
       (task ``tables``)
     - smtbmc bitwuzla, k-induction
     - unbounded
     - 14 s
   * - each order table's line range holds every line its burst touches
       (``table_fresh_covers``)
     - ``sea_port_order`` (task ``range``)
     - smtbmc bitwuzla, k-induction
     - unbounded
     - 2 s
   * - entries in use equal allocations less completed requests, a free entry
       is offered while there is one, an allocation takes one free entry for
       its fill entry, live entries have their own fill entries, and grants,
       retries and completions name live entries, a completion after its
       grant (``mshr_entries_counted``, ``mshr_alloc_of_free_entry``,
       ``mshr_fills_distinct``, ``mshr_answer_of_live_entry``,
       ``mshr_done_after_grant``)
     - ``sea_mshr_slice``, 4 entries, 5 fill entries, H and D build
     - abc pdr
     - unbounded
     - 4 s, 17 s
   * - the offered entry is free, an entry comes only by allocation and leaves
       only once drained with an empty wait list, and no two entries that
       have not installed hold one line (``fill_alloc_of_free_entry``,
       ``fill_entry_by_alloc``, ``fill_entry_kept_until_drained``,
       ``fill_one_entry_per_line``)
     - ``sea_fill_buf``, 3 entries, lines in four values
     - abc pdr
     - unbounded
     - 6 s
   * - a parked snoop is held only until its MSHR is answered: its entry has
       not installed (``fill_parked_before_install``), and after a Retry it is
       offered back to the pipeline in every cycle until taken
       (``fill_parked_released_after_retry``)
     - ``sea_fill_buf``, as above
     - abc pdr
     - unbounded
     - (above)
   * - the offered S6 and S3 entries are free and differ, an entry comes only
       by allocation, is acknowledged only by its own WbAck or write done, and
       leaves only once acknowledged and drained with an empty wait list, and
       no two unacknowledged entries hold one line
       (``victim_alloc_of_free_entry``, ``victim_entry_by_alloc``,
       ``victim_acked_by_answer``, ``victim_entry_kept_until_drained``,
       ``victim_one_open_entry_per_line``)
     - ``sea_victim_buf``, 8 entries, lines in four values, H and D build
     - abc pdr
     - unbounded
     - 21 s, 22 s
   * - every transmit credit is with the device, on the wire or with the home,
       and no count passes its maximum (``*_credits_kept``,
       ``credits_in_range``); while the link is down only LinkReset leaves
       and no receive credit is returned (``quiet_while_down``)
     - ``sea_host_agent``, 1 bank, H and D build
     - abc pdr
     - unbounded
     - 4 s, 5 s
   * - free count plus entries in use is the total and no entry is allocated
       twice (``entries_counted``, ``alloc_of_free_entry``); each list gives
       its head in arrival order, fronts first, and loses no entry
       (``head_a_in_order``, ``head_b_in_order``, ``list_a_kept``,
       ``list_b_kept``)
     - ``sea_wait_buf``, 4 entries, 2 lists
     - abc pdr
     - unbounded
     - 142 s
   * - a flip finishes only after its table write is answered
       (``finish_after_table_write``)
     - ``sea_bias_flip``, 8 banks (task ``table8``)
     - abc pdr
     - unbounded
     - 1 s
   * - a flip operates on each line of its page once, and finishes only after
       every line operation is done (``op_of_page_once``,
       ``finish_after_line_ops``)
     - ``sea_bias_flip``, 8 banks (task ``banks8``)
     - smtbmc yices
     - 18 cycles
     - 9 s
   * - no page is worked on by both flip contexts: where both mark one page,
       the software context waits at its check (``flip_page_in_one_context``,
       ``flip_software_context_waits``)
     - ``sea_bias``, 1 bank, page numbers in four values
     - smtbmc bitwuzla, k-induction
     - unbounded
     - 2 s

The times are the CPU (user) times of each task in one ``make formal`` run on
the shared machine, which had a load average of about 15 on its eight cores at
the time. That run took 473 s of wall time and 364 s of CPU time in all, with
two jobs, and passed all 22 tasks. The wait buffer (142 s) and the 3-slot read
reorder buffer (104 s) take two thirds of the CPU time. The wall-time limits in
``scripts/formal.sh`` are at least three times the wall times of that run.

The ``banks8`` flip proof is bounded at 18 cycles. Its harness reaches the
first finish of a flip that flushes its page at cycle 17 at the earliest
(reset, start, table check, eight flush cycles and the last done), so the
bound covers one flip through its flush with no stall. ``abc pdr`` on that
harness did not finish in ten minutes at 2 and 8 banks. The table write rule
of the same harness is proved on its own in ``table8``, without a bound.

Two proofs are split so that each part is small. The port's ``range`` task
proves ``table_fresh_covers`` on the real order tables. The ``tables`` task
turns that assertion into an assumption and cuts the tables' range logic
(Yosys ``cutpoint``), so the order rules are proved for any range that covers
its burst. The ``sea_bias`` proof cuts the bias cache's answer and ready
signals, so it holds for any bias the cache reports at any time.

The k-induction proofs need invariants that tie the checker's model to the
module's state. The port order checker asserts that the tables' live, known,
range, order and blocker registers (``older_writes``, ``older_reads``,
``burst_blockers`` and the tables' outputs) agree with its model
(``table_*``, ``order_of_live_bursts``). The flip context checker asserts
that its record of a context past its check agrees with the sequencer's state
(``checked_kept``), which the bind reads as ``g_context[c].u_flip.state``
against the encoding of ``FLIP_CHECK``. These invariants run in simulation
too, and they name internal signals, so a rename in ``sea_port_order`` or
``sea_bias_flip`` must follow in the bind and harness files. The bank buffer
checkers read only the modules' ports.

Assumptions
~~~~~~~~~~~

Each harness starts in reset. The other assumptions are the checkers'
contracts. Where the checker is bound, every one of them is asserted in
simulation, apart from the host agent's home contract (see below).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Module
     - Assumed of its inputs
   * - ``sea_credit_counter``
     - The user spends only an available credit, gives back only a credit it
       spent and loads at most the limit.
   * - ``sea_port_rrob``
     - A slot is allocated only when one is free, and a fill names a live slot.
   * - ``sea_port_wrob``
     - A burst is allocated only when one is free. A line names a live, open
       burst, and a new line only comes with a free store slot. An atomic line
       is new and closes its burst, carries the burst's ID and is the burst's
       only atomic. A merge is never new, joins a live store slot that holds no
       atomic and has not been answered, and says whether the burst has
       already joined that slot. An answer's store slot was booked at least a
       cycle earlier and gets no merge in its cycle or the cycle after, and a
       completion follows its answer by one cycle.
   * - ``sea_port_order``
     - A burst is taken only while its table has room, and a burst's last line
       is reported only for a live burst, once (``read_take_with_room``,
       ``write_take_with_room``, ``read_done_of_live_burst``,
       ``write_done_of_live_burst``). The harness ties the windows to zero,
       since they only set the window verdicts, and the ``tables`` task
       assumes ``table_fresh_covers``, which ``range`` proves.
   * - ``sea_mshr_slice``
     - The bank allocates only while an entry is free and names a fill entry
       that no live MSHR holds (``mshr_alloc_when_available``,
       ``mshr_alloc_of_unowned_fill``). The device memory path sends each beat
       of a read once, only for a read it took (``mshr_beat_of_open_read``).
       Link responses and data are free, and the slice's own tag and
       generation match is what the proof relies on. The harness ties the
       line and data values to zero, as they only pass through.
   * - ``sea_fill_buf``
     - The bank allocates a free entry, or a draining one taken again, for a
       line that no other entry still to install holds
       (``fill_alloc_of_free_or_own_entry``, ``fill_alloc_of_new_line``). It
       parks a snoop only in a live entry that has not installed, is not
       allocated in that cycle and does not install in that cycle
       (``fill_park_in_unsettled_entry``), and takes a released snoop only
       while one is offered (``fill_release_taken_when_offered``). The MSHR
       slice grants, retries, sends beats and completes only for an entry
       allocated since its last completion, grants once, completes after the
       grant and retries before it (``fill_answer_of_open_entry``,
       ``fill_retry_of_live_entry``), and the data array grants an install
       only while one is offered (``fill_install_granted_when_offered``). The
       harness ties line data to zero and narrows line addresses to two bits.
   * - ``sea_victim_buf``
     - S6 allocates only while an entry is free, S3 a free entry or a
       draining one taken again, each for a line that no unacknowledged entry
       holds and not both for one line (``victim_alloc_when_available``).
       WbAcks and device write dones come only for unacknowledged entries,
       one per entry and cycle (``victim_answer_of_open_entry``). The harness
       ties line data to zero and narrows line addresses to two bits.
   * - ``sea_host_agent``
     - Once the link is up the home returns only credits it holds (it holds
       all of them after reset and gets one back with every message). A bank
       never asks for LinkReset. Credits before the link is up are free.
   * - ``sea_wait_buf``
     - An entry is allocated only when one is free, freed only while in use
       and in no list (or popped in that cycle), and put on a list only while
       in use and on no list. The two frees, and a front push and an append,
       name different entries. A splice comes with an append to another list,
       and no front push goes to the spliced list in that cycle. The two pops
       take from different lists.
   * - ``sea_bias_flip``
     - A bank reports a line operation done only when it has one of this flip
       outstanding.
   * - ``sea_bias``
     - None beyond the cut bias cache. The harness places the device window
       over four pages and narrows page numbers to two bits.

The host agent's credit counts (``*_credits_kept``) and its home contract are
checked in the proof only. The host agent testbench returns early credit
pulses that can run past the LinkResetAck, which the device then counts, so
its home does not keep the count the proof assumes. ``credits_in_range`` and
``quiet_while_down`` run in simulation.

Planted faults
~~~~~~~~~~~~~~

The proofs were run against planted faults. These are deliberate test bugs,
applied by script to a scratch copy of the file, never to the tree, and run
with the same harness. They are not part of the target. The first three rows
were run when those proofs were written and were not run again. The rows of
the port order tables, the bank buffers and the flip contexts were run as
BMC of 6 to 10 cycles on the task's harness, so that a failure shows as a
trace rather than as a failed induction step.

.. list-table::
   :header-rows: 1
   :widths: 22 46 32

   * - Module
     - Fault
     - Failed assertion
   * - ``sea_fifo``
     - read pointer skips the wrap
     - fails
   * - ``sea_rr_arb``
     - pointer stays on its winner; bound of N − 2
     - fails
   * - ``sea_credit_counter``
     - a count that gives back two
     - fails
   * - ``sea_port_rrob``
     - a new line never records an earlier line of its ID
       (``has_prev`` always 0)
     - ``release_in_id_order``
   * - ``sea_port_rrob``
     - a line waits for any line in the sequencer, not its own predecessor
       (3 slots; equivalent at 2 slots)
     - fails in frame 9 (trace not written at 3 slots)
   * - ``sea_port_rrob``
     - the R beat takes the ID of the next line chosen
     - ``r_beat_of_its_line``
   * - ``sea_port_wrob``
     - a new burst never records an earlier burst of its ID
     - ``b_in_id_order``
   * - ``sea_port_wrob``
     - the atomic R beat takes the ID of the burst booked last
     - ``amo_r_of_its_burst``
   * - ``sea_port_wrob``
     - a merge that has already joined its line counts again
     - ``pending_counts_rows``
   * - ``sea_port_wrob``
     - a burst retires with one line still pending
     - ``b_after_amo_r``
   * - ``sea_port_order``
     - a read line is not held by a write burst whose range is not yet known
     - ``read_line_after_earlier_writes`` (cycle 3)
   * - ``sea_port_order``
     - a read burst taken with a write burst does not count it as earlier
     - ``table_order_kept`` (cycle 3)
   * - ``sea_port_order_table``
     - a WRAP burst's region takes three bits of AxLEN instead of four
     - ``table_fresh_covers`` (cycle 3)
   * - ``sea_port_order``
     - a write burst is held only by earlier read bursts whose range is known
     - none: no earlier read burst is still unknown when a write burst
       queries, so the fault is equivalent
   * - ``sea_mshr_slice``
     - the free entry search takes a live entry
     - ``mshr_entries_counted``
   * - ``sea_fill_buf``
     - a Retry in the cycle its snoop parks does not release it
     - ``fill_parked_released_after_retry``
   * - ``sea_fill_buf``
     - a draining entry frees with waiters still on its list
     - ``fill_entry_kept_until_drained``
   * - ``sea_victim_buf``
     - S3's free entry search ignores the entry S6 takes in the same cycle
     - ``victim_alloc_of_free_entry``
   * - ``sea_victim_buf``
     - a reused entry's line is written to the free entry instead
     - ``victim_one_open_entry_per_line``
   * - ``sea_host_agent``
     - a snoop response with data spends no credit
     - ``snprsp_credits_kept``
   * - ``sea_host_agent``
     - a DATA receive credit is returned before the link is up
     - ``quiet_while_down``
   * - ``sea_wait_buf``
     - an append links behind the head instead of the tail
     - ``list_a_kept``
   * - ``sea_wait_buf``
     - the free count misses the entry allocated a cycle earlier
     - ``entries_counted``
   * - ``sea_bias_flip``
     - the flush ends when 63 of the 64 line operations are done
     - ``finish_after_line_ops`` (cycle 17)
   * - ``sea_bias_flip``
     - a bank's line number leaves out the bank, so banks repeat lines
     - ``op_of_page_once``
   * - ``sea_bias_flip``
     - the flip does not wait for the table write to be answered
     - not found: ``banks8`` does not reach it within 18 cycles, and
       ``table8`` did not decide within 300 s, as the shortest failing trace
       is about 20 cycles long
   * - ``sea_bias``
     - the software context does not wait for the host context's page
     - ``flip_software_context_waits`` (cycle 5)

The faults in the ``wrob`` and ``rrob`` rows were run at the sizes of the
table of proofs. No fault was planted for ``release_of_live_line``,
``b_of_live_burst``, ``amo_r_once``, ``amo_r_with_completion``,
``credits_in_range``, ``alloc_of_free_entry``, ``head_a_in_order``,
``head_b_in_order``, ``write_after_earlier_reads``,
``read_clear_after_earlier_writes``, ``mshr_fills_distinct``,
``mshr_answer_of_live_entry``, ``mshr_done_after_grant``,
``fill_entry_by_alloc``, ``fill_one_entry_per_line``,
``fill_parked_before_install``, ``victim_entry_by_alloc`` and
``victim_acked_by_answer`` on their own.

In simulation
~~~~~~~~~~~~~

The checkers are bound into the design by ``rtl/check/sea_port_binds.sv``
(``sea_port_rrob``, ``sea_port_wrob``), ``rtl/check/sea_host_binds.sv``
(``sea_host_agent``), ``rtl/check/sea_bank_binds.sv`` (``sea_wait_buf``),
``rtl/check/sea_devmem_binds.sv`` (``sea_bias_flip``) and
``rtl/check/sea_formal_binds.sv`` (``sea_port_order``, ``sea_mshr_slice``,
``sea_fill_buf``, ``sea_victim_buf``, ``sea_bias``), all listed in
``rtl/sea_check.f``, which every top-level run reads. The port, host agent,
bank and device memory unit testbenches read the first four bind files. Their
runners list their own bind files and do not read
``rtl/check/sea_formal_binds.sv``, so its checkers run only at the top level.

.. list-table:: Runs with the checkers of ``rtl/check/sea_formal_binds.sv``
   :header-rows: 1
   :widths: 46 54

   * - Command
     - Result
   * - bank unit testbench, small corner only, from a scratch copy of
       ``dv/unit/bank/run.sh`` that also reads the MSHR, fill and victim
       bindings
     - 74 passed, ``dir_store_miss_reuse`` failed as listed in its known
       failures, no assertion of these checkers fired. The default and
       ``m8`` corners and the operation arbiter bench were not run.
   * - ``dv/run_top.sh h_small``
     - 61 passed, 0 failed, ``dir_fill_store_stream`` failed as listed in the
       known failures, no assertion of these checkers fired
   * - ``dv/run_top.sh d_small``
     - 75 passed, 0 failed, no assertion of these checkers fired

Not proved
~~~~~~~~~~

These properties of the formal plan are checked only in simulation or not at
all, and are listed in the known issues:

- the GrantPending condition at the park itself: S3 holds a GrantPending snoop
  only while the MSHR it names has sent its request and has no answer. S3 is
  being redesigned, and the fill buffer's contract (``sea_fill_buf`` above)
  asks only that the entry is live and has not installed, because a snoop
  that meets a granted fill also parks. The proof covers the hold from the
  park on.
- line operations of a flip beyond 18 cycles (``finish_after_line_ops`` and
  ``op_of_page_once`` are bounded).
- per-ID order at more than 3 read slots and 2 write bursts. ``abc pdr`` did
  not finish in 7 to 15 minutes at 4 read slots or 4 write bursts on the loaded
  machine, and ``smtbmc`` reached about 10 cycles in two minutes there.
- the bank buffers and the flip contexts at their shipped sizes, and the
  port order tables at more than two pages. The proofs run at the sizes in the
  table of proofs.

Coverage
--------

Coverage is collected by the test runs themselves. The builds of the smallest
corners (``h_small``, ``d_small``) and of the unit testbenches carry
Verilator's ``--coverage-line`` and ``--coverage-user`` counters, and each of
their runs writes its own data file into ``coverage/`` of its build folder. The
other corners build without them (``TOP_COVERAGE=1`` adds them). ``make
coverage`` builds nothing. It merges the data files of the last ``make test``
or ``make regress`` with ``verilator_coverage``, writes annotated sources to
``build/coverage/annotated`` and reports lines and branches per unit and in
total, and every cover point. The units are the folders of ``rtl/``, with the
stride files and the walker files of ``rtl/pf`` (``pf_stride``,
``pf_walker``) and the maintenance sequencer of ``rtl/regs`` (``maint``) taken
apart as ``scripts/mutants.py`` draws them.

A line is a source line within the statements of a Verilator line or branch
point, the lines that ``verilator_coverage --annotate`` marks, and it is
covered when any such point ran. Branches are the if and else
arms and ``?:`` arms that Verilator reports as branch points, and the case
items and else-if arms it reports as line points. Continuous assignments carry
no point, so a unit of assignments alone shows no figure. A point counts as
covered when any instance of it ran in any test of any corner or unit
testbench. The bound checkers of ``rtl/check`` and the testbenches are not
part of the RTL figure. They and every other exclusion are listed, each with
its reason, in ``dv/coverage/sea_coverage.vlt``, which the instrumented builds
read. Their cover properties are still counted.

The cover points are every ``cover property`` of the cover modules in
``rtl/check``, read from their source, so a point that no build compiled or
no run reached shows as missed. ``make coverage`` fails when a data folder of
a runner is empty, when a data file cannot be read or a line of the merged
data is not understood, when an exclusion has no reason, when the lines or the
branches of any unit or of the whole are below 90%, or when a cover point is
missed that ``dv/coverage/known_misses.txt`` does not list. That file names
each point no test reaches yet with its reason, and the report shows such a
point as a known miss, as a listed known failure is shown by ``make test``. A
listed point that is hit is reported as such. A run that stops on an error or a time-out writes no data, and the
report names each such top-level run. The planned points of the second table
of the section Cover points are not yet written, so ``make coverage`` does not
check them.

The counters cost little against the builds they ride on. At ``h_small``
(``-O1``, two make jobs, an empty compiler cache, on the loaded machine) the
build took 346 CPU seconds with them against 316 without (9% more), and eight
of its tests (smoke, rnd_coherence, rnd_stress, rnd_maint, dir_snoop_burst,
perf_prefetch, rnd_coherence_pf and dir_ecc_inject, seed 1, one at a time)
ran 30 s against 20 s. At that corner a test runs for seconds and the build for
minutes there, so one instrumented build for ``make test`` and ``make
coverage`` costs far less than a second build.

Results
~~~~~~~

``make coverage`` has not passed on this tree, because ``make test`` has not
been run to its end (see the CI time and ``make coverage`` entries of the
known issues). The figures below are its report over the data of the runners
that finished, with the empty folders of ``h_default``, ``d_default``,
``h_m8``, ``h_b8m8`` and ``h_b8p8m8`` let through: every unit testbench,
``h_small``, ``d_small``, ``h_large`` (its ten timed-out tests run again) and
``d_large`` less its 19 timed-out runs.

.. list-table:: Line and branch coverage of a partial run (``scripts/coverage.sh`` report)
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - bank
     - 2,072 of 2,091 (99.1%)
     - 964 of 976 (98.8%)
   * - common
     - 66 of 66 (100%)
     - 43 of 43 (100%)
   * - devmem
     - 627 of 627 (100%)
     - 314 of 318 (98.7%)
   * - host
     - 227 of 227 (100%)
     - 103 of 103 (100%)
   * - maint
     - 110 of 111 (99.1%)
     - 40 of 41 (97.6%)
   * - pf_stride
     - 373 of 373 (100%)
     - 127 of 134 (94.8%)
   * - pf_walker
     - 241 of 241 (100%)
     - 79 of 80 (98.8%)
   * - port
     - 634 of 634 (100%)
     - 332 of 332 (100%)
   * - regs
     - 378 of 378 (100%)
     - 135 of 137 (98.5%)
   * - top
     - 12 of 12 (100%)
     - 8 of 8 (100%)
   * - xbar
     - 47 of 47 (100%)
     - 11 of 11 (100%)
   * - total
     - 4,787 of 4,807 (99.6%)
     - 2,156 of 2,183 (98.8%)

In that data 121 of the 128 cover points were hit. The seven missed are
``c_dbe_clean_victim``, ``c_engine_confidence_lowered``,
``c_flip_host_page_held_by_sw_flip``, ``c_flip_table_read_error``,
``c_probe_miss_device_memory``, ``c_reset_during_link_reset`` and
``c_walker_probe_poisoned``. The merge and report took 25 s.

Those seven points were then run alone with ``SEA_COVERAGE=1``, at ``h_small``
(``d_small`` for ``c_err_decode``) through ``dv/run_top.sh`` and at the small
corner of the unit testbenches through their ``run.sh``. The counts below are
read from each run's data file.

.. list-table:: Missed points run again
   :header-rows: 1
   :widths: 30 50 20

   * - Point
     - Run
     - Count
   * - ``c_mesi_s_to_m``
     - dir_upgrade_shared
     - 4
   * - ``c_reset_during_link_reset``
     - dir_reset_link_reset
     - 1
   * - ``c_walker_probe_poisoned``
     - dir_walker_poison, and walker unit answer_errors
     - 1 and 2
   * - ``c_walk_frontier_overflow``
     - walker unit overflow, seed 12
     - 192
   * - ``c_engine_confidence_lowered``
     - stride unit fsm_table
     - 9
   * - ``c_err_decode``
     - dir_devmem_errors at ``d_small``
     - 3
   * - ``c_dbe_clean_victim``
     - dir_clean_victim_dbe
     - 0

``c_dbe_clean_victim`` cannot be hit, so it has been taken out of the plan and
out of ``rtl/check/sea_bank_data_cover.sv``. A clean victim is dropped silently
(interface specification, Requests and grants and Errors), so the data array is
never read for it and no error can be found there. dir_clean_victim_dbe stays
in the suite: it injects a double-bit error into a clean line, evicts it, and
checks that nothing is sent, logged or counted. ``c_err_decode`` needs the device memory
master, which the H build does not have, so it is hit only in the D build.

Mutants
-------

``make mutants`` plants one-line RTL faults, one at a time, in a copy of the
tree and runs each against the test named for it. ``scripts/mutants.py`` draws
the lines once with ``shuf`` on a fixed seed, shares the rows among the units by
their logic lines, half in control and half in data lines, and picks each fault
from a fixed list of operators (a swapped comparison, ``&&`` or ``||``,
arithmetic or bitwise operator, an inverted constant or fill, a dropped ``!`` or
``~``). The table of old text, new text and catching test
(``dv/mutants/mutants.tsv``) is committed before any run. A row leaves it only
if it does not build or its line is gone, and later draws only add rows. A row
is killed when a check, an assertion or the testbench's cycle watchdog fails. A
build error or a wall-clock time-out is not a kill. Each row names the one test
that kills it (for the bank, one entry of the bank unit runner at the small
corner), so its run builds one testbench and runs one test, with its objects
from the compiler cache of ``make test``. A surviving row gets a new test or is
shown equivalent with eqy or mcy (M49 is proved with ``dv/mutants/M49.eqy``, which
``scripts/mutants.py`` runs as the row's test), and at most two rows are waived,
each with its reason. A unit's rows join CI (``dv/mutants/units_in_ci.txt``)
once its tests pass and every one of its rows is killed or waived.
``dv/mutants/README.rst`` gives the draw, the operators, the verdicts and the
waivers. The bank's rows stay out of CI while M12 survives. The CI set took
3,204 s with ``scripts/mutants.py run --ci --jobs 2 --no-baseline`` on this
machine while other builds filled its memory gate (21 killed, 2 waived).

``make mutants`` applies no testbench faults. The host model's self-test
(``dv/tb/host/selftest``) has two of them, a home that grants M to the peer while
the device holds M and a withheld DATA credit.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Testbench fault
     - Test that must fail
   * - reference model drops one store
     - rnd_coherence
   * - scoreboard inverts one bit of one expected beat
     - smoke
   * - reference model expects OKAY for a reserved opcode
     - smoke
   * - home model grants M to the second agent while the device holds M
     - rnd_coherence (single writable copy)
   * - snoop latency bound lowered to 5 cycles
     - dir_snoop_burst
   * - home model withholds one DATA credit for good
     - dir_link_credits with ``+FAULT_WITHHOLD_DATA_CREDIT`` (the link
       monitor's four-cycle credit rule fails it)
   * - home sends BiasGrant without recalling the second agent's copies
     - host model self-test, fault_dmem_skip_recall (single writable copy)
   * - flip bound lowered by half
     - perf_flip_bound (the fault is not yet applied)
   * - prefetch counters read from swapped offsets
     - perf_prefetch
   * - error log check expects no overflow
     - dir_error_log

Continuous integration
----------------------

``.ci/run`` installs the packages it uses (``apt-get update`` first, then make,
g++, python3, ccache and the tools of the machine image it checks for) and runs
every CI target: ``make test``, with ``make lint``, ``make elab`` and ``make
formal`` beside it, ``make mutants`` as soon as the runners that give its
baselines have finished, and ``make coverage`` after ``make test``. Every
target runs, so one run reports all failures, and any failure fails the run.
The run prints the wall time and the CPU time (user and system, of the target
and all its processes) of every target, and of the whole run at its end. It
needs no home folder of its own.

Parallelism comes from the machine. Every testbench compile and test run of
``make test``, ``make regress`` and ``make mutants`` asks ``scripts/mem_gate.sh``
for its share before it starts: its memory in gigabytes, and its cores (its
make jobs for a compile, one for a test run). The gate starts a command only
when its memory fits beside the others within ``MemTotal`` less 3 GB and its
cores within ``nproc`` (``SEA_CORES`` overrides), and a command alone always
starts. A test run gives way to a compile whose memory fits and that waits
for cores, because runs free one core at a time and would otherwise hold off
a compile of several jobs. ``make lint`` and ``make elab`` hold one core of
the gate for their whole run, ``make formal`` two and each self-test runner
one, and their own steps ask for memory only. The lint and Yosys steps of the
unit testbenches ask for nothing. ``make test`` starts all of its runners at
once, the longest first, so a core
that a finished run frees goes to whichever runner asks next and no core is
held for a runner that has nothing to run. The largest corners compile with
half the cores as make jobs and keep up to ``nproc`` of their tests asking for
a core, the default corners half as many and every other corner two. Each
corner is compiled once and all its tests and seeds run on that binary, the
random suites and measurements first. On two cores the same rules give every
compile two make jobs and two tests at a time. A test that runs past 900 s of
wall-clock time fails (``TOP_TIMEOUT``).

Verilator splits the C++ of a build into as many groups as it has make jobs
(``--output-groups``), so a compile job of a large corner compiles a quarter
of its model at four jobs and half of it at two. The memory shares follow
from the peaks below.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Compile
     - Share
     - Peak seen
   * - top-level default or large corner, up to two make jobs
     - 3 GB a job
     - 2.7 GB (``h_large``, two jobs)
   * - top-level default or large corner, more than two make jobs
     - 2 GB a job
     - not timed (4.57 GB for one group at ``h_large``)
   * - top-level small corner, a make job
     - 1.5 GB
     - 1.55 GB (``h_small``, two jobs)
   * - bank unit testbench build
     - 2 GB
     -
   * - other unit testbench and self-test builds
     - 1 GB
     -
   * - ``make lint``, one corner
     - 1 GB
     - 0.9 GB
   * - ``make elab``, a default corner (small corner)
     - 2 GB (1 GB)
     - 1.4 GB

The C++ of every build goes through ccache with its cache in
``build/ccache``. A clean clone starts with an empty cache, so the cache
serves the mutant copies and the baselines of ``make mutants`` within one CI
run and the runs after it in one tree. A copy of the tree that differs in one
RTL line recompiles only the C++ files that the line reaches. With the fault
of mutant M02 planted in a copy, 13 of the 15 C++ files of the port unit
testbench came from the cache, and its build and 18 tests took 58 s against
160 s with an empty cache.

The model code compiles with ``-O1`` and the code that runs once
(construction and initial blocks) with ``-O0``. At ``h_small`` with the
coverage counters and an empty cache (section Measured times), ``-O0`` for the
model code cut the compile from 310 to 184 CPU seconds, but the tests ran
three to five times slower (rnd_coherence 14.9 s against 2.9 s, rnd_stress
49.9 s against 9.6 s). ``make test`` runs 62 tests on that binary, so ``-O1``
is kept at every corner. The corners with 8 MSHRs run two or three tests
each, where ``-O0`` might pay. At ``h_b8p8m8`` the ``-O0`` compile took 452
CPU seconds, perf_stream_b8p8m8 ran 107 s (3.072 bytes a cycle, as at
``-O1``), and rnd_coherence had run 384 s when it was stopped. The ``-O1``
compile there was not timed.
Scaled from ``h_small`` by the ``-O0`` ratio it would take about 770 s, and
scaled from ``h_default`` by the size of its C++ about 1,150 s, while its
tests would run three to five times faster. ``-O0`` would therefore save at
most a few hundred CPU seconds a corner, or nothing, so ``-O1`` is kept there
too.

Verilator groups the C++ of a build into as many files as it has make jobs
(``--output-groups``). At ``h_small``, four groups cost 16% more CPU time
than two (360 against 310 seconds) and halved the peak memory of a compile
job (0.81 GB against 1.55 GB), and eight groups cost 23% more (381 seconds).
Only the largest corners, whose builds start the longest chain of CI, compile
with more jobs and groups than two. Compiling every file apart
(``--output-groups 0``) was tried at ``h_small`` and had spent 276 CPU
seconds on 51 of its 519 files when it was stopped, so the grouping is kept.
Debian's clang 14 could not compile the model as installed, because the
Verilator runtime's make rules pass gcc's ``-fcoroutines``, and it was not
taken further.

Regression
~~~~~~~~~~

``make regress`` (``scripts/test.sh --regress``) runs every runner of ``make
test`` with the further seeds and entries of the table in the section Builds
and corners, and adds the corners ``h_m8`` and ``h_b8m8``: 634 top-level runs
on nine builds against the 243 runs on seven builds of ``make test``. Each
unit testbench below keeps one build in ``make test`` and adds its other
builds in ``make regress``, because with the top level and the other unit
testbenches beside it that build hit every line, branch and cover point that
all its builds hit together (the data of every build were compared).

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Unit testbench
     - ``make test``
     - ``make regress`` adds
   * - host agent
     - one bank, H build
     - four and eight banks in the H build, one, four and eight banks in the
       D build
   * - device memory
     - four banks, with its three further seeds
     - one and eight banks
   * - stride engine
     - default corner
     - smallest and largest corners
   * - register block
     - ``d_default``
     - ``h_default`` and ``h_small``
   * - bank
     - smallest corner, and the operation arbiter
     - one bank of the default build, and one bank of the build with two
       MSHRs a bank with dir_fill_livelock, which fits only there

The lint steps of these testbenches run at every size in both lists. The
runners read the list from
``TOP_LIST`` (``ci`` or ``regress``), which ``scripts/test.sh`` sets. ``make
regress`` is not part of CI. It is run once for every landing that changes
RTL, and its result (runs, passes and known failures) is kept here.

What runs only in ``make regress``, and why:

- at ``h_large`` every directed test but dir_snoop_dirty_burst,
  dir_full_bank_fairness, dir_hot_bank and dir_snoop_flood, and rnd_maint,
  rnd_flush_atomics, rnd_ecc and perf_prefetch, and at ``d_large`` every test
  but smoke, rnd_coherence, rnd_stress, rnd_bias, perf_flip_bound and
  dir_snoop_dirty_burst. These run for minutes at the largest corners, their
  checks do not depend on the size, and the same tests run in ``make test``
  at the smallest and default corners of the same build. The tests kept
  there are the random suites and the tests whose figures or checks scale
  with banks, ports or MSHRs (the snoop bound with every snoop credit on one
  bank, fairness among eight ports, one hot bank, the snoop flood and the
  flip bound).
- every test at ``h_m8`` and ``h_b8m8``. ``h_b8p8m8`` keeps one MSHR a bank
  with eight banks and eight ports in ``make test``, and ``h_small`` the
  8-MSHR stream. dir_prefetch_yield runs at ``h_m8`` only, because it needs
  several ports and few MSHRs a bank; the bank unit test dir_pf_reserve
  checks the reserve in ``make test``.
- at ``h_default`` the directed tests whose checks and figures do not
  depend on four ports, four banks or 96 MSHRs, which ``h_small`` runs in the
  same build. Their runs at ``h_small`` took 112 CPU seconds together with
  every other run there, against 843 s for the runs at ``h_default``.
- at ``d_default`` the directed tests of the H build, which ``h_default``
  runs at the same size and ``d_small`` in the same build.
- the unit testbench builds of the table above, which add no coverage.
- the second seeds of rnd_coherence and rnd_bias at the largest corners, and
  the further seeds of every corner.

``make regress`` has not been run on this tree as one list, so it has no
result yet. Of its entries beyond those of ``make test``, the maintenance
tests at ``h_m8``, ``h_b8m8`` and ``h_b8p8m8`` ran by hand and passed. Its
known failures are those of ``make test`` (``dv/tests/known_failures.txt``),
each scoped to the corners and seeds where it was seen, so a listed test that
fails at a further corner or seed fails ``make regress`` until it is listed
there too.

``dv/tests/known_failures.txt`` and ``dv/unit/bank/known_failures.txt`` list
the failures that a runner reports as ``KNOWN FAIL`` (``KNOWN`` in the bank
runner) and does not count. An entry names a test, its corners and its seeds
(comma-separated, or ``*`` for every one) and an extended regular expression.
A failing run is a known failure only when one entry's corners and seeds hold
it and its expression matches the verdict's message (the first error line, or
the time-out or crash) and every other error line of the run's log. Any other
failure of a listed test, at another corner or seed, with another message or
with one more kind of error, fails the runner and CI. The comment lines right
above an entry give its reason, which the runner prints.

Measured times
~~~~~~~~~~~~~~

CI must finish within 120 minutes on a machine of two cores, so the whole of
``.ci/run`` is held to about 110 CPU minutes, and on this machine of eight
cores the aim is half an hour. CPU time (user and system, of a target and all
its processes) is the figure compared, because the machine is shared with
other test builds and a synthesis run, and its wall times follow the load.

.. list-table:: Whole ``.ci/run`` runs on clean clones, CPU time
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Lists
     - ``make test``
     - ``make mutants``
     - ``make lint``
     - ``make elab``
     - ``make formal``
     - whole run
   * - before the changes: nine builds, 397 top-level runs
     - 14,324 s
     - 2,254 s
     - 296 s
     - 147 s
     - 394 s
     - 291 min
   * - the largest corners and 8-MSHR corners reduced: seven builds, 271
       top-level runs
     - 10,382 s
     - 1,480 s
     - 332 s
     - 179 s
     - 347 s
     - 213 min

The second run was made on a clean clone of the tree of that row with an empty home
folder and an empty compiler cache, with ``SEA_CORES=8`` and
``SEA_MEMORY_GB=16`` and its gate shared with the other builds of the
machine, so that all gated work together kept within eight cores and 16 GB,
at a load average of 6 to 11. Its wall times say little beside that load.
It took 3,757 s of wall time and 12,762 CPU seconds. The build of
``d_large`` asks the gate for 8 GB and four cores, and it waited 47 minutes
for the other builds of the machine to leave that memory, so ``make test``
ended last with it. Every runner passed but ``d_default``, where dir_flip_same_bias failed on seed 1 with the
message and errors it has at ``d_small``, and the entry of
``dv/tests/known_failures.txt`` now lists that corner too. ``make mutants``
killed 21 rows and skipped the 2 waived ones, in 1,480 CPU seconds, of which
177 s were baseline runs that ``make test``'s logs give in an undisturbed
run. ``make coverage`` passed in 26 CPU seconds with lines 99.7% and
branches 98.9%, every unit at least 94.9%, and 132 of 134 cover points with
the 2 known misses, the figures of the run before the changes. ``make test``
failed on the one unlisted failure, which the listing now covers. The whole
run took 213 CPU minutes against the 291 before, 27% less, and remains well
above the 110-minute budget.

The test logs give the CPU time of every test run, so the build of a corner
is its runner's CPU time less its runs. The seven builds took about 5,700 CPU
seconds (96 minutes): ``h_small`` 468 s, ``d_small`` 572 s, ``h_default``
960 s, ``d_default`` 1,051 s, ``h_large`` 948 s and ``h_b8p8m8`` 770 s without
counters, and ``d_large`` 960 s without counters. The runs took 112 s at ``h_small``, 179 s at ``d_small``, 843 s at ``h_default``,
447 s at ``d_default``, 138 s at ``h_large``, 176 s at ``d_large`` and 332 s
at ``h_b8p8m8``, where rnd_coherence alone took 318 s. The builds alone therefore take most of the 110-minute budget,
and no change of the lists brings the whole run within it while CI builds
both builds at three sizes and ``h_b8p8m8``.

The coverage data of the run show which builds and runs add coverage. With
the top level and the other unit testbenches beside it, one build of each
unit testbench hits all that its builds hit together (section Regression).
The data of that run were merged again with ``scripts/coverage.sh`` without
``h_default`` and ``d_default`` and with only the unit testbench builds that
``make test`` now keeps, and ``make coverage`` passed on them with lines
99.7%, branches 98.8%, every unit at least 94.9%, and 132 of 134 cover points
with the 2 known misses. The three port branches of section Builds and
corners are the only points lost. The mutant rows of the reduced unit
testbenches that ``make mutants`` runs (M27, M28, M29, M30, M38, M40, M44 and
M45) were each run alone in a copy of this tree with
``scripts/mutants.py run`` and killed by the one build kept, with the
baselines of the reduced runners passing, in 479 CPU seconds with a filled
compiler cache. The top-level rows name tests at ``h_small`` and
``d_small``, which keep their lists, and a row that names a test outside a
corner's list gets a baseline run of its own.

The lists were then cut further. From the runner times of that run, the cuts
were estimated at about 1,800 CPU seconds, so a whole ``.ci/run`` at about
183 CPU minutes. One whole ``.ci/run`` of the lists of this page, with the
tests added since, on a clean clone with an empty home folder and little else
running, then took 1,952 s of wall time and 194 CPU minutes: ``make test``
8,431 CPU seconds for 764 runs, ``make mutants`` 2,327, ``make formal`` 396,
``make lint`` 296, ``make elab`` 143 and ``make coverage`` 14. On two cores
that is about 97 minutes, inside the 120-minute limit with little margin and
above the 110-minute budget.

.. list-table:: Estimated CPU time saved by the cuts made after the run
   :header-rows: 1
   :widths: 60 40

   * - Cut
     - Estimate
   * - ``h_default`` and ``d_default`` built without counters, at the 9% the
       counters cost of a build at ``h_small``, of 960 s and 1,051 s
     - 180 s
   * - their runs without counters, at the third that eight tests at
       ``h_small`` ran faster without them (section Coverage), of about
       550 s of runs left at ``h_default`` and 447 s at ``d_default``
     - 330 s
   * - 28 directed tests at ``h_default`` moved to ``make regress``, at their
       34% share of the summed wall time of the runs there, of 843 CPU
       seconds of runs
     - 290 s
   * - unit testbench builds moved to ``make regress``, at two thirds of the
       bank, device memory and stride runners and half of the host agent and
       register block runners
     - 1,000 s
   * - the mutant rows of the reduced runners, which stop at the first
       failing test
     - not counted

The pieces below were timed with ``/usr/bin/time`` while the lists of the
section Builds and corners were set, several at once, on this machine shared
at a load average of 7 to 12, with the arguments of ``dv/run_top.sh`` and an
empty compiler cache unless the row says otherwise.

.. list-table:: CPU time of pieces timed for the lists of this page
   :header-rows: 1
   :widths: 62 38

   * - Piece
     - CPU time
   * - ``h_small`` build, counters, two make jobs
     - 393 s
   * - ``d_small`` build, counters, two make jobs
     - 345 s
   * - ``d_large`` build without counters, three make jobs (200 MB of C++ in
       540 files)
     - 854 s
   * - ``d_large`` build with Verilator's ``-fno-inline``
     - stopped at 171 MB of C++ (14% less), because every bank is its own
       specialization by ``BANK_INDEX`` and shares no code
   * - ``h_small`` build without counters at ``-O0``, one make job, and
       rnd_coherence seed 1 on it (11 s of wall time)
     - 132 s
   * - ``d_large`` without counters, smoke, rnd_coherence and
       dir_flip_same_bias on seed 1
     - 69 s for the three
   * - host agent unit testbench, all six builds and their tests
     - 342 s
   * - mutant M02 in a copy of the tree at ``h_small``, with the compiler
       cache filled by the tree's own build, to its kill by rnd_coherence
     - 89 s

The counters were measured to cost 9% of a build at ``h_small`` (section
Coverage), and the ``-O0`` build costs a third of the ``-O1`` build there but
runs the tests three to five times slower, so ``-O1`` is kept at every corner
and only the counters are left out where ``make coverage`` does not read them.
A mutant copy of a top-level corner costs about 90 CPU seconds once the
tree's build of that corner has filled the compiler cache, against 132 s for
a build without counters at ``-O0`` that the cache cannot serve, so the copies
keep the build of the tree. ``make mutants`` prints the wall and CPU time of
every row, and ``make test`` the CPU time of every runner.

.. list-table:: CPU time of the runners of ``make test`` in that run
   :header-rows: 1
   :widths: 60 20 20

   * - Runner
     - CPU time
     - Wall time
   * - ``h_small``, build and 66 runs
     - 580 s
     - 2,257 s
   * - ``h_default``, build and 62 runs
     - 1,803 s
     - 2,374 s
   * - ``h_large``, build without counters and 7 runs
     - 1,086 s
     - 2,269 s
   * - ``h_b8p8m8``, build without counters and 2 runs
     - 1,102 s
     - 2,891 s
   * - ``d_small``, build and 84 runs
     - 751 s
     - 2,588 s
   * - ``d_default``, build and 44 runs
     - 1,498 s
     - 2,374 s
   * - ``d_large``, build without counters and 6 runs
     - 1,136 s
     - 3,725 s
   * - bank unit testbench, three builds and the operation arbiter
     - 675 s
     - 2,692 s
   * - common cells
     - 148 s
     - 807 s
   * - device memory unit testbench, three builds
     - 391 s
     - 1,014 s
   * - host agent unit testbench, two builds
     - 196 s
     - 749 s
   * - maintenance sequencer, three builds
     - 102 s
     - 806 s
   * - stride unit testbench, three builds
     - 233 s
     - 2,598 s
   * - walker unit testbench, three builds
     - 204 s
     - 2,607 s
   * - port unit testbench
     - 182 s
     - 1,566 s
   * - register block testbench, three builds
     - 95 s
     - 517 s
   * - host model self-test
     - 119 s
     - 234 s
   * - device memory model self-test
     - 71 s
     - 542 s

Before the list changes, the pieces were timed as follows.

The pieces of CI were timed apart with ``/usr/bin/time``, several at once, on
this machine (eight cores, 23 GB), which other test builds and a synthesis
run shared at a load average of 14 to 24. Wall times were two to
five times the CPU times there, so the table gives CPU time (user and system)
and the peak memory of the largest process. The Verilator step and the C++
compile were run apart, with the arguments of ``dv/run_top.sh`` and the
coverage counters, ``-O1`` for the model code, an empty compiler cache and one
or two make jobs. Tests ran on those binaries with the arguments of
``dv/run_top.sh``, one or two at a time.

.. list-table:: CPU time of the pieces of CI, timed apart on the loaded machine
   :header-rows: 1
   :widths: 56 28 16

   * - Piece
     - CPU time
     - Peak memory
   * - ``h_small``, Verilator
     - 15 s
     - 0.18 GB
   * - ``h_small``, C++, two groups, two jobs
     - 310 s
     - 1.55 GB
   * - ``h_small``, C++, four groups
     - 360 s
     - 0.81 GB
   * - ``h_small``, C++, eight groups
     - 381 s
     - 0.80 GB
   * - ``h_small``, C++, ``-O0`` for the model code, one group
     - 184 s
     - 1.24 GB
   * - ``h_small``, the 62 tests of ``make test``
     - 167 s, rnd_stress the longest at 9.6 s
     - 0.15 GB
   * - ``h_default``, Verilator
     - 56 s
     - 0.54 GB
   * - ``h_default``, C++, one group, compiler cache on (the model files missed it)
     - 686 s
     - 2.67 GB
   * - ``h_default``, 11 of the 58 tests
     - 166 s, rnd_stress the longest at 27 s
     - 0.23 GB
   * - ``h_large``, Verilator
     - 101 s
     - 1.10 GB
   * - ``h_large``, C++, one group
     - 1,272 s
     - 4.57 GB
   * - ``h_large``, 26 of the 49 tests
     - 1,255 s, dir_rmw_evict the longest at 195 s
     - 0.14 GB
   * - ``d_large``, Verilator
     - 119 s
     - 1.17 GB
   * - ``d_large``, C++, one group
     - 1,347 s
     - 3.93 GB
   * - ``d_large``, 8 of the 72 tests
     - 342 s, rnd_bias the longest at 128 s
     - 0.11 GB
   * - ``h_b8p8m8``, Verilator
     - 83 s
     - 0.85 GB
   * - ``h_b8p8m8``, C++, ``-O0`` for the model code, one group
     - 452 s
     - 3.03 GB
   * - ``h_b8p8m8``, its two tests at ``-O0``
     - perf_stream_b8p8m8 107 s, rnd_coherence more than 384 s (stopped)
     - 0.10 GB
   * - bank unit testbench, ``dv/unit/bank/run.sh``
     - 644 s
     - 0.73 GB
   * - host agent unit testbench, ``dv/unit/host_agent/run.sh``
     - 611 s
     - 0.39 GB
   * - device memory unit testbench, ``dv/unit/devmem/run.sh``
     - 394 s
     - 0.51 GB
   * - common cells, ``dv/unit/common/run.sh``
     - 288 s
     - 0.31 GB
   * - maintenance sequencer, ``dv/unit/maint/run.sh``
     - 183 s
     - 0.45 GB
   * - walker unit testbench, ``dv/unit/pf_walker/run.sh``
     - 244 s
     - 0.35 GB
   * - stride unit testbench, two of its three builds, ``dv/unit/pf_stride/run.sh``
     - 183 s
     - 0.46 GB
   * - port unit testbench, ``dv/unit/port/run.sh``
     - 161 s
     - 0.52 GB
   * - register block testbench, ``dv/unit/regs/run.sh``
     - 178 s
     - 0.43 GB
   * - host model self-test, ``dv/tb/host/selftest/run.sh``
     - 86 s
     - 0.65 GB
   * - device memory model self-test, ``dv/tb/devmem/selftest/run.sh``
     - 55 s
     - 0.55 GB
   * - ``make lint`` (``scripts/lint.sh``)
     - 246 s
     - 0.86 GB
   * - ``make elab`` (``scripts/elab.sh``)
     - 168 s
     - 1.37 GB
   * - ``make formal`` (``scripts/formal.sh``), 13 proofs, two jobs
     - 362 s
     - 0.11 GB
   * - ``verilator_coverage --write`` of the 62 ``h_small`` data files
     - 2.4 s
     - 0.01 GB

The ``h_large`` sample holds its random suites and measurement, smoke and the
first 18 of its directed tests, of which dir_rmw_evict took 195 s,
dir_atomic_contention 191 s and dir_scrub_evict 132 s. At ``h_small`` none of
its 62 tests took 10 s. Not timed were the builds of ``d_small``,
``d_default``, ``h_m8`` and ``h_b8m8`` and of ``h_b8p8m8`` at ``-O1``, the
other tests of ``h_default``, ``h_large`` and ``d_large``, every test of
``d_small``, ``d_default``, ``h_m8`` and ``h_b8m8``, the default build of the
stride unit testbench (its figure covers the two other builds and their
tests), ``make mutants``, ``make coverage`` over the data of a whole run, and
the compile of a large corner in four groups, which ``make test`` uses on
eight cores.

``.ci/run`` was run once as a whole before its compiles and runs asked the
gate for cores, from a clean clone with an empty home folder, on this machine
while other test builds ran beside it. It took 2,630 s and 239 CPU minutes.
``make test`` took 2,098 s, with ``make lint`` (240 s), ``make elab`` (351 s)
and ``make formal`` (202 s) beside it, and ``make mutants`` 532 s after it.
The tree has changed since by a checker connection and one bank change.

``.ci/run`` was then run once as a whole on the tree before the list
changes, from a clean clone with an empty home folder, on this machine with
nothing else building. It passed in 2,674 s of wall time (44.6 minutes) and
used 291 CPU minutes (279.7 user, 11.4 system).

.. list-table:: One whole ``.ci/run`` (eight cores, 23 GB)
   :header-rows: 1
   :widths: 30 20 20 30

   * - Target
     - Wall time
     - CPU time
     - Result
   * - ``make test``
     - 2,569 s
     - 14,324 s
     - every runner passed, 2 known failures
   * - ``make lint``
     - 1,403 s
     - 296 s
     - clean, beside ``make test``
   * - ``make elab``
     - 1,768 s
     - 147 s
     - clean, beside ``make test``
   * - ``make formal``
     - 1,916 s
     - 394 s
     - 22 proofs, beside ``make test``
   * - ``make mutants``
     - 487 s
     - 2,254 s
     - 21 killed, 2 waived, beside the tail of ``make test``
   * - ``make coverage``
     - 44 s
     - 43 s
     - passed, 132 of 134 points hit, 2 known misses

The runners of ``make test`` all started at once and shared the cores through
the gate, so every runner took most of the run: the 8-MSHR and 8-bank corners
about 1,430 to 1,640 s, the unit testbenches 1,410 to 1,740 s and the bank
testbench 2,568 s, the last to finish. Lint, elab and formal passed the same
gate for their cores, so their wall times include that wait and say little
about their own length. On two cores the same 291 CPU minutes would take
about 2.4 hours, past the 120-minute limit, which led to the lists of this
page.
