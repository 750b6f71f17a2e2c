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
     - 562.8 ps (crossbar ports of the bank and the port: 1,313.2 ps)
     - every input except ``clk``
   * - Input delay, minimum
     - 20 ps
     - every input except ``clk``
   * - Output delay, maximum
     - 562.8 ps (crossbar ports of the bank and the port: 1,313.2 ps)
     - every output
   * - Output delay, minimum
     - 20 ps
     - every output
   * - Port delay reference
     - clock pin of ``u_rst_sync`` flop ``stages[0]``
     - every port delay
   * - Input driver
     - ``BUFx2_ASAP7_75t_R``
     - every input except ``clk``
   * - Output load
     - 2 fF
     - every output

The maximum port delays give the logic outside 30% of the cycle on each side of
a port. This is a budget, not a measured share. It holds where the unit across
the port has a flop behind at most a decode, as the architecture places unit
boundaries, and not on every port, so the layout sign-off also times the whole
build (Layout). Every port delay is referred to the clock pin of the first flop of the
reset synchronizer, which every unit wrapper and ``sea_top`` hold. Before clock
tree synthesis the clock is ideal and this is the clock edge itself. After it,
with propagated clocks, a port delay counts from the clock arrival that the
unit's own flops see, as the launching and capturing flops of a neighbouring
unit would. An input that reaches a flop through little logic then no longer
fails hold by the clock tree's insertion delay.

The crossbar and the bank's decision are combinational, and the logic on
either side of them is more than a flop and a decode. ``make synth`` at
``h_default`` measured −118.7 ps on 33 levels from the bank's wait-buffer
allocation register through the crossbar into the port's store offer, and
``make synth-bank`` −121.0 ps on 42 levels from a fill entry's valid flag
through the decision's kill into the move from S2 to S3. The cycle is therefore
shared along these paths, and each unit is given outside a port what the others
on the path keep:

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Unit
     - Keeps
     - Basis
   * - ``sea_xbar``
     - 40%
     - longest path alone 577.8 ps (``scripts/synth.sh --unit xbar
       h_default``), +122.6 ps with these budgets
   * - ``sea_bank_decide``
     - 40%
     - longest path alone 630.8 ps (``scripts/synth.sh --unit bank_decide
       h_default``), +69.6 ps with these budgets
   * - logic on either side of them
     - 30% each
     - the default budget

Both units therefore take the default port delays. The bank and the port keep
30% at their crossbar ports and are given the other 70% there in ``make
synth-bank`` and ``make synth-port``. The logic around the decision is the
bank's own and is timed whole only in ``make synth-bank`` and in the whole
build. The bank and port figures under Results, Bank unit and Port unit were
measured with the 30% budget on every port, and the ``d_pnr`` unit figures
under Layout results with the earlier 20% and 10% budgets of the crossbar and
the decision.

Timing after synthesis excludes paths that start at the last flop of
``sea_rst_sync``, because the synchronized reset is one unbuffered net to every
reset flop until placement builds its tree. The ``rst_n`` input reaches the
same net through the gate that starts reset at the next edge, so its paths into
flops are given three cycles, and every flop it feeds stays a timed endpoint
(``check_setup`` finds none unconstrained). Its paths to the output ports (the
AXI readies) keep one cycle. A shorter reset is still taken, because the
synchronizer's flops hold the net low for the following cycles. Place and
route times the buffered reset net.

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
   * - ``d_pnr``
     - 65536
     - 4
     - 2
     - 2
     - 8
     - 4
     - 1
     - 1

Results
-------

``make synth`` runs to a netlist at ``h_default`` with the flow's memory limit
unchanged, with every unit in the tree: the banks with their line operations,
prefetch intake and device memory paths, the stride engines, the walkers and
the maintenance sequencer. The figures below come from one ``make synth`` run on a copy of the tree with
the tag repair of every way of a set in one pass, the device window's end held
in the registers and 32 write bursts a port, before the round-robin re-entry,
the spare victim entry, the device memory stage hold, the per-entry late
prefetch count and the maintenance turn of the operation arbiter. The run took 41 minutes on a
machine with seven other builds running, and its synthesis step took 36 minutes
and peaked at 3.4 GB.
The default D build has not been through ``make synth``.

Cells and area
~~~~~~~~~~~~~~

