Seaside-ACC architecture
========================

The cache is split into banks, and each line belongs to one bank. The tag,
MSHR, fill, wait and victim entries of a line are all held in that bank, which
keeps per-line order and the hazard checks local to it. Ports split AXI bursts
into line requests and send them through a crossbar to the banks. One host agent
carries all link traffic. In the D build one device memory unit carries all
traffic to device memory and keeps the page bias. Units are connected through
SystemVerilog interfaces with modports, and ``sea_top`` has flat ports. The
behaviour at the ports and registers is specified in the interface
specification.

Block diagram
-------------

.. code-block:: text

      AXI4 slaves (PORTS x 256 bit)                            APB4   irq
        |      |      |      |                                   |     ^
   +----+-+ +--+---+ ...  +--+---+                        +------+-----+-+
   |sea_port| sea_port|   |sea_port|  burst split, merge,   |sea_regs       |
   +----+---+ +--+----+   +--+-----+  atomics, hints,       |sea_maint      |
        |  per-bank queues  |          reorder buffers      |log, counters, |
   +----+-------------------+-------+                       |inject, flips  |
   |            sea_xbar             | request and response  +--+------------+
   +--+-----------+-----------+------+ crossbars                 | bank control
      |           |           |                                  | maintenance
   +--+-----+ +---+----+  +---+----+  <--------------------------+
   |sea_bank| |sea_bank|..|sea_bank|  S0..S6, tags x2, data,
   +--+--+--+ +--+--+--+  +--+--+--+  MSHR, fill, wait, victim
      |  ^  ^    |  ^        |  ^
      |  |  +----+--+--------+--+---- training events --> sea_pf_stride
      |  |                                                 sea_pf_walker
      v  | lreq, lrsp, snp                                   | prefetches,
   +--+--+---------------------+      +--------------------+ | probes
   |     sea_host_agent        |<---->| sea_devmem, sea_bias|<+ (to banks)
   | credits, egress, ingress, |      | 512-bit AXI4 master,|
   | link reset                |      | host requests, flips|
   +---+--------------------+--+      +----------+---------+
       | d2h REQ SNPRSP DATA  ^ h2d RSP SNP DATA   |  m_axi (D build)
       v RSP                  | REQ                v
             home agent                     device memory

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Unit
     - Instances
     - Job
   * - ``sea_port``
     - PORTS
     - AXI4 slave. Splits bursts into line requests, merges W beats and writes,
       tags stream IDs, decodes atomics and hints, checks windows, keeps per-bank
       request queues and read and write reorder buffers that release R and B in
       per-ID order.
   * - ``sea_xbar``
     - 1
     - Per bank, round-robin among the ports' queues. Per port, round-robin among
       the banks' responses.
   * - ``sea_bank``
     - BANKS
     - Arbiter, tag pipeline, tag and data arrays, MSHR slice, fill buffer, wait
       buffer, victim buffer, scrub, poison, reset sweep, held snoops, error
       reports and training events.
   * - ``sea_host_agent``
     - 1
     - Link layer: credit counters, egress arbitration, ingress routing by tag or
       line, the snoop buffer and the link reset sequence.
   * - ``sea_pf_stride``
     - 1
     - Stride engines, their confidence machines and density selection.
   * - ``sea_pf_walker``
     - 1
     - Hint queue and pointer walkers.
   * - ``sea_devmem``, ``sea_bias``
     - 1 each, D build
     - AXI4 master, host requests to device memory, bias cache and table fetch,
       the two flip sequencers.
   * - ``sea_maint``, ``sea_regs``
     - 1 each
     - APB4 registers, maintenance sequencer, flip commands, error log,
       injection and counters.

Port front end
--------------

A port accepts one AR and one AW a cycle. Each burst is checked (window, burst
type, size, 4 KiB boundary, atomic and hint form) and split into line requests.
W beats of one line gather into one store with a 64-byte mask. A store still in
the port's write buffer absorbs a later store to the same line unless a read or
atomic to that line was accepted in between. Line requests enter one queue per
bank to avoid head-of-line blocking behind a full bank. A port keeps same-line
requests in one bank queue in order, and the bank keeps per-line order from
there.

The port allocates a reorder slot before a line request leaves and can
therefore accept a response every cycle. Read and write reorder buffers collect
line responses and release R beats and B responses in per-ID order. An atomic
takes a slot in both buffers and returns its R and B independently.

Bank
----

Pipeline
~~~~~~~~

