Synthesis and timing
====================

The block is synthesized with the OpenROAD flow scripts on the ASAP7 platform
and timed with OpenSTA at the slow corner against one clock of 1,876 ps
(533 MHz). ``make synth`` runs ``scripts/synth.sh h_default``, which synthesizes
``sea_top`` at the default H build and writes its reports to
``build/synth/h_default/``. ``scripts/synth.sh`` takes any build named in
``scripts/corners.sh``, and flow variables given after the build name are passed
to the flow, in which case the reports go to ``build/synth/<build>_custom/`` and
the summary names the overrides.

Flow
----

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Setting
   * - Synthesis
     - OpenROAD flow scripts, Yosys 0.69 with the slang frontend, hierarchical
       synthesis (``SYNTH_HIERARCHICAL = 1``), ABC mapping by the flow
       (``SYNTH_ARGS = -noabc``, no adder map file), ``SEA_ASAP7_MACROS`` defined
   * - Place and route
     - OpenROAD 26Q2 through the same flow scripts (``make pnr``)
   * - Timing
     - OpenSTA 3.1.0 with ``syn/timing.tcl``, ideal clock, no wire load
   * - Libraries
     - ASAP7 RVT standard cells, slow corner (SS, 0.63 V, 100 C), NLDM, and the
       Liberty of every macro in ``syn/macros.txt``
   * - Macros
     - Read as blackboxes from their Liberty and LEF. The flow refuses any other
       memory above 4,096 bits.
   * - Reports
     - ``summary.txt`` (cells, area, macros, slack, worst paths per unit),
       ``timing.txt`` (full paths), ``paths.json`` and ``unit_paths.json``

Before the flow starts, the script elaborates the build with every ASAP7 macro
as a blackbox and compares the macros that the RAM wrappers choose with
``syn/macros.txt``. After synthesis it compares the macros in the netlist with
the same list. A difference in either stops the run. ``syn/macros.f`` lists the
simulation models of the same macros for gate-level simulation. Every build in
``scripts/corners.sh`` uses the same three macros, ``fakeram7_2048x39`` for the
data array word columns and ``fakeregfile_128x64`` and ``fakeregfile_64x64``
for the tag copies, the wait and fill buffers and the read reorder buffer.

Constraints
-----------

``syn/constraints.sdc`` is shared by synthesis and place and route.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constraint
     - Value
     - Applies to
   * - Clock period
     - 1,876 ps
     - ``clk``
   * - Clock uncertainty
     - 50 ps
     - setup and hold
   * - Input delay, maximum
     - 562.8 ps
     - every input except ``clk``
   * - Input delay, minimum
     - 20 ps
     - every input except ``clk``
   * - Output delay, maximum
     - 562.8 ps
     - every output
   * - Output delay, minimum
     - 20 ps
     - every output
   * - Input driver
     - ``BUFx2_ASAP7_75t_R``
     - every input except ``clk``
   * - Output load
     - 2 fF
     - every output

The maximum port delays give the logic outside 30% of the cycle on each side of
a port. Timing after synthesis excludes paths that start at the last flop of
``sea_rst_sync``, because the synchronized reset is one unbuffered net to every
reset flop until placement builds its tree. Place and route times these paths.

Builds
------

.. list-table::
   :header-rows: 1

   * - Build
     - CAPACITY
     - WAYS
     - BANKS
     - PORTS
     - MSHRS
     - STRIDE_ENGINES
     - WALKERS
     - DEVICE_MEM
   * - ``h_default``
     - 524288
     - 8
     - 4
     - 4
     - 96
     - 16
     - 4
     - 0
   * - ``h_pnr``
     - 65536
     - 4
     - 2
     - 2
     - 8
     - 4
     - 1
     - 0

Results
-------

``make synth`` stops in the flow's memory check. The following arrays are
inferred as memories outside the RAM wrappers and exceed 4,096 bits.

.. list-table::
   :header-rows: 1

   * - Module
     - Instance in each bank
     - Words x bits (``h_default``)
     - Bits
   * - ``sea_bank_merge_fifo``
     - ``u_rsp_fifo``
     - 10 x 525
     - 5,250
   * - ``sea_bank_merge_fifo``
     - ``u_snoop_fifo``
     - 8 x 519
     - 4,152

The figures below were measured with the limit raised, by
``scripts/synth.sh h_default SYNTH_MEMORY_MAX_BITS=32768``. The raised limit
maps these arrays to flops, so the cell counts of ``sea_bank`` include them.

Cells and area
~~~~~~~~~~~~~~