Standard cells and macros are counted apart. Area is the Liberty cell area.
Logic that the flow flattened into the top (the reset stretcher and glue) is
counted under top level.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells, all instances
     - Budget each
     - Macros, all instances
     - Cell area, all (um²)
   * - ``sea_bank``
     - 4
     - 831,027 (about 207,800 each)
     - 80,000
     - 376
     - 103,248.1
   * - ``sea_port``
     - 4
     - 183,233 (about 45,800 each)
     - 40,000
     - 64
     - 24,379.1
   * - ``sea_xbar``
     - 1
     - 17,851
     - 20,000
     - 0
     - 1,896.6
   * - ``sea_host_agent``
     - 1
     - 13,087
     - 30,000
     - 0
     - 1,801.7
   * - ``sea_regs``
     - 1
     - 6,781
     - 6,000
     - 0
     - 914.6
   * - ``sea_maint``
     - 1
     - 4,600
     - none given
     - 0
     - 564.0
   * - ``sea_pf_stride``
     - 1
     - 42,977
     - none given
     - 0
     - 5,669.3
   * - ``sea_pf_walker``
     - 1
     - 122,767
     - none given
     - 0
     - 17,223.6
   * - top level
     -
     - 7,375
     -
     -
     - 953.9
   * - total
     -
     - 1,229,698
     -
     - 440
     - 156,650.8

The netlist holds 64 ``fakeram7_2048x39``, 136 ``fakeregfile_128x64``,
16 ``fakeregfile_32x46`` and 224 ``fakeregfile_64x64`` (304,759.6 um² of macro
area). The bank, the port and the registers exceed their budgets. The registers
grew with the error log's counts of further errors and the device window's end. The walker's cells are mostly its frontier and hint
queue, held in flops for every walker.

The bank's cells by submodule, from the netlist of the run before (bank 0, on
the tree before S3's output register; the modules the
flow flattened into ``sea_bank`` itself, such as the arbiter, re-entry and
sweep, make up the rest):

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Submodule
     - Cells
     - Holds
   * - ``sea_fill_buf``
     - 35,568
     - fill entry state in flops, the fill path and its ALU (4,606)
   * - ``sea_bank_data``
     - 33,645
     - data stages, SECDED, the S6 ALU (4,606), array wrapper (2,664)
   * - ``sea_wait_buf``
     - 31,901
     - wait lists and replay ring in flops
   * - ``sea_bank_lookup``
     - 25,578
     - tag pipeline S1 and S2, tag copies (4,209), SECDED checks
   * - ``sea_bank_pf``
     - 14,062
     - prefetch and probe intake, answers, latency average
   * - ``sea_mshr_slice``
     - 11,499
     - MSHR state and link requests
   * - ``sea_bank_outq``
     - 11,290
     - response, snoop answer, request and error queues
   * - ``sea_victim_buf``
     - 10,872
     - victim entries
   * - ``sea_bank_decide``
     - 4,031
     - S3 decision
   * - ``sea_bank_ops``
     - 2,129
     - line operation intake
   * - ``sea_bank_replay``
     - 743
     - replay ring control

The cells a bank saves so far come from holding line data once, from queues
that carry indices, and from the wait buffer's request fields in a register
file at ``h_default``. No further change aimed at the 80,000-cell budget has
been made. Most of what remains is the fill and wait buffers' per-entry fields,
which their writers (link ingress, the fill path) or their matched readers keep
in flops by the architecture's rule, and the two ALUs.

Timing
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - ``make synth``
   * - Worst setup slack
     - −474.9 ps
   * - Total negative setup slack
     - −499,830.3 ps
   * - Failing endpoints
     - 2,541 of 184,576
   * - Worst hold slack (ideal clock, before hold repair)
     - −38.2 ps

