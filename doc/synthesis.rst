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
``syn/macros.txt``, or with ``syn/macros.<build>.txt`` where a build has its own
list. After synthesis it compares the macros in the netlist with the same list.
A difference in either stops the run. ``syn/macros.f`` lists the simulation
models of the macros for gate-level simulation. ``fakeram7_2048x39`` holds the
data array word columns, ``fakeregfile_128x64`` the tag copies and PLRU, and
``fakeregfile_64x64`` the wait, fill, victim, response and snoop-answer data,
the port line buffers and the read reorder buffer. ``fakeregfile_32x46`` holds
each port's read slot fields and store table, and at ``h_default`` the bank's
wait-buffer request fields. The layout build keeps the bank's fields in flops
and has its own list, which names ``fakeregfile_32x46`` for the ports.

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

``make synth`` runs to a netlist at ``h_default`` with the flow's memory limit
unchanged. The figures below come from ``make synth`` on the tree before the
bank's line operations, prefetch and device memory paths were added, so they
show the H build's datapath and pipeline without those hooks. The tree with
them has not been synthesized (see ``doc/known_issues.rst``). The layout
build's figure comes from ``scripts/synth.sh h_pnr`` on an earlier tree of the
same datapath.

Cells and area
~~~~~~~~~~~~~~

Standard cells and macros are counted apart. Area is the Liberty cell area.
Logic that the flow flattened into the top (the reset stretcher and glue) is
counted under top level.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells each
     - Budget each
     - Macros each
     - Cell area, all (um²)
   * - ``sea_bank``
     - 4
     - 150,955
     - 80,000
     - 94
     - 75,113.9
   * - ``sea_port``
     - 4
     - 53,829
     - 40,000
     - 14
     - 28,575.0
   * - ``sea_xbar``
     - 1
     - 17,703
     - 20,000
     - 0
     - 1,904.1
   * - ``sea_host_agent``
     - 1
     - 12,913
     - 30,000
     - 0
     - 1,787.3
   * - ``sea_regs``
     - 1
     - 5,744
     - 6,000
     - 0
     - 795.4
   * - top level
     -
     - 938
     -
     -
     - 84.0
   * - total
     -
     - 856,433
     -
     - 432
     - 108,259.8

The netlist holds 64 ``fakeram7_2048x39``, 136 ``fakeregfile_128x64``,
8 ``fakeregfile_32x46`` and 224 ``fakeregfile_64x64`` (304,100.3 um² of macro
area). The bank and the port exceed their budgets. Most of the bank's cells are
the fill buffer's per-entry state and the wait buffer's lists and replay ring,
which are still in flops, and most of the port's are its order tables and
reorder buffer state.

The 64 KiB two-bank layout build (``h_pnr``) gives 330,727 cells: 108,382 a
bank, about 46,560 a port, 5,922 in the crossbar, 8,973 in the host agent and 5,119
in the registers, with 160 macros. The first H build gave 1.86 million cells at
``h_default`` and about 0.9 million at ``h_pnr``.

Timing
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Worst setup slack
     - −1,037.4 ps
   * - Total negative setup slack
     - −10,816,484.1 ps
   * - Failing endpoints
     - 30,597 of 128,139
   * - Worst hold slack (ideal clock, before hold repair)
     - −29.7 ps

.. list-table::
   :header-rows: 1

   * - Unit (endpoint)
     - Worst slack (ps)
     - Levels
     - Start
     - End
   * - ``sea_bank``
     - −1,037.0
     - 36
     - ``u_fill/active_index_q``
     - ``u_lookup/s3_entries``
   * - ``sea_bank``
     - −544.0
     - 54
     - ``u_victim/entry_valid``
     - ``u_wait/ring_q``
   * - ``sea_port``
     - −1,011.0
     - 54
     - ``u_enq`` per-bank queue head
     - ``u_wrob`` entry state
   * - ``sea_regs``
     - −66.4
     - 29
     - bank ``u_fill/active_index_q``
     - ``u_regs/inject``
   * - ``sea_host_agent``
     - 95.0
     - 6
     - ``rst_n``
     - ``u_snoop_buffer``
   * - ``sea_xbar``
     - 200.3
     - 4
     - ``rst_n``
     - ``priority_mask``
   * - top level
     - −179.1
     - 3
     - ``rst_n``
     - ``apb_pready``

The worst bank paths run from the fill path's active entry, through the data
array's fill slot decision, into the S2 hold and S3 registers of ``u_lookup``,
and the injection path into the registers starts there too. The worst port paths
run from the head of a per-bank queue through the store offer and the enqueue
stage into the write reorder buffer and the AW split stage. The top-level path
from ``rst_n`` to ``apb_pready`` is the gate that keeps the APB port not ready
in the cycle reset is asserted, and the raw ``rst_n`` net is unbuffered before
placement.