One request enters each bank a cycle. Tag compare, way select and the data ECC
check each have a stage of their own. Port requests and snoops enter through
two-entry queues whose ready is registered, and a port request takes its wait
buffer entry on entry, so no request is rejected for want of one.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S0
     - Arbitration. Priority: snoops, replays, flip operations, maintenance
       operations, port requests, walker probes, prefetches. Snoops and replays
       together take at most three of every four slots while anything else
       waits.
   * - S1
     - Tag array read, both copies of all ways, and PLRU read.
   * - S2
     - Tag compare, tag syndromes, and the match against the registered MSHR,
       fill and victim tables, the replay ring, S4 to S6 and the write queue.
   * - S3
     - The match completed with the fill and victim entries allocated, the
       replay queued by S6 and the data array command issued in the cycle
       before. Matches on S4 to S6 and the write queue move with their entries
       while the request waits. Way select, hit or miss, state update, victim choice, MSHR,
       wait and victim allocation, data array command, and the wait buffer read
       of a store's or atomic's data.
   * - S4
     - Data array access through its one port. Store data joins here.
   * - S5
     - Data syndrome and correction.
   * - S6
     - Response, store merge and the atomic ALU.

Tag writes bypass to younger lookups of the same set. When S3 cannot complete a
request (tag ECC replay, no MSHR, no wait entry, no victim entry), that request
and every younger request in the pipeline are killed and replayed in their
original order, ahead of new requests.

S3's decisions reach S0 and the wait lists only through a register, so the loop
from S3 to S0 takes two cycles. The kill itself flushes S1 and S2 in its own
cycle. In the next cycle S0 issues nothing, the port request that S0 issued in
the kill cycle is squashed from S1, and the killed requests return to the replay
ring or to their owner's wait list, followed by the squashed one. Wait-list
appends and splices decided in S3 are applied in the same registered cycle. An
owner with an append in either cycle is not released. S0 takes a request from
its queue whenever its hold register is empty. A request that S1 cannot take in
that cycle waits in the hold register and enters S1 first, so no queue pointer
depends on S3's hold. A new request in S3 is kept behind a replay of its line in
the hold register as it is behind one in S1 or S2.

The stages before the data array carry no line data. A port request carries its
operation, line, atomic fields, the beats it reads, a word enable mask and a
whole-word flag. Its mask, store data and compare value stay in the wait buffer
RAM, written once at arrival. The RAM has one read port. The fill path has it by
default, and a store or atomic that hits in S3 takes it after waiting one
cycle, so S3 never waits longer than that. The data read in S3 arrives with the
request in S4. A read-modify-write carries it through S5 and S6 to the merge.

A store that covers whole words writes them directly, because each word column
has a separate write enable. A partial-word store or an atomic on a hit reads the
line and writes it back, using the data array twice. Younger requests to that
line are held out of S1 to S6 until the write. A scrub holds its line the same
way from its read to its write. A way with a read-modify-write or a scrub in
flight is barred from victim choice.

When every victim entry is draining and the request at the head of a victim
entry's wait list needs a victim entry for its own dirty eviction, it takes the
entry it drains from, and the rest of that wait list moves behind it. This
avoids a livelock with all eight entries waiting for one another.

Fill entries follow the same rule. When no fill entry is free and the request at
the head of a draining fill entry's wait list needs one of its own (a store
behind GrantS that needs an Upgrade, or a request whose line a snoop took after
the fill), it takes the entry it drains from and stays at the head of that list.
Draining lists re-enter lowest entry first, so without the rule that head would
be retried for ever while the other lists waited behind it.

Each tag entry is stored twice, and each copy has SECDED bits. A correctable
error in the first copy rewrites both and replays. An uncorrectable first copy is
repaired from the second, keeping the line and its state. Only when both copies
are uncorrectable is the way invalidated.

Misses, fills, waits and victims
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Structure
     - Rules
   * - MSHR
     - ``MSHRS/BANKS`` per bank, one per line. A miss allocates an MSHR and its
       fill buffer entry, chooses a victim way (tree pseudo-LRU over the ways not
       barred or reserved) and moves a valid victim to the victim buffer in the
       same pass. The way is reserved for the fill. Demand misses take any free
       MSHR, and prefetches and probes take one only while more than the reserve
       is free. The
       MSHR is freed when its last data beat is in the fill buffer. A held
       GrantPending snoop is parked in the MSHR it names.
   * - fill buffer
     - One 64-byte entry per MSHR, reserved at allocation, to keep ingress data
       from waiting on a bank. The fill path needs no arbitration slot. It
       performs the waiters the grant satisfies, in arrival order, with a
       separate ALU (an atomic takes it two cycles), and then writes the tag and
       the line. A fill that has waited one cycle for the data array holds S3
       for a cycle, which frees the next S4 slot, and after two cycles it goes
       ahead of queued scrub and read-modify-write writes, so no fill waits more
       than two cycles. Entries with a parked snoop are served first, and one
       that becomes ready interrupts the wait list being served, whose line is
       written back to the fill buffer until it resumes. The entry
       reserves its way only until it installs or gives the line up, and keeps
       the order of the line until its wait list is empty. The install request
       (set, way and tag entry) is registered from the active entry and offered
       in the next cycle while the entry still has no waiter or parked snoop.
   * - wait buffer
     - ``MSHRS/BANKS + 8`` entries per bank. The request header is held in
       flops and the mask, store data and compare value in one RAM. A request to
       a line with an MSHR, fill or victim entry joins that entry's wait list in
       arrival order, even if it would hit. Waiters the grant does not satisfy
       replay with everything behind them. The fill path reads the RAM at the
       head its own pop leaves and uses the data only if that entry is still the
       head in the next cycle.
   * - victim buffer
     - Eight entries per bank. Dirty host-memory victims leave as DirtyEvict,
       dirty device-memory victims (either bias) as master writes, maintenance
       cleans of host lines as WbClean. An entry stays until WbAck or the write
       response, answers snoops with data and holds later requests to its line.
       Clean victims are dropped silently. The lines are held in a RAM. A snoop
       answered from a victim entry reads it in S5, and a line written by S6 in
       that cycle is taken from S6 instead. DirtyEvict data streams from the RAM
       in the cycles the snoop reads leave free.