.. list-table::
   :header-rows: 1

   * - Unit (endpoint)
     - Worst slack (ps)
     - Levels
     - Start
     - End
   * - ``sea_bank``
     - −474.9
     - 48
     - S0's held op (``u_arb.held_valid``)
     - ``u_wait/next_q``, ``tail_q``, ``ring_q``, ``owner_nonempty``
   * - ``sea_bank``
     - −255.8
     - 40
     - fill path's active entry (``u_fill/active_index_q``)
     - wait buffer RAM read address
   * - ``sea_bank``
     - −216.9
     - 46
     - victim entry valid (``u_victim/entry_valid``)
     - victim drain choice (``u_victim/drain_q``)
   * - ``sea_bank``
     - −108.6
     - 38
     - fill entry valid
     - fill install set (``u_fill/install_set``)
   * - ``sea_port``
     - −131.1
     - 30
     - bank ``u_wait/alloc_q``
     - ``u_enq`` store offer (``offer_txn``, ``offer_bank``)
   * - ``sea_maint``
     - +293.8
     - 22
     - ``apb_paddr``
     - bank operation register
   * - ``sea_pf_walker``
     - +349.2
     - 31
     - hint queue
     - frontier
   * - ``sea_pf_stride``
     - +379.2
     - 30
     - ``t2_index``
     - issue line
   * - ``sea_xbar``
     - +509.7
     - 24
     - bank ``u_wait/alloc_q``
     - bank arbiter priority mask
   * - ``sea_regs``
     - +689.7
     - 12
     - ``apb_paddr``
     - prefetch reserve register
   * - ``sea_host_agent``
     - +875.8
     - 19
     - bank snoop queue count
     - snoop buffer
   * - top level
     - +516.5
     - 4
     - ``rst_n``
     - ``s_axi_awready``

Of the 2,541 failing endpoints, 2,523 are in the banks and 18 in the ports.
The bank's worst paths run from S0's held op through the S0 pick into the
wait-list pointer update, from the fill path's active entry into the wait
buffer's read address, and from the victim and fill entry flags into registered
choices. The ports fail on the path from a bank's wait buffer allocation
register through the crossbar's grant into the port's store offer register,
which passed with +66.6 ps on the tree before and is a cross-unit path that no
unit run times. The stride unit, the walker, the maintenance sequencer, the
registers, the crossbar and the host agent meet the clock in the whole tree.
The five worst hold endpoints, against an ideal clock before any hold repair,
are the reset synchronizer's first two flops fed by ``rst_n`` (−38.2 and
−10.9 ps) and flops that an input port reaches through little logic
(``apb_pwrite``, ``s_axi_rready``, −6.9 ps and less).

Stride unit
-----------

``make synth-stride`` synthesizes ``sea_pf_stride`` alone at the largest build
(``h_large``: 32 engines, 8 banks) with ``scripts/synth.sh --unit pf_stride
h_large``, with the flow's memory limit unchanged. The unit sits in a wrapper
with flat ports (``syn/units/sea_pf_stride_syn.sv``) that synchronizes reset
the way the top level does, and it is timed with the same constraints as the
top level, so every unit port carries 30% of the cycle outside. The engine table
(32 entries of 190 bits) is written at one index, and the state, stream and
stride of every entry are read in the same cycle, so each engine is its own
register and the flow never takes the table for a memory. Reports are in
``build/synth/pf_stride_h_large/``.

The figures below come from ``make synth-stride`` on the current tree, with
the constraint file described under Constraints. The stride unit testbench
(``dv/unit/pf_stride/run.sh``) passed all 64 of its runs at the smallest,
default and largest corners on the same tree.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Standard cells
     - 79,869 (10,378.0 um²), no macro
   * - Worst setup slack
     - +176.1 ps
   * - Total negative setup slack
     - 0 ps
   * - Failing endpoints
     - 0 of 12,148
   * - Worst path
     - ``ctrl_fields`` bit 175 (``stride_en``) to the issue stage's
       ``u_issue/i2_bank``, 24 levels, 1,063.2 ps after the input delay
   * - Worst hold slack (ideal clock, before hold repair)
     - −35.6 ps
   * - Memories the flow inferred
     - 11 of 4,000 bits in all, the largest 1,344 bits (the issue stage's
       next lines); the engine table is not among them

The flow's memory report (``mem.json`` read by the flow's ``mem_dump.py``)
lists the arrays read at one index: the per-engine access interval
(32 by 20 bits), the issue stage's next lines and slots, and the training
queues. Each is under the 4,096-bit limit, and the flow maps it onto flops. The
unit meets 533 MHz at the slow corner after synthesis, with an ideal clock and
no wires.

Layout
------