Standard cells and macros are counted apart. Area is the Liberty cell area.
Logic that the flow flattened into the top (the reset synchronizer and the
port's own glue around its kept submodules) is counted under top level.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Cell area (um²)
     - Macros
     - Macro area (um²)
   * - ``sea_bank``
     - 4
     - 1,211,106
     - 152,248.5
     - 304
     - 275,555.2
   * - ``sea_port``
     - 4
     - 506,160
     - 71,951.6
     - 32
     - 7,338.4
   * - ``sea_xbar``
     - 1
     - 109,445
     - 15,618.3
     - 0
     - 0
   * - ``sea_host_agent``
     - 1
     - 32,509
     - 4,361.5
     - 0
     - 0
   * - ``sea_regs``
     - 1
     - 3,837
     - 518.0
     - 0
     - 0
   * - top level
     -
     - 793
     - 59.1
     -
     -
   * - total
     -
     - 1,863,850
     - 244,757.1
     - 336
     - 282,893.6

The netlist holds 64 ``fakeram7_2048x39``, 128 ``fakeregfile_128x64`` and
144 ``fakeregfile_64x64``.

Timing
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Worst setup slack
     - −1,369.7 ps
   * - Total negative setup slack
     - −13,124,194.1 ps
   * - Failing endpoints
     - 56,492 of 295,874
   * - Worst hold slack (ideal clock, before hold repair)
     - −42.1 ps

.. list-table::
   :header-rows: 1

   * - Unit (endpoint)
     - Endpoints
     - Failing
     - Worst slack (ps)
   * - ``sea_bank``
     - 179,346
     - 29,511
     - −1,370.0
   * - ``sea_port``
     - 91,386
     - 26,979
     - −403.4
   * - ``sea_xbar``
     - 18,508
     - 0
     - 169.9
   * - ``sea_host_agent``
     - 4,548
     - 0
     - 206.0
   * - ``sea_regs``
     - 593
     - 1
     - −26.1
   * - top level and outputs
     - 1,493
     - 1
     - −158.9

The ten worst paths below are taken one per register, bus bits together. Levels
count the cells between the launching and the capturing flop or macro pin, and
the delay runs from the launching flop's output to the capturing pin.

.. list-table::
   :header-rows: 1

   * - Slack (ps)
     - Levels
     - Delay (ps)
     - Start
     - End
   * - −1,370.0
     - 59
     - 3,012.0
     - ``g_bank[2].u_bank/u_lookup/s3_op``
     - ``g_bank[2].u_bank/u_wait/u_fill_ram`` read address
   * - −1,134.0
     - 36
     - 2,836.3
     - ``g_bank[1].u_bank/u_fill/active_index_q``
     - ``g_bank[1].u_bank/u_lookup/s3_entries``
   * - −1,119.0
     - 35
     - 2,831.3
     - ``g_bank[1].u_bank/u_fill/active_index_q``
     - ``g_bank[1].u_bank/u_lookup/s2_hold_q``
   * - −1,109.0
     - 37
     - 2,818.8
     - ``g_bank[3].u_bank/u_fill/active_index_q``
     - ``g_bank[3].u_bank/u_lookup/s3_error``
   * - −1,087.0
     - 36
     - 2,790.7
     - ``g_bank[0].u_bank/u_fill/active_index_q``
     - ``g_bank[0].u_bank/u_lookup/s3_hits``
   * - −1,055.0
     - 61
     - 2,740.0
     - ``g_bank[2].u_bank/u_lookup/s3_op``
     - ``g_bank[2].u_bank/u_wait/next_q``
   * - −997.5
     - 62
     - 2,686.1
     - ``g_bank[1].u_bank/u_lookup/s3_op``
     - ``g_bank[1].u_bank/u_wait/ring_q``
   * - −983.3
     - 59
     - 2,672.1
     - ``g_bank[1].u_bank/u_lookup/s3_op``
     - ``g_bank[1].u_bank/u_wait/tail_q``
   * - −916.1
     - 58
     - 2,590.0
     - ``g_bank[2].u_bank/u_lookup/s3_op``
     - ``g_bank[2].u_bank/u_wait/owner_nonempty``
   * - −717.7
     - 57
     - 2,396.1
     - ``g_bank[1].u_bank/u_lookup/s3_op``
     - ``g_bank[1].u_bank/u_wait/ring_count_q``

The worst bank paths run in one cycle from the S3 request (``s3_op``) through
the S3 decision and kill, the S0 grant and the wait-list update into the wait
buffer's pointers and the read address of its RAM. The next group runs from the
fill buffer's active entry into the S2 and S3 registers of ``u_lookup``. The
worst port paths run from the head of the port's response queue in the crossbar
through the reorder buffers and the enqueue stage back into the write reorder
buffer. The failing top-level path is a combinational path from ``rst_n`` to
``apb_pready``.

Not run
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - ``make synth`` to a netlist at ``h_default``
     - stops at the memory check above
   * - ``make pnr``
     - not run. The flow's synthesis of the ``h_pnr`` build with
       ``syn/pnr/config.mk`` and the memory limit raised gave 915,657 cells,
       past the 40,000 cells above which a block is placed and routed at
       reduced size or unit by unit. ``scripts/pnr.sh`` stops at the memory
       check and at that cell count.
   * - Timing at the fast corner
     - runs only inside ``make pnr``
   * - Gate-level simulation of the netlist
     - not run