Stride unit
-----------

``sea_pf_stride`` is not yet instantiated in ``sea_top``, so it is synthesized
alone at the largest build (``h_large``: 32 engines, 8 banks) by
``make synth-stride``, which runs
``scripts/synth.sh --unit pf_stride h_large SYNTH_MEMORY_MAX_BITS=8192``. The
unit sits in a wrapper with flat ports (``syn/units/sea_pf_stride_syn.sv``) that
synchronizes reset the way the top level does, and it is timed with the same
constraints as the top level, so every unit port carries 30% of the cycle
outside. The engine table (32 entries of 190 bits) is written at one index, and
the state, stream and stride of every entry are read in the same cycle, so the
table is kept in flops. Yosys infers it as one 6,080-bit memory, above the
flow's 4,096-bit limit, so the run raises the limit for this unit only and the
table is mapped to flops. Reports
are in ``build/synth/pf_stride_h_large_custom/``.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Standard cells
     - 74,002 (9,866.9 um²), no macro
   * - Worst setup slack
     - +193.4 ps, 0 of 12,150 endpoints failing
   * - Worst path
     - ``ctrl_fields`` bit 175 (``stride_en``) to the issue stage's
       ``u_issue/i2_bank``, 23 levels, 1,046 ps after the 562.8 ps input delay
   * - Worst register-to-register slack
     - +361.5 ps, ``t2_index`` to ``u_issue/issue_line``, 31 cells
   * - Worst hold slack (ideal clock, before hold repair)
     - −35.6 ps

The unit meets 533 MHz at the slow corner after synthesis, with an ideal clock
and no wires. At the default 16 engines the table is 3,040 bits and passes the
flow's limit. A top-level synthesis of the largest build will stop on the
32-engine table until the limit is raised for it too.

Port unit
---------

``make synth-port`` runs ``scripts/synth.sh --unit port h_default``, which
synthesizes one ``sea_port`` at the default H build (four banks) in the wrapper
``syn/units/sea_port_syn.sv``. The wrapper has flat ports and synchronizes reset
the way the top level does, and the unit is timed with the same constraints as
the top level, so every unit port carries 30% of the cycle outside. The RAMs map
onto the macros that the wrappers choose, each of which must be in
``syn/macros.txt``. Reports are in ``build/synth/port_h_default/``. The flow
flattens the port's own glue (the answer register and the registered response
head) into the wrapper, so the port's cells are the wrapper total less the 51
cells that the wrapper alone has.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Figure
     - Before the rework
     - After the rework
   * - Standard cells, port
     - 54,665
     - 41,566 (budget 40,000)
   * - Macros
     - 14 ``fakeregfile_64x64``
     - 14 ``fakeregfile_64x64``, 2 ``fakeregfile_32x46``
   * - Worst setup slack
     - −728.1 ps, 4,453 of 12,804 endpoints failing
     - +185.0 ps, 0 of 10,868 endpoints failing
   * - Worst path
     - bank queue 3 head to the AW splitter's line register, 47 levels,
       2,442.8 ps
     - ``rsp_valid`` input to ``u_wrob/amo_value``, 19 levels, 1,069.2 ps
       after the 562.8 ps input delay
   * - Worst register-to-register path
     - the same
     - AW build register ``line_out`` to the AW splitter's offset register,
       38 levels, 1,519.9 ps, +194.2 ps
   * - Worst hold slack (ideal clock, before hold repair)
     - −38.2 ps
     - −40.2 ps

Before the rework the worst paths ran from a bank queue head through the store
read-ahead arbiter into the merge search, the enqueue decision, the line
builder's ready and the splitter, and on into the write reorder buffer's burst
table. The claim register, the booking register of the write reorder buffer,
the burst slot taken with the AW handshake and the splitter's page-local line
step cut them. The cells fell with the register files for the read slot fields
and the store table, the one-beat answer register, the byte-lane build register
and the hint descriptor read from the build register. Most of the remaining
cells are the bank queues, the read and write reorder state, the order tables,
the line build and W skid registers, and the buffers that carry the offer
register's line to the four bank queue heads.

Not run
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - ``make pnr``
     - not run. The layout build is 330,727 cells, past the 40,000 cells above
       which a block is placed and routed at reduced size or unit by unit, and
       no unit split has been chosen. ``scripts/pnr.sh`` stops at that cell
       count.
   * - Timing at the fast corner
     - runs only inside ``make pnr``
   * - Gate-level simulation of the netlist
     - not run