``make pnr`` runs ``scripts/pnr.sh``, which places and routes the 64 KiB
two-bank D build (``d_pnr``) with the OpenROAD flow, so the device memory path
and the bias unit are placed with the rest. Its sizes are reduced from the
interface specification's layout corner (4 ways, 2 ports, 8 MSHRs, 4 engines
and 1 walker for 8, 4, 96, 16 and 4) for cell count: with the corner's engines
and walkers the stride unit (42,696 cells) and the walker (123,436) are each
past 40,000 cells whole, and a bank would hold 48 MSHRs, twice the 24 of
``h_default``, where its fill and wait buffers alone have 35,568 and 31,901
cells (``make synth``). The reduced build is still far past the 40,000 cells
above which a block is taken unit by unit, so ``make pnr`` takes it unit by
unit. Every unit is synthesized alone at the ``d_pnr`` parameters through a
wrapper with flat ports (``syn/units/<module>_syn.sv``) that synchronizes reset
as ``sea_top`` does. A wrapper turns each interface of its module into ports
named after the interface and the signal (``bank_rd_valid``), and derives the
module's parameters from the build's as ``sea_bank`` and ``sea_port`` do. The
registers wrapper holds ``sea_maint`` too, and the host agent wrapper brings out
its device memory side. Every unit uses the one configuration
``syn/pnr/config.mk`` and the one constraint file ``syn/constraints.sdc``.
``syn/pnr/units.txt`` names each unit's module, the unit it belongs to and the
macros it must hold. ``scripts/pnr.sh xbar regs`` takes only the units named.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Unit
     - Taken as
     - Macros
   * - ``sea_xbar``, ``sea_regs`` with ``sea_maint``, ``sea_host_agent``,
       ``sea_pf_stride``, ``sea_pf_walker``
     - whole
     - none
   * - ``sea_devmem``
     - ``sea_devmem_read``, ``sea_devmem_write``, ``sea_devmem_host``
     - 10 ``fakeregfile_64x64`` (``sea_devmem_write``)
   * - ``sea_bias``
     - whole
     - ``fakeram7_256x256``, ``fakeram_256x64``
   * - ``sea_port``
     - ``sea_port_ar``, ``sea_port_aw``, ``sea_port_order``,
       ``sea_port_enq``, ``sea_port_rrob``, ``sea_port_wrob``
     - 10 ``fakeregfile_64x64`` (``sea_port_enq``), 4 ``fakeregfile_64x64``
       and 1 ``fakeregfile_32x46`` (``sea_port_rrob``), 1 ``fakeregfile_32x46``
       (``sea_port_wrob``)
   * - ``sea_bank``
     - ``sea_bank_lookup`` and ``sea_bank_decide`` (lookup and decision),
       ``sea_bank_data`` (data stages), ``sea_fill_buf``, ``sea_wait_buf``,
       ``sea_victim_buf``, ``sea_mshr_slice``
     - 8 ``fakeregfile_128x64`` (lookup), 16 ``fakeram7_2048x39`` (data
       stages), 8, 10 and 8 ``fakeregfile_64x64`` (fill, wait and victim
       buffers)

The port and the bank are past 40,000 cells at this size (47,690 and 122,966 in
the H layout build), and so is the device memory path (126,454), so they are
taken as the modules listed. Their own glue is not placed: the bank's arbitration, re-entry, replay ring, line operations,
prefetch intake, output, response and snoop queues and sweep, and the port's
answer queue and the logic of ``sea_port`` itself, and the logic of
``sea_devmem`` itself. Those parts hold 32 of the build's 122
``fakeregfile_64x64``.

``syn/macros.d_pnr.txt`` lists the build's macros. ``scripts/synth.sh d_pnr``
compares it with the macros that the RAM wrappers choose when the whole build is
elaborated, and with the synthesized netlist. ``scripts/pnr.sh`` checks that the
macros of ``syn/pnr/units.txt`` together are that list, and that each unit's
netlist holds exactly the macros of its row.

A unit alone has far more ports for its area than a block has. The pin layers
take about ten pins a micron of die edge, so ``scripts/pnr.sh`` lowers the core
utilization of such a unit below the configured 40% until the die edge gives
every pin 0.125 um.

Every unit must meet these checks, and a check whose report, section or figure
is missing fails the unit:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Source
   * - Every signal net routed
     - ``syn/pnr/check.tcl`` on the final database
   * - No router DRC violation
     - the detailed router's violation count in its metrics
       (``5_2_route.json``)
   * - Setup and hold slack of at least 0 ps at WC and BC
     - OpenSTA in ``syn/pnr/check.tcl`` on the final database with the
       extracted parasitics (``6_final.spef``) and propagated clocks, with at
       least one timed endpoint
   * - At most 40,000 cells
     - the synthesized netlist
   * - Control outputs known after reset
     - ``scripts/gate.sh``: the synthesized netlist in Icarus with the ASAP7
       RVT cell models and the macro models of ``syn/macros.f``, from X,
       every input low, reset held eight cycles, and the outputs checked in the
       last reset cycle and the 32 cycles after. The control outputs of each
       unit are listed in ``syn/pnr/control_outputs.txt``. A listed output
       that the netlist lacks fails the check, and an unknown data output is
       counted in ``gate.log`` and does not fail it.