Responses and link data
~~~~~~~~~~~~~~~~~~~~~~~

Responses, snoop answers and writeback data leave the bank as 256-bit beats.
S6 and the fill path each hand over at most one line a cycle. S6 writes first.
A fill path answer that could not be written in a cycle stops new port
requests and snoops at S0 until it is written.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Interface
     - Payload
     - Rules
   * - ``rsp``
     - ``bank_rsp_t``
     - One beat per bit set in the request's ``beats``, lowest first, the two
       beats of a read on consecutive cycles with no other response between
       them. A write, an atomic or an error sends one beat with ``last`` set.
       An atomic's beat is the one holding ``amo_offset``. A read error is
       sent on the first beat the read asked for. Headers wait in flops and
       lines in a RAM of ten entries.
   * - ``snp``
     - ``bank_snprsp_t``
     - Snoop answer header, in answer order. Eight answers are queued with
       their lines in a RAM.
   * - ``snp_data``
     - ``d2h_data_t``, kind ``DDATA_SNOOP``
     - Both beats of a forwarded line, beat 0 first, tag bits [3:0] the snoop
       ID, poison on each beat. The header and its beats go independently, in
       either order.
   * - ``lreq``
     - ``bank_lreq_t``
     - MSHR requests and writeback headers, through a two-entry queue.
   * - ``wb_data``
     - ``d2h_data_t``, kind ``DDATA_WRITEBACK``
     - Both beats of a DirtyEvict or WbClean line, beat 0 first, tagged with
       the writeback's link tag, one beat every other cycle. A header is sent
       only when its data stream has room, and the entry stays until WbAck.

Host agent
----------

The host agent holds one credit counter per link channel. Egress arbiters pick,
each cycle, one request (round-robin over the link requests of the banks,
BiasAcquire from the bias unit and the link reset sequence), one snoop answer,
one data beat and, in the D build, one host response. On d2h DATA, snoop data
goes first, then writebacks and host read data in turn. Each line is sent as beat 0 then beat 1.

Ingress responses and grant data are routed by tag: bank and index to an MSHR,
the victim bit to a victim entry, the all-ones tag to the bias unit. Snoops are
routed by line to their bank through a snoop buffer of 15 entries whose credit
returns when the bank reports the last message of the answer sent. Host requests and
host write data go to the device memory unit. A message that names no live
transaction is dropped and reported as a protocol error. The link reset sequence
waits for the sweep, sends LinkReset, drops ingress until LinkResetAck and then
raises ``link_up``.

Device memory and bias (D build)
--------------------------------

``sea_devmem`` drives the 512-bit master. The write queue takes victim and
maintenance writes from the banks, host writes and bias table writes. The read
queue takes fills, host reads and table reads. A per-line hazard table holds a
read or write to a line behind an earlier write to that line until its write
response. A victim write whose data a SnpInv answer has taken is removed from the
write queue if it has not been issued. Host requests are placed in an
eight-entry queue. A request that must wait for a flip is parked. Later requests
to other pages pass it, and requests to its line stay behind it.

``sea_bias`` holds the bias cache (1,024 entries of 64 pages, four ways, written
through) and two flip sequencers, one for software commands and one for flips
that host requests trigger. A sequencer marks its page, which holds new misses to
it in their MSHRs, issues the 64 line flushes through the banks' flip slot, waits
for the write responses and writes the table. A flip to device bias also sends
BiasAcquire and waits for BiasGrant before the table write.

Prefetch
--------

