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
     - ``DEVICE_MEM=1`` stops elaboration with an error message. The device
       memory master, the bias table and its cache, the flip sequencer and host
       requests to device memory are not built, and neither is the device-memory
       side of the home model. Lint and elab of the D build cannot run until it
       exists.
   * - stride prefetchers and pointer walkers
     - Not built. Well-formed hints are answered OKAY and dropped without being
       counted. PF_CTRL, PF_DISTANCE and the prefetch counters (0x220 to 0x238)
       answer PSLVERR. The bank answers PREFETCH and PROBE requests with SLVERR
       and sends no training events.
   * - maintenance operations
     - Not built. MAINT_* answers PSLVERR, the bank answers CLEAN, INV and
       CLEAN_INV requests with SLVERR and never sends WbClean. IRQ_STATUS bits 0
       and 2 never set.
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
     - Missed. ``scripts/synth.sh h_default SYNTH_MEMORY_MAX_BITS=32768`` (the
       override is needed, see the next row) gave a worst setup slack of
       -1,369.7 ps with 56,492 of 295,874 endpoints failing, on the RTL before
       the bank and port timing passes. The worst paths run from the bank's S3
       kill decision into S0 and the wait list, from a fill install into the
       lookup stages, and from a port response into the port's acceptance logic
       (``doc/synthesis.rst``). This is the first attempt at the clock.
   * - ``make synth``
     - Stopped at the flow's memory check on two bank queues
       (``sea_bank_merge_fifo``, 10 x 525 and 8 x 519 bits). The bank now sends
       beats from RAM-backed response and snoop answer queues instead, but
       ``make synth`` has not been run on it, because the port, crossbar and host
       agent do not yet match the bank's beat-wide interfaces.
   * - bank cell budget
     - ``sea_bank`` at most 80,000 cells is not met by the reworked bank on
       estimate and has not been measured with ``make synth``. Most of its
       cells are the wait buffer's request headers, owner lists and replay
       ring, and the fill buffer's per-entry state, which are in flops.
   * - bank timing
     - Not measured after the rework.
   * - bank throughput after the rework
     - The hit rate, streaming and MSHR reuse targets have not been measured on
       the reworked bank, because the top-level tests need the matching port
       and host agent.
   * - area
     - The default H build synthesizes to 1.86 million standard cells, most of
       them flops in the bank and port queues that carry whole lines. The
       64 KiB two-bank build is about 0.9 million cells.
   * - ``make pnr``
     - Not run. The layout build is far above the 40,000 cells that one layout
       run handles on this machine, and no unit-by-unit split has been chosen.
       Fast-corner timing and gate-level simulation are therefore not run.
   * - snoop bound, largest corner
     - ``dir_rmw_evict`` at h_large answers one SnpShared 41 cycles after its
       arrival, behind 14 other data-carrying answers (bound 40).
   * - ``make coverage``, ``make formal``
     - Not written. Line, branch and cover-point coverage is not measured and no
       SymbiYosys proof has been run.
   * - ``make mutants``
     - The table of 30 deliberate test bugs was drawn and committed before any
       run (``dv/mutants/``). One run of all 30 rows on the tree of that commit
       (``scripts/mutants.py run``) killed 15 (the common, host and most bank
       rows). Twelve survived: six port rows against ``rnd_coherence`` at the
       smallest corner (M02 to M04, M07 to M09), four bank rows against the bank
       unit tests (M12, M15, M18, M20) and the two event-counter rows (M29, M30),
       which no test reads. Three had no verdict because their test failed
       without a mutant at that commit (M05, M06, M28). Each survivor needs a
       new test or an equivalence proof. ``make mutants`` runs in CI for the
       common and host rows only. The bank, port, xbar and regs rows join it
       once their survivors are killed, because until then they would fail it.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Reason
   * - ``dir_rmw_evict``, h_large
     - The 41-cycle snoop answer above.
   * - ``dir_axi_bursts``, h_large and h_default
     - In the final read-back the second agent's loads send 35 SnpShared to
       lines the bursts left modified. Three snoops to bank 0 (lines 0x4082c0,
       0x4083c0 and 0x408540 at seed 1) are answered 42 to 50 cycles after
       arrival at h_large and 42 to 46 at h_default (bound 40). ``dir_snoop_dirty_burst`` keeps
       every snoop credit busy on modified lines of one bank at the same
       corner and stays at 28 cycles, so the burst shape that reaches 50 is not
       yet understood.
   * - ``rnd_reset``, h_small seed 8
     - A writeback after two resets 16 cycles apart carries data that no write
       explains (not yet diagnosed).
   * - ``dir_read_pass``, every corner
     - Reads of other lines with other IDs wait until the data of an earlier
       write to another line of the same port arrives, because the port holds
       every later read behind a read held for an overlapping write (the port
       order hold under Known weaknesses).

Planned tests not written
-------------------------

The verification plan (``doc/verification.rst``) names these tests, which do not
exist yet. The H-build ones are ``dir_write_merge``,
``dir_hints``, ``dir_error_log``, ``dir_retry`` and
``dir_upgrade_invalidated`` as directed top-level tests, ``rnd_stress`` and
``rnd_ecc``. ``dir_axi_bursts`` does not yet drive one snapshot per line,
per-ID order or different IDs out of order. The others wait for their features:
``dir_maint_range``, ``dir_maint_setway``, ``rnd_maint`` and ``rnd_flush_atomics``
for maintenance, ``dir_prefetch_store_snoop``, ``dir_walker_bounds``,
``dir_stride_engine`` and ``perf_prefetch`` for the prefetchers, and
``dir_host_bias_grant``, ``dir_flip_device_recall``, ``dir_flip_host_misses``,
``dir_flip_parking``, ``dir_victim_hostwr``, ``dir_devmem_errors``, ``rnd_bias`` and
``perf_flip_bound`` for the D build. The coverage collector is not written, so no
cover point is collected.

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
   * - port store offer
     - Each port has one store offer register for all its bank queues. While it
       holds a store for a bank that is full, stores at the heads of the
       port's other bank queues wait, so one full bank slows that port's
       stores to every bank. Seen in a state dump of ``rnd_coherence`` at
       h_b8p8m8, where it delayed but did not stop the port.
   * - read hold queue
     - Two entries. A third held read waits at the head of the read pipe and
       holds the reads behind it.
   * - wait data stored twice
     - S0 and the fill path read the wait buffer in one cycle, so its data has
       two copies (28 register-file macros a bank).
   * - malformed burst list
     - The ports answer SLVERR to AxSIZE above 5 and to AxBURST 3, which the
       specification's list of malformed bursts does not name.
   * - protocol models
     - The message model leaves out credits, LinkReset, poison and timing; the
       pipeline model runs with at most two requests in flight. Progress is
       checked by draining, which finds deadlocks but not livelocks
       (``model/README.rst``).