Reports are in ``build/pnr/<unit>/`` (``signoff.txt``, ``figures.txt``,
``gate.log``) and the table of all units in ``build/pnr/summary.txt``.

The unit runs time neither the paths between units nor the glue of the bank,
the port and the device memory path, which is not placed. After the units,
``scripts/pnr.sh`` therefore takes a step ``top`` (``scripts/pnr.sh top`` alone):
it times the whole ``d_pnr`` netlist of ``make synth-layout`` at the slow corner
with ``syn/timing.tcl`` and the same constraints, and synthesizes it again first
when an RTL file, the constraints, the corner table, the flow configuration or
the macro list is newer than the netlist. The step fails on negative setup
slack, on no timed endpoint, on a ``check_setup`` warning and on a missing
report, section or figure (``build/pnr/top/``). The netlist has ideal clocks,
no wires and no hold repair, so hold is not checked there, and the wire delays
of the placed units are not in it.

Gate level
----------

``make gate`` synthesizes the whole ``d_pnr`` build (``make synth-layout``,
which runs ``scripts/synth.sh d_pnr``) and runs ``scripts/gate.sh`` on its
netlist with the control outputs that ``syn/pnr/control_outputs.txt`` lists for
``top``. It then runs one top-level test, ``dv/gate/sea_gate_tb.sv``, on the
netlist in Icarus with the same cell and macro models. The test sets the host
window, waits for the link, writes one 32-byte beat on port 0, reads it back,
and reads a line on port 1 that misses. Its home agent answers LinkReset and
returns the initial credits, grants every read with two data beats of a
pattern made from the line address, and returns a credit for every request and
data beat. The test fails on a wrong read, a wrong response, an unexpected
message or its cycle watchdog. With ``SEA_GATE_RTL`` defined the test runs on
the RTL in Verilator, where it passed at cycle 232 (``verilator --binary
--timing --top-module sea_gate_tb -DSEA_GATE_RTL`` with the files of
``rtl/sea_h.f`` and the test). It has not yet run on the netlist.

Layout results
~~~~~~~~~~~~~~

Every unit of ``syn/pnr/units.txt`` was synthesized alone at ``d_pnr`` with
``scripts/synth.sh --unit <module> d_pnr`` (for example ``scripts/synth.sh
--unit fill_buf d_pnr``) and timed at the slow corner with the constraints
above, ideal clock and no wires, and ``scripts/gate.sh`` ran its reset check on
that netlist. Cells are the unit's standard cells without the wrapper's reset
synchronizer. The crossbar, the registers, the stride unit and the walker were
not synthesized at ``d_pnr`` this way.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Worst setup slack (ps)
     - Reset check
   * - ``sea_port_ar``
     - 2,325
     - 0
     - +287.9
     - passed
   * - ``sea_port_order``
     - 6,064
     - 0
     - +110.6
     - passed
   * - ``sea_port_aw``
     - 6,410
     - 0
     - +315.5
     - passed
   * - ``sea_port_enq``
     - 7,171
     - 10
     - +111.4
     - passed
   * - ``sea_port_rrob``
     - 7,982
     - 5
     - +428.6
     - passed
   * - ``sea_port_wrob``
     - 5,143
     - 1
     - +492.7
     - passed
   * - ``sea_xbar``
     - 5,912
     - 0
     - +711.8
     - passed
   * - ``sea_regs`` with ``sea_maint``
     - 9,336 (6,125 and 3,211)
     - 0
     - +308.9
     - passed
   * - ``sea_pf_stride``
     - 17,311
     - 0
     - +307.8
     - passed
   * - ``sea_pf_walker``
     - 35,902
     - 0
     - +342.8
     - passed
   * - ``sea_host_agent``
     - 9,847
     - 0
     - +374.0
     - passed
   * - ``sea_bias``
     - 13,872
     - 2
     - +241.7
     - passed
   * - ``sea_devmem`` (whole)
     - 126,454
     - 10
     - −197.6 (TNS −102,543.4, 3,438 of 21,372 endpoints failing)
     - passed, with the list of the whole unit
   * - ``sea_mshr_slice``
     - 3,606
     - 0
     - +3.2
     - passed
   * - ``sea_victim_buf``
     - 9,934
     - 8
     - +110.8
     - passed
   * - ``sea_wait_buf``
     - 17,550
     - 10
     - +0.2
     - failed: ``peek_a_req_valid`` and ``peek_a_data_valid`` unknown
   * - ``sea_fill_buf``
     - 21,319
     - 8
     - +191.4
     - passed
   * - ``sea_bank_data``
     - 32,598
     - 16
     - +78.1
     - passed
   * - ``sea_bank_lookup``
     - 16,223
     - 8
     - +267.0
     - failed: ``s3_hit``, ``s3_victim_valid``, ``s3_owner_found`` and
       ``s3_error`` unknown
   * - ``sea_bank_decide``
     - 2,484
     - 0
     - +724.7
     - passed