Banks queue training events (four per bank) and the stride unit takes one a
cycle. Each engine keeps its stream ID, state, stride, last address, birth, death,
length and an 8-bit log-domain density (leading-one position and fraction bits
of ``log l - log a``), recomputed only for the engine an event touches. A
registered two-stage minimum tree names the lowest-density engine, which
receives PEM events. The prefetch-ahead distance comes from shift-averaged
access interval and miss latency without a divider. The distance is the
smallest ``d`` whose multiple of the interval reaches the latency, found by
comparing against a few shifted sums.

The walker unit holds a four-entry hint queue and ``WALKERS`` walkers. A walker
keeps a 16-node frontier and issues probes to the bank of each node. A probe
that hits returns the pointer words from S6. A probe that misses allocates a
prefetch MSHR, and the fill path returns the words.

RAM mapping
-----------

Arrays above 4,096 bits go through the RAM wrappers, which map them onto ASAP7
macros under ``SEA_ASAP7_MACROS``. In the bank the limit is 1,024 bits. The
fakeram macros have one port and no write mask, and each group of bits with a
separate write enable is therefore placed in a separate macro column.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Array
     - Wrapper per bank
     - Macros
   * - data
     - 16 ``sea_ram_1p``, one per 32-bit word, ``sets x WAYS`` deep, 39 bits
       wide, addressed by ``{set, way}``
     - ``fakeram7_2048x39``, stacked in depth: one per column in the default
       build (2,048 lines a bank, 64 macros in all), one partly used per column
       in the layout build (512 lines a bank)
   * - tags
     - one ``sea_ram_1r1w`` per way and copy, ``sets`` deep, code width (at most
       49 bits) wide
     - ``fakeregfile_64x64`` or ``fakeregfile_128x64``, stacked in depth. The
       layout build uses 16 ``fakeregfile_64x64`` a bank.
   * - PLRU
     - one ``sea_ram_1r1w``, ``sets`` deep, ``WAYS - 1`` wide
     - flops up to 1,024 bits, ``fakeregfile_128x64`` above
   * - fill data
     - two ``sea_ram_1r1w``, one per half line, one entry per MSHR plus two
     - ``fakeregfile_64x64``, tiled in width
   * - wait data
     - one ``sea_ram_1r1w``, one entry per wait entry, mask, store data and
       compare value (640 bits)
     - ``fakeregfile_64x64``, tiled in width
   * - victim data
     - one ``sea_ram_1r1w``, 8 x 512
     - ``fakeregfile_64x64``, tiled in width
   * - response data
     - one ``sea_ram_1r1w``, 10 x 512
     - ``fakeregfile_64x64``, tiled in width
   * - snoop answer data
     - one ``sea_ram_1r1w``, 8 x 512
     - ``fakeregfile_64x64``, tiled in width
   * - bias cache data
     - one ``sea_ram_1p``, 256 x 256 (four ways of 64 bits)
     - ``fakeram7_256x256``
   * - bias cache tags
     - one ``sea_ram_1p``, 256 deep
     - ``fakeram_256x64``

MSHR state stays in flops. Whole lines are otherwise held in flops only in
pipeline registers (S5 and S6 data, the fill path's working line and an
upgrade's shared copy) and in the two-entry read-modify-write queue.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Item
     - Budget
     - Basis
   * - clock
     - 533 MHz, 1,876 ps a stage at the slow corner
     - A 32-bit add takes about 1.1 ns. Tag compare, way select and ECC check
       have a stage each. Density uses no multiplier.
   * - random hits
     - at least 2.6 accesses a cycle, four ports, default build
     - Four banks take one request each a cycle. Per-bank queues in the ports
       keep a busy bank from blocking the others. Whole-word stores need one
       data array pass.
   * - streaming misses
     - host read data at least 90% busy at 160-cycle latency, and with M MSHRs
       at least 90% of ``min(32, M * 64 / 160)`` bytes a cycle
     - A line every two cycles needs about 80 lines in flight. An MSHR is held
       for the host latency plus at most 12 cycles. M MSHRs then give
       ``M * 64 / 172`` bytes a cycle, above the 90% line at ``M * 64 / 177.8``.
   * - snoop answer
     - 40 cycles
     - Ingress and routing take 3 cycles, arbitration at top priority waits
       behind at most 14 other snoops in the bank, the pipeline takes 7 and
       egress 2. At most 15 answers with data share d2h DATA at one beat a
       cycle, and the beats of the last answer leave within 30 beats of the
       first.
   * - flip
     - ``T_flip`` of the interface specification, 416 cycles in the default
       build at 40-cycle device memory latency
     - the arbitration share, eight victim entries per bank and one line a cycle
       on the master
   * - prefetch
     - coverage at least 50%, accuracy at least 70%, default build
     - Hints are queued three structures ahead. Walkers stay ``depth`` levels
       ahead of use.