The wrappers of ``sea_bank_decide`` and ``sea_bank_lookup`` were those of an
earlier tree. They now follow the modules' ports and elaborate at ``d_pnr``,
and neither unit has been synthesized again at ``d_pnr``.

``sea_devmem`` is past 40,000 cells at this size and is taken as its three
modules. Of its cells, ``sea_devmem_write`` holds 86,844, of which 44,156 are
its two victim data RAMs (``g_victim_ram``), which the RAM wrapper keeps in
flops, ``sea_devmem_read`` 27,695 and ``sea_devmem_host`` 9,979. The write path
is past 40,000 cells even alone, so ``make pnr`` fails on it. Its worst paths
start at the host request state (``u_host/state``) and run 33 levels to the
table write and bank write readies.

``sea_wait_buf`` compares its list heads, which are not reset, with the
registered fill read entry to form ``peek_a_req_valid`` and
``peek_a_data_valid``, so both are unknown after reset. ``sea_bank_lookup``
forms its S3 hit, victim, owner and error results from tag array reads, and
the tag arrays are unknown until the sweep, which lies in the bank's glue and
does not run in the unit alone. Whether the bank qualifies these outputs
before they matter has not been checked at gate level.

``scripts/pnr.sh regs`` was run once on this tree (the first attempt at
``d_pnr`` for this unit), with ``NUM_CORES=2`` on a machine shared with other
jobs. The registers with ``sea_maint`` came to 9,344 cells (1,263.9 um², 916
pins), were placed at 40% utilization and passed the reset check of their
synthesized netlist.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure, after clock tree synthesis
     - Value
   * - Setup, worst of WC and BC
     - no violation, worst slack +126.1 ps, TNS 0 ps
   * - Hold, worst of WC and BC, before repair
     - 28 endpoints failing, worst −28.6 ps (``u_rst_sync`` ``stages[0]``),
       TNS −364.7 ps
   * - Hold, worst of WC and BC, after repair
     - +0.4 ps with 59 hold buffers, no violation
   * - Clock insertion delay
     - 142.4 ps to 172.2 ps at the flops, skew 76.0 ps (setup) and 84.7 ps
       (hold)

The attempt on the H layout build before the port delays were referred to the
unit's clock stopped in clock tree synthesis with 611 endpoints failing hold,
the worst by 169.1 ps, and −54.7 ps left after 1,853 hold buffers. The hold that
remains comes from the 50 ps clock uncertainty against the 20 ps minimum input
delay on inputs that reach a flop directly, such as the reset synchronizer and
the event counters' input flops.

After global routing, with parasitics estimated from the global routes, the
worst setup slack was +77.3 ps with TNS 0 ps, and the worst hold slack +0.5 ps
after 2 more hold buffers, with no hold violation (``5_1_grt.json``).
Detailed routing was still in its first iteration (60% of the die, 1,099
violations open, as is usual before the repair iterations) when the run was
stopped to meet the deadline, so the routed net count, the router's DRC count
and the slack with extracted parasitics at WC and BC are not known, and
``signoff.txt`` was not written.
Bank unit
---------

``sea_bank`` with its line operation, prefetch and device memory hooks is
synthesized alone at the default H build by ``make synth-bank``, which runs
``scripts/synth.sh --unit bank h_default``. The wrapper
(``syn/units/sea_bank_syn.sv``) ties every interface of the bank to flat ports
and synchronizes reset the way the top level does. Its RAMs map onto the macros
its wrappers choose, which the script checks against the build's list. The
bank is timed with the top-level constraints and its crossbar ports with 70% of
the cycle outside (Constraints). The runs below gave every port 30%, so a path
from an input port to a flop had 1,263 ps less the flop's setup time. Reports are in
``build/synth/bank_h_default/``.

The first column below is the tree before the timing changes listed after the
table, the second the tree after them, before the S2 and S3 change. Both come
from ``make synth-bank``. The worst
paths start at input ports, so the worst path between two flops is listed as well.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Figure
     - Before
     - After
   * - Standard cells
     - 173,967 (21,399.3 um²)
     - 179,179 (22,189.0 um²)
   * - Macros
     - 94 (72,814.5 um²)
     - 94 (72,814.5 um²)
   * - Worst setup slack
     - −1,105.9 ps
     - −1,119.5 ps
   * - Total negative setup slack
     - −2,983,521.7 ps
     - −441,775.2 ps
   * - Failing endpoints
     - 6,311 of 25,672
     - 2,000 of 26,673
   * - Worst path
     - ``lrsp_rsp`` bit 2 to ``u_pf/pf_average_q``, 48 levels
     - ``lrsp_rsp`` bit 2 to ``u_pf/pf_average_q``, 50 levels
   * - Worst path between flops
     - −1,045.0 ps, ``u_fill/active_index_q`` to ``u_lookup/s3_entries``,
       33 levels
     - −406.0 ps, ``u_wait/alloc_entry_q`` to ``u_pf/u_answers.storage``,
       46 levels
   * - Worst hold slack (ideal clock, before hold repair)
     - −35.6 ps
     - −44.1 ps

The path between flops ran from the fill path's active entry through its wait
list head, the install request and the data array's fill slot decision onto the
tag write port. That port drove 35 macro pins (162 fF, 1,060 ps on one net) and
the bypass compares of the S2 hold copy and the S3 registers. These changes cut
it and the paths behind it:

- The fill buffer offers its install from a register. The offer is computed a
  cycle ahead from the active entry and withdrawn for the same events as before
  (a grant, a parked snoop, a lost copy or a waiter joining), so the install
  happens in the same cycles.
- The tag arrays take each write a cycle after the port, from registers, and
  encode it there. S2 patches a fresh read with the writes of the two cycles
  before it, and a request held in S2 with the write of the cycle before, so no
  S3 decision reaches an encoder or a macro pin.
- The choice of the draining list whose head re-enters next is registered and
  taken only while its owner still drains and its list holds a waiter.
- The wait list update is built for both values of the fill path's pop, which
  arrives late, and the pop selects one at the end. This costs about 5,500 cells.
- A replay that waits for a resource sees a release a cycle late, because the
  release depends on S3's joins.
- A wait buffer allocation is written to its entry and the RAMs a cycle later
  from registers, and the entry counts as taken in between. The free entry
  search now decodes the entry allocated in the cycle before, and the path from
  it through the prefetch intake to ``u_pf/u_answers`` went from −283.0 ps to
  −406.0 ps.

Remaining failing paths of the bank, by register, after the changes:

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Endpoint
     - Worst slack
     - Path
   * - ``u_pf/pf_average_q``
     - −1,119.5 ps
     - from ``lrsp_rsp`` through the MSHR slice's response match to the miss latency average of ``sea_bank_pf``
   * - ``train`` outputs (``hidden_cycles``, ``dropped``, ``unused``)
     - −896.6 ps
     - from the S3 op through the training event logic of ``sea_bank_pf`` to the ports, without a register
   * - ``u_pf/u_answers``, ``u_pf/u_events``
     - −406.0 ps
     - from the wait buffer's free entries through the prefetch intake decision of ``sea_bank_pf``
   * - ``u_arrival`` queue
     - −301.4 ps
     - from the wait buffer's free entries through the prefetch intake to the arrival queue push
   * - ``ctrl_inj_done``, ``ctrl_events``
     - −290.6 ps
     - from S3's tag write and events to the ports, without a register
   * - ``u_wait/next_q``, ``u_wait/tail_q``
     - −279.2 ps
     - from the registered re-entry choice through the S0 pick, whose pop of the re-entry list arrives late, into the list update
   * - ``released_q``
     - −275.4 ps
     - from S3's joins through the release check of the fill and victim entries
   * - ``u_data/s3_busy_queue_q``, ``s3_busy_s5_q``, ``s3_busy_s6_q``
     - −250.2 ps
     - from S3's hold through the move from S2 to S3
   * - ``u_lookup/s3_entries``, ``s3_hits``, ``s3_error``
     - −174.9 ps
     - from S3's tag write through the bypass into the S3 registers
   * - ``u_wait/ring_q``
     - −135.4 ps
     - from the registered re-entry choice through the S0 pick into the ring pop
   * - ``u_victim/entry_valid``, ``u_fill/entry_valid``, ``s3_ring_match_q``, ``s3_fill_match_q``
     - −71.8 ps
     - from S3's decision into the entry tables and the registers S3 keeps while it waits

S3's decision itself took about 1,500 ps from the S3 registers in the tree
measured above, so every register that it fed through more than a few gates
missed. The victim choice, its barred ways, the hit way and the owner match have
since moved to S2, and S3 confirms them against live flags. The one
``make synth-bank`` run of that change, taken before it was complete, is
described under 533 MHz in ``doc/known_issues.rst``.

These later changes cut the paths of the table above that ran from S3's
decision. The table after the list gives ``make synth-bank`` on the tree with
all of them.

- S3's tag and pseudo-LRU writes leave from S3's output register, so the patch
  of the S3 registers (``u_lookup/s3_entries``, ``s3_hits``, ``s3_error``)
  starts from registers. The op behind a write of its set is held a cycle in
  S3 where the write touches a way it reads. That hold compares the write's
  set and tag with the S3 op, both from registers, and joins S3's hold.
- S3's error reports reach the error queue from that register.
- A fill or victim entry is not released while an op in S1 to S3 names it, so
  the release (``released_q``, ``u_fill/valid_q``, ``u_victim/valid_q``) no
  longer waits for S3's joins. It waits for S2's line match instead.
- The free MSHR and fill entries are picked a cycle ahead into registers, so
  their priority encoders run beside S3 and S3's allocation only selects
  between two of their results.
- Same-line order against replays behind S3 is a register, so S3 no longer
  compares its line with the ops in S1, S2 and the hold register.

.. list-table:: ``make synth-bank`` with S3's registered tag write, picks and pins
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Standard cells
     - 190,467 (23,528.2 um²)
   * - Macros
     - 94 (72,814.5 um²)
   * - Worst setup slack
     - −249.5 ps
   * - Total negative setup slack
     - −79,065.4 ps
   * - Failing endpoints
     - 553 of 27,818, none at the bank's ports
   * - Worst hold slack (ideal clock, before hold repair)
     - −44.1 ps

No path from an input port fails, and the worst path from a flop to an output
port has +255.4 ps. The worst paths between flops:

.. list-table::
   :header-rows: 1
   :widths: 30 12 10 48

   * - Endpoint
     - Slack
     - Levels
     - Path
   * - ``u_wait/ring_q``, ``next_q``, ``tail_q``, ``owner_nonempty``
     - −249.5 ps
     - 45
     - from S0's hold register (``u_arb.held_valid``) through the S0 pick and
       its pop of the ring or a draining list into the wait list update
   * - ``u_replay/s3_ring_match_q``
     - −121.0 ps
     - 42
     - from a fill entry's valid flag through S3's confirmation, its kill and
       the move from S2 to S3
   * - ``u_lookup/s3_error``, ``s3_error_entry``
     - −65.3 ps
     - 39
     - from S2's fresh read select through the tag syndromes and the first
       error way into the S3 registers

Port unit
---------

``make synth-port`` runs ``scripts/synth.sh --unit port h_default``, which
synthesizes one ``sea_port`` at the default H build (four banks) in the wrapper
``syn/units/sea_port_syn.sv``. The wrapper has flat ports and synchronizes reset
the way the top level does, and the unit is timed with the same constraints as
the top level and its crossbar ports with 70% of the cycle outside
(Constraints). The runs below gave every unit port 30%. The RAMs map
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
   * - ``make pnr`` of ``d_pnr``
     - only ``scripts/pnr.sh regs`` was started, and no other unit was placed
       (see Layout results)
   * - Timing at WC and BC with extracted parasitics
     - not measured on this tree. The registers' figures after clock tree
       synthesis and global routing cover both corners with estimated wires.
   * - ``make gate``
     - started and not finished, so the whole ``d_pnr`` build has no netlist
       yet and has run neither the reset check nor the top-level test at gate
       level. The top-level test passed on the RTL (see Gate level).
   * - ``scripts/pnr.sh top``
     - not run, because the whole ``d_pnr`` build has no netlist yet. The
       step was checked on the crossbar's ``h_default`` netlist in place of
       the whole build.
   * - ``make synth``, ``make synth-bank``, ``make synth-port`` with the
       crossbar budgets
     - not run. Their figures above come from the 30% budget on every port.
