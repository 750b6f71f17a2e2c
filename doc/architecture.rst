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
     - Per bank, round-robin among the ports' queue heads. Per port, round-robin
       among the banks' response beats.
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

A port accepts one AR and one AW a cycle. An AW takes its write reorder slot in
the handshake cycle, so AWREADY also waits for a free slot. Each burst is
checked (window, burst type, size, 4 KiB boundary, atomic and hint form) and
split into line requests. The splitter counts lines inside the page only,
because a legal burst never leaves its page. The W beats of one line are
gathered in a build register, one enable per byte lane, which holds the finished
line until it enters a bank queue. A hint's descriptor is read from that
register while the hint waits for the walker unit. A W beat enters the build register
directly, or waits in a one-beat skid register while the build register is full,
so WREADY is a register. Stores and atomics keep their data in the line buffer,
a RAM of one entry per store slot, and the bank queues carry the slot index. A
store still in a bank queue absorbs a later store to the same line unless a read
or atomic to that line was accepted in between. The merge is a masked write of
the new bytes into the older entry. A load entering a bank queue closes every
store in that queue to merging, which saves a second line compare. Line requests
enter one queue per bank, so a full bank does not block the others. These queues
are the only request queues between a port and a bank.

A store leaves with its data, which is read from the line buffer into the offer
register (the RAM's output register) ahead of the grant. The read-ahead takes
two registered steps. A round-robin arbiter over the bank queues claims the next
store into the claim register, which holds its bank and slot. The claimed store
is read in the cycle in which the offer register is free or its store is
granted, and a new store is claimed in the same cycle. Each queue offers for a
claim the first entry that neither the offer nor the claim holds (head, second
or third), so stores leave back to back with one line buffer read a cycle. A
store that finds the claim and offer registers empty still takes two cycles from
its queue entry to the offer register. The
offered store, the claimed store and, while the claim register is free, the
store each queue offers for a claim take no more merges. All of these are known
from registers, so the arbiter's choice never reaches the merge search in the
cycle in which it is made. Every queue head shows the offer register's data,
and the crossbar clears the data of a load.

The write reorder buffer takes a line's store slot in the cycle of the enqueue
decision and books the rest (burst set, pending counts, response codes, atomic
fields) from a register a cycle later. A line's completion comes back from a bank
several cycles after both.

A read line waits only while an earlier write burst of the port may still touch
its own line and has not reached the bank queues. It then moves into a two-entry
hold queue with the set of write bursts it waits for, and later reads to other
lines pass it. Each write burst leaves the set when its last line reaches the
queues. A later line of a held burst, or a later read to the line of a held
read, is held behind it. The read reorder buffer starts a burst's R beats only
when no earlier write burst can still hold any of its lines, or when all its
lines are in the bank queues. An open burst therefore never waits for a write
that is stuck behind an atomic waiting for R room. The set of earlier writes
that a read burst waits for is worked out once, when the burst is captured, and
shrinks as they reach the queues. A write burst still waits at its first line
for every earlier read burst that may touch any of its lines.

A wrap burst that comes back to its first line sends that line to its bank once,
whole, from its first line record. Its read keeps the first line's reorder slot
after the first beats have left, and the return record takes a slot of its own
that reads its beats from the kept one. So that an open burst never waits for a
slot that only a later burst can free, such a burst starts its R beats only
once its second line holds a slot too. That slot leaves at the end of the second
line's beats and is the one the next record takes, and so on up to the return.
The burst's handshake order entry stays taken until the later of two events,
its last bank line reaching the queues and its return record taking its slot,
so the return reads its own burst's window verdict and the entry ends exactly
once. The read splitter registers which entries still wait for a return, and
the push of a last bank line ends only an entry that does not. A write keeps the
first line's early bytes in a hold register and sends the line with its last
beat, which is also its last line, so its entry needs no such rule.

The reorder slot of a line was taken before the request left, so every response
beat on the crossbar's first lane is taken at once and goes straight through. A
beat on the second lane is taken while the one-beat answer register is empty,
and leaves in the next cycle without a first-lane beat. A first-lane beat thus
passes a waiting second-lane beat, which never reorders the beats of one line
because the crossbar keeps both beats of a read on the first lane and puts only
single or last beats on the second. A read beat is
written into the read reorder RAM at the line's slot and half as it arrives, and
an atomic's old value is taken from its beat. Only the head of the beat (slot,
kind, code, beat index, last) is registered for the table updates a cycle later.
Read and write reorder buffers release R beats and B responses in per-ID order.
The R beat is driven from the RAM's output register, and the next beat is read
as it is taken. The fields a line needs only once it is chosen (offset, beat
count, size, wrap mask, last, ID, local) are in a register file read into its
output register when the line is chosen. The write reorder buffer's store table
(the bursts each store completes, the atomic's ID and lane) is a register file
read with the slot of each arriving write or atomic answer, so its row is out in
the next cycle with the completion. An atomic takes a slot in both and returns its R and B
independently. Its old value goes to a four-entry R queue as a 64-bit value with
its lane offset, and the beat is built on the way out. The R beat of an atomic
refused in the port waits in a register for a cycle without a bank answer, so no
path runs from the response side into write acceptance.

.. list-table:: RAMs of one port
   :header-rows: 1
   :widths: 22 30 48

   * - Array
     - Wrapper
     - Macros
   * - line buffer
     - ``sea_ram_1r1w_mask``, 32 entries of 585 bits (data, byte mask and
       atomic fields), bit write mask for merges
     - 10 ``fakeregfile_64x64``, half the rows used
   * - read reorder data
     - ``sea_ram_1r1w``, 64 beats of 256 bits, addressed by slot and half
     - 4 ``fakeregfile_64x64``
   * - read slot fields
     - ``sea_ram_1r1w``, 32 entries of 30 bits
     - 1 ``fakeregfile_32x46``
   * - store table
     - ``sea_ram_1r1w_mask``, 32 entries of 29 bits, bit write mask for the
       burst a merge adds
     - 1 ``fakeregfile_32x46``

Crossbar
--------

The crossbar holds no request or response. For each bank it arbitrates round
robin over the heads of the ports' queues for that bank and forwards the
winner's request, with its store data, to the bank in the cycle of the grant. A
grant that the bank has not taken stays with its port until the bank takes it,
and the pointer then moves past that port. A load's data fields are cleared
here, once per bank. For each port it arbitrates
round robin over the bank responses addressed to that port. After the first beat
of a two-beat read it stays with that bank for the second beat. Ports take a
beat in every cycle, so a bank's response is taken as soon as its port chooses
it. A second round-robin arbiter per port picks the single or last beat of
another bank for the port's second lane. It offers that beat only while the
port's answer register is empty, and never while a two-beat read is open. With one
lane, two banks answering one port stall each other, and the waiting head of a
bank's response queue also blocks its answers for other ports.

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
     - Tag array read, both copies of all ways, PLRU read, and the wait buffer
       header read of a port request.
   * - S2
     - Tag compare, tag syndromes, the hit way, the victim way, and the owner
       entry, from the registered MSHR, fill and victim tables, the replay
       ring, S4 to S6 and the write queue, and the allocations S3 and S6 make
       in the same cycle. A port request's header joins it.
   * - S3
     - The S2 choices confirmed against the live entry flags. Hit or miss,
       state update, MSHR, wait and victim allocation, data array command, and
       the wait buffer read of a store's or atomic's data.
   * - S4
     - Data array access through its one port. Store data joins here.
   * - S5
     - Data syndrome and correction.
   * - S6
     - Response, store merge and the atomic ALU.

S3 selects from values that S2 computed and registered. It runs no owner
priority encoder, no line compare against the entry tables and no PLRU victim
tree, so its decision is a few levels of logic over registered flags. Its tag
write, its pseudo-LRU write and its error reports leave through S3's output
register and take effect a cycle later. State keeps changing between S2 and S3,
through S3's own decisions, the fill path, link ingress and write responses,
and S3 sees each change as the table below gives.

.. list-table:: Values computed ahead of S3
   :header-rows: 1
   :widths: 22 38 40

   * - Value
     - Changed before S3 by
     - Seen in S3 through
   * - hit way, one-hot and encoded, its entry, and the tag ECC result
     - every tag write not yet in the rows the op read: the writes of the two
       cycles before its S2 cycle, the write of its S2 cycle (S3's output
       register, a fill install, an S6 invalidation or the sweep), and tag
       writes while it waits in S3
     - S2 patches the rows with the two older writes, and the write of the S2
       cycle patches the S3 registers by set and way as the op moves. Every
       writer comes from a register, and its entry's state and tag tell
       whether it leaves a hit on the op's line. A rewritten way clears the
       ECC result. The write that S3's output register holds when the op
       enters S3 was decided after the op's S2 cycle, so the op waits one cycle
       in S3 for its patch where the write touches its hit way, a way with
       its tag errors, the way a set/way op reads, or leaves a valid entry of
       its line
   * - victim way and its entry: PLRU over the ways that no uninstalled fill
       reserves and no array work bars, invalid ways first
     - S3's data array command and allocation of the same cycle, work leaving
       S4 to S6, an S6 invalidation
     - the ways the op in S3 may use (its hit way, or its victim way if it
       misses) are barred in S2 whenever both ops are in one set, and S3's
       tag writes only touch those ways or its error way. S4, S5, a write S6
       queues and the write queue are barred as they will stand in S3, and
       work only leaves them while the op waits. Tag writes patch the victim
       entry
   * - pseudo-LRU bits of the set
     - S3's output register
     - the bits that register writes to the op's set replace the registered
       bits at the touch, as the bits only steer the next victim choice
   * - owner entry to join, one-hot, with the draining rule applied
     - fills and victim entries allocated by S3 or S6 in the same cycle, an
       entry that starts draining, installs or is acknowledged, and an S6
       victim allocation while the op waits in S3
     - an allocation of the same cycle is compared with the S2 line from
       registers and only selected by S3's decision. No fill or victim entry
       is released while an op in S1, S2 or S3 names it (an entry S2 or S3
       matched, or the list a re-entered op came from), so an owner S2 chose
       is still valid in S3. S3 compares the valid, draining, installed and
       acknowledged flags of every entry that S2 matched with their live
       values. A port request that finds one changed is replayed, and a
       scrub is dropped
   * - fill and victim entries a snoop answers from
     - as the owner entry
     - the live flags of the chosen entry (valid and not installed, or valid
       and not acknowledged), because a line has at most one fill entry that
       has not installed and one victim entry that is not acknowledged. An S6
       victim allocation while the snoop waits retries it
   * - the MSHR a GrantPending snoop names holds the snoop's line
     - an MSHR that frees, is answered or sends its request again
     - the MSHR's live valid, gen, sent and granted flags, and a flag per fill
       entry set by a Retry and cleared when a GrantPending snoop naming its
       MSHR arrives. A snoop parked in the cycle of the Retry is released by
       it as well
   * - same-line replays behind a fresh op: in S1, S2, the hold register and
       the replay ring
     - replays that S0 issues or S6 returns while the op waits
     - the ring is matched on the S2 line, and S1 and the hold register as the
       op moves into S3, in one registered flag. While the op waits the flag
       takes S2, S1, the hold register and an S6 replay of the cycle before.
       A replay that S0 issues comes from the ring or the hold register, which
       the flag already covers
   * - the free MSHR and fill entry
     - S3's allocation, and frees
     - a registered pick of a free entry, chosen a cycle ahead from the
       registered valid flags, and past the one S3 allocates in that cycle. An
       entry freed in a cycle can be chosen from the next one

A way barred only by array work frees without an entry release, so a demand
request that finds every way barred, but not every way reserved by a fill, is
replayed without waiting for a release. S6 takes a victim entry ahead of S3
when a dirty read finds an uncorrectable error, which is known late in the
cycle, so S3 counts on a victim entry only where two are free or S6 reads no
dirty line.

Tag writes bypass to younger lookups of the same set. The tag arrays take each
write a cycle after the port, from registers, so no S3 decision reaches a macro
pin. The port takes the sweep first, then an S6 invalidation, a fill install and
S3's output register. A write of S3 waits in that register while another writer
has the port, and S3 is held by the same events meanwhile, so the register holds
at most one write. A fresh S2 read is patched with the writes of the two cycles
before it, older first, and an op held in S2 with the write of the cycle before.
When S3 cannot complete an op (tag ECC replay, no MSHR, no wait entry, no victim
entry), that op and every younger op in the pipeline are killed and replayed in
their original order, ahead of new requests.

S3's decisions reach S0 and the wait lists only through a register, so the loop
from S3 to S0 takes two cycles. The kill itself flushes S1 and S2 in its own
cycle. In the next cycle S0 issues nothing, the port request that S0 issued in
the kill cycle is squashed from S1, and the killed requests return to the replay
ring or to their owner's wait list, followed by the squashed one. Wait-list
appends and splices decided in S3 are applied in the same registered cycle. An
owner with an append in that cycle is not released. S0 takes a request from its
queue whenever its hold register is empty. A request that S1 cannot take in that
cycle waits in the hold register and enters S1 first, so no queue pointer
depends on S3's hold.

The stages before the data array carry no line data. From S0 to S2 a port
request carries only its line and its wait buffer entry. Its other fields
(operation, atomic fields, the beats it reads, a word enable mask and a
whole-word flag) are written to the wait buffer's header RAM at arrival, read in
S1 at the request's entry like the tag array, and merged into the request in its
first S2 cycle, so S3 and the data stages see the whole request. Its mask, store
data and compare value stay in the wait buffer's data RAM, written once at
arrival. The data RAM has one read port. The fill path has it by
default, and a store or atomic that hits in S3 takes it after waiting one
cycle, so S3 never waits longer than that. The data read in S3 arrives with the
request in S4. A read-modify-write carries it through S5 and S6 to the merge.

A store that covers whole words writes them directly, because each word column
has a separate write enable. A partial-word store or an atomic on a hit reads the
line and writes it back, using the data array twice. Younger requests to that
line are held out of S1 to S6 until the write. A scrub holds its line the same
way from its read to its write. A way with a read-modify-write or a scrub in
flight is barred from victim choice.

Each tag entry is stored twice, and each copy has SECDED bits. A correctable
error in the first copy rewrites both and replays. An uncorrectable first copy is
repaired from the second, keeping the line and its state. Only when both copies
are uncorrectable is the way invalidated.

S2 decodes every way, so it registers a corrected entry and an error flag for
each way, and S3 repairs all of them with one write. The tag write port takes
an entry per way for this, and the S3 output register, the bypass registers and
the encoders in front of the arrays are one per way. A write from elsewhere
into a way clears that way's flag, and one into the lowest way with an error
clears them all, because that way carries the report. S3 selects between the
repair and its ordinary one-way write by the registered error flag, and the
count of repaired ways for the error log is formed beside the decision from
registered flags.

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
       GrantPending snoop is parked in the MSHR it names. An MSHR keeps no line
       of its own. Its fill entry stays valid while it is, so the request takes
       the fill entry's line when it is sent, and a GrantPending snoop is held
       when the S2 fill match hits the entry of the MSHR it names.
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
       (set, way, tag entry and line) and its offer are registered. An entry
       offers its install in the cycle after it performs its last waiter, or
       after it has no waiter left to perform, unless in that cycle it is
       granted, a snoop parks in it, its copy is lost or a waiter joins its
       list. In that cycle the line and wait list head of the next ready
       entry are read, and that entry takes the fill path in the cycle the
       install is first offered, while the install waits for its slot. A line therefore costs the
       fill path one cycle a waiter. One install is offered at a time, so an
       entry that ends its list while another install is offered waits for
       that grant. A waiter that joins an entry after it has handed on the fill
       path re-enters after the install. A snoop that parks in it, or the loss
       of its copy, cancels the install, and its line is written back to the
       fill buffer before the entry can be taken up again. The install holds
       S3 only for an op that writes a tag, a snoop or a line operation.
   * - wait buffer
     - ``MSHRS/BANKS + 8`` entries per bank. The line, list pointers and
       flags are held in flops, since the replay ring is matched on the line
       every cycle. The other request fields are held in two header RAMs with
       the same contents, one read for S1 and one for the fill path, and the
       mask, store data and compare value in one data RAM. An allocation is
       written to the entry and the RAMs a cycle later from registers, and the
       entry counts as taken in between. A request to a line
       with an MSHR, fill or victim entry joins that entry's wait list in
       arrival order, even if it would hit. Waiters the grant does not satisfy
       replay with everything behind them. The fill path reads its header RAM,
       and the data RAM when S3 leaves it free, at the head its own pop leaves
       (the next entry's head when the pop empties the list), and uses the
       result only if that entry is still the head in the next
       cycle. The header RAM is read every cycle, so
       a waiter waits a cycle for its header only after a change of the head
       that the fill path's own pop or pick did not cause, such as an append to
       an empty list.
   * - victim buffer
     - Eight entries per bank. Dirty host-memory victims leave as DirtyEvict,
       dirty device-memory victims (either bias) as master writes, maintenance
       cleans of host lines as WbClean. An entry stays until WbAck or the write
       response, answers snoops with data and holds later requests to its line.
       Clean victims are dropped silently. The lines are held in a RAM. A snoop
       answered from a victim entry reads it in S5, and a line written by S6 in
       that cycle is taken from S6 instead. DirtyEvict data streams from the RAM
       in the cycles the snoop reads leave free.

Wait lists and resource waits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A fill entry drains once it has installed its line, and a victim entry once it
has its WbAck or write response. The head of a draining entry's wait list then
re-enters at S0, and the entry frees when its list is empty. One re-entry is in
flight at a time. The next owner is chosen round robin over the draining fill
and victim entries alike, from a registered pointer that moves past each owner
taken. The choice is registered as well, so the owner tables stay off the S0
pick, and it is taken only while its owner still drains and its list holds a
waiter.

S3 kills a request that finds no MSHR, fill entry, victim entry or way of its
set, and records which of these it lacks. The resource waits are:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Request killed
     - Wait
   * - head of a draining list
     - It returns to the front of its list, and its owner sits out the choice
       until a resource of a kind it lacks is released. The other draining
       lists re-enter meanwhile.
   * - fresh or replayed request
     - It goes to the replay ring, and the ring stops until a resource of a
       kind it lacks is released.

An MSHR is released by its last data beat, a fill or victim entry by its free,
and a way by a fill of the bank that settles or gives its line up. A release
reaches the wait flags a cycle late, as it reaches the free MSHR and fill
picks, so a request killed in the cycle that sees a release of a kind it lacks
does not wait.

Three rules keep the draining lists from waiting on one another:

- When no fill entry is free for it, the head of a draining fill list that
  needs one (a store behind GrantS that needs an Upgrade, or a request whose
  line a snoop took after the fill) takes the entry it drains from and stays at
  the head of that list.
- When S3 can count on no free victim entry, the head of a draining victim list
  that needs one for its own dirty eviction takes the entry it drains from, and
  the rest of that list moves behind it to the new fill entry of the same line.
- One victim entry is always spare, that is, free or closed. A request takes a
  victim entry only while two are spare, except the head of a draining fill
  list and a flip's operation (D build), which may take the last one and then
  close it. A flip's operation may because the misses to its page stay in
  their MSHRs until the flip ends. A closed entry takes
  no waiters. A request to its line is killed and waits for a victim entry
  release, so the entry frees at its WbAck or write response whatever the wait
  lists do. It frees then even while another owner of its line drains, which
  holds an open entry back. S6 closes the entry it takes while two or fewer are spare, because
  S3 can take one in the same cycle.

With these rules no cycle of waits remains. MSHRs and ways free on the home's
answers and the fill path alone, without waiting on a wait list. The head of a
draining fill list never waits for a fill entry, and that of a draining victim
list never waits for a victim entry. A fill list's head that lacks a victim
entry finds a free one, or a closed one that frees on its acknowledgement, so
the draining fill lists always empty and their entries free. The heads of
draining victim lists and the replay ring then wait only for resources that
free on their own or with the fill lists.

The bank checker asserts that a draining owner that does not sit out re-enters
within 64 cycles for each owner of the bank, and that a replay ring that has not
stopped issues its head within 256 cycles. The first allows one pass from S0 to
S3 with S3's holds, and the S0 slots that snoops, the ring and the port's turn
take first, for each owner ahead in the round robin. These counts stop while an
owner sits out or the ring waits, so the checker also asserts that no owner or
ring waits for an MSHR or a fill entry while the free pick of that kind has
shown one for three cycles, which a lost wakeup would cause. It also asserts
that one victim entry is spare and that a closed entry has no waiters.

Device memory lines (D build)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A line whose page is in the device window is a device memory line. The bank
compares the line with the window that ``sea_regs`` drives, which ends at
``DEV_BASE + 2^24`` at most, when an MSHR or a victim entry is allocated and keeps
the result with the entry.

An MSHR of a device memory line starts without a bias. Before it can be sent it
asks ``sea_bias`` (``sea_bias_bank_if``), one lookup in flight per MSHR and one
new lookup a cycle per bank. A host-bias answer sends the request to the home as
for host memory. A device-bias answer reads the line over ``sea_devmem_bank_if``
instead. Its two beats enter the fill buffer through the port the grant data
uses, and the first beat counts as a grant of E with data, so the fill path
installs E, or M after a store or atomic, with the owner bit set to device. A
device beat is taken only in a cycle in which no link grant or data beat enters
the bank, and ``fill_ready`` holds it in ``sea_devmem`` otherwise.

Every fill buffer entry is compared each cycle with the two pages that the flip
contexts mark. An MSHR whose entry matches is not sent to either memory and does
not look up. If it is not yet sent, it also drops the bias it had, and asks again
once the mark is gone. An answer to a lookup that was dropped in this way is
ignored, so no miss leaves under a bias that a flip has changed. A lookup or a
read that has been offered is held until it is taken, a mark on its page
included. The answer to a lookup taken under a mark is ignored as above, and a
read on offer keeps its device bias and counts as sent, so a flip's flush of its
line waits for its fill. A flip's clean-invalidate that meets a miss of its line
which the mark holds unsent completes at once without touching it, since that
miss would otherwise wait for the flip. One that meets a miss already sent to
either memory waits for its fill, as maintenance does. A flip's operation never
waits behind another request of its line, because that request may wait for an
MSHR that only the end of the flip frees. S2 knows a flip's operation by the
flag that its wait entry registered at allocation, and its owner match skips
fill entries that have settled and victim entries that are acknowledged, so the
operation acts on the cached line ahead of their waiters. Where it must wait, S3
puts it at the front of the owner's list through the path that returns killed
re-entries, so it re-enters first when the entry completes, and a fill path that
meets it at the head treats it as a waiter the grant does not satisfy. It is not
held behind requests of its line that wait in the replay ring either. The
requests it passes are performed after it, a miss among them under the new bias
once the flip ends. ``sea_bank_flip_wait_checker`` asserts that no list holds a
flip's operation behind another waiter. For the same reason a killed or
squashed flip operation returns to the front of the ring, ahead of the other
requests of its kill, and one at the head of the ring is issued while the ring
waits for a resource. It waits only after it was itself killed for a victim
entry.

A dirty victim of a device memory line, in either bias, is written to device
memory, and so is the victim entry of a clean or clean-invalidate of such a line.
The victim buffer reads the line from its RAM once, in a cycle that snoop answers
and the DirtyEvict stream leave free, holds it in a register and offers beat 0
and then beat 1 on ``wr_*``. The entry then waits for ``wr_done`` as a host
victim waits for WbAck, and a line operation's done follows ``wr_done`` by a
cycle, or more while WbAcks of operations take the done output. If a SnpInv answer takes the data of an entry
whose second beat has been taken, the bank sends ``cancel`` for it, unless the
write's done has already arrived. A snoop that finds a device-bias line in the
cache is logged as a protocol error and answered RspI, and the line is kept.

Line operations
~~~~~~~~~~~~~~~

Maintenance and the two flip contexts send line operations to a bank on
``sea_bank_op_if``. A per-bank ``sea_bank_op_arb`` in ``sea_top`` merges the
sequencers of a bank round robin. Input ``i`` carries operations of source ``i``
(``OP_SRC_MAINT``, ``OP_SRC_FLIP_SW``, ``OP_SRC_FLIP_HOST``) and gets back the
``done`` pulses of that source. The pointer moves only when the bank takes an
offer, and a sequencer holds its offer until it is taken. The arbiter holds its
own offer to the bank until it is taken as well. Flip operations go first among
new offers, and a maintenance operation is offered only while the bank signals
``maint_room``, which only the taking of that offer can clear, so a
maintenance offer never stands in front of a flip's operations for longer than
the bank takes to accept it. The arbiter counts every flip operation the bank
takes after a maintenance operation (``flip_run_q``), because each of them can
stand ahead of the next one: a flip taken while that one waits at the arbiter,
while the one before still sits in the bank's input register with
``maint_room`` low, as an offer held past the return of the room, or before the
sequencer offers again. At ``FLIP_RUN`` (4) a waiting maintenance operation is
offered next, and its taking clears the count, so flips back to back cannot hold
a maintenance command. The count stops at ``FLIP_RUN``, and flips are still
offered while the room stays down, because a maintenance operation that waits in
the input register for wait entries can depend on a flip's operations to free
them.

The bank takes operations in ``sea_bank_ops``. An operation enters through a
two-entry input register, whose ready is a flop, so it is offered to the wait
buffer a cycle after the bank accepts it. An operation by line address takes
a wait buffer entry as it leaves that register and waits for S0 in a two-entry queue. The
entry holds the operation as the request opcode (CLEAN, INV or CLEAN_INV) and its
source in the port field. The operation and the port share the wait buffer's one
allocation in turns while both want it. An operation is allocated only while no
port request waits in the bank's arrival queue, and port requests are held back
while it waits, because it goes ahead of them at S0 and the order of allocation
is the order of the line. In the D build a port request or prefetch is taken
only while more than two wait entries were free in the cycle before, so one is
always left for an operation. Engine requests held by a flip's mark can
otherwise fill the wait buffer while that flip's flush still has lines to enter.
The queue's count is registered, so the bank takes an
operation a cycle while S0 takes them, and under the arbitration share at least
one every four cycles.

At S0 an operation is a request of the class that snoops and replays leave one
slot in four to, and it goes ahead of a port request there. From S0 on it is a
port request without data. It is killed and replayed with the requests around
it, joins the wait list of a fill or victim entry of its line in arrival order
(a flip's operation at the front, as described above for device memory lines),
and re-enters from that list after the fill or the WbAck. The fill path never
performs an operation. It treats one as a waiter the grant does not satisfy, so
the line is installed and the operation and everything behind it re-enter. An
operation is performed in S3 only when no MSHR, fill or victim entry holds its
line (a flip's operation also when those entries have completed or hold a miss
that it passes), and then acts on the line as the table gives. It takes no array slot
except for a writeback, and its completion travels through S4 to S6 as a data
command that frees its wait entry at S6.

.. list-table:: Line operations in S3
   :header-rows: 1
   :widths: 22 26 52

   * - Operation
     - Line in the cache
     - Action, and when ``done`` is sent
   * - any
     - absent
     - nothing, done from S6
   * - CLEAN
     - S or E
     - nothing, done from S6
   * - CLEAN
     - M
     - the line is copied into a new victim entry marked WbClean and the way is
       written E, done at the entry's WbAck
   * - INV
     - S, E or M
     - the way is written invalid, done from S6 with ``done_error`` if the line
       was poisoned
   * - CLEAN_INV
     - S or E
     - the way is written invalid, done from S6
   * - CLEAN_INV
     - M
     - the line is copied into a new victim entry (DirtyEvict) and the way is
       written invalid, done at the entry's WbAck

A writeback takes a victim entry. Without one the operation is killed and
waits as a miss does. The head of a draining victim entry's list takes the
entry it drains from, and one at the head of a fill entry's list may take the
last spare entry. An acknowledged victim entry is chosen to start draining
round robin, past one whose line another owner still drains. The copy reads
the data array in S4 like an eviction. An
uncorrectable error found there poisons the entry's data, is logged as
ERR_DATA_UE, and a clean then writes the way invalid in S6, so the line is
dropped as the error handling asks. The entry's poison at the WbAck gives
``done_error``. A WbClean entry answers snoops with data and holds later
requests to its line until its WbAck, which covers a clean followed by a silent
eviction of the line it kept.

A set/way operation is held in a register of its own and enters S0 ahead of the
queue, with its set in place of a line and no wait entry. S1 reads the set's
tags. In S3 an invalid way completes it from S6, and a valid way sends the line
address found back to the register, which then takes a wait entry and queues it
as an operation by line. A tag error in S3 sends the set/way operation back to
be issued again after the repair. No other operation is accepted while a set/way
operation is held.

Completions come from S6 and from the WbAck of a victim entry that an operation
made, at most one each a cycle. They enter a 16-entry queue whose head drives
``done``, ``done_source`` and ``done_error``, one pulse a cycle. At most one
operation passes S3 a cycle and eight victim entries can owe a completion, so
the queue never holds more than twelve.

The additions hold no line data: the queue (line and wait index), the set/way
register (set, way, line found, opcode and source), three bits per victim entry,
and the completion queue of three bits an entry, about 260 flops a bank against
the 14,077 of the default build's bank (counted from the RTL, not synthesized).

The bank checker stamps every wait entry at allocation, operations included, and
checks that an operation is performed in S3 only when every older request to its
line has been performed, and only when no fill or victim entry holds its line
(or, for one that re-enters from a wait list, only draining ones, and for a
flip's operation only settled fill entries, acknowledged victim entries and the
misses it passes). It counts
accepted operations against ``done`` pulses, checks that a writeback's
completion comes with the WbAck of a victim entry that an operation made and
that every such WbAck gives one, and that the completion queue never overflows.

Prefetches and probes
~~~~~~~~~~~~~~~~~~~~~

Each bank takes one ``sea_pf_req_if`` from the stride unit, one from the walker
unit and one ``sea_pf_probe_if`` from the walker unit. Each enters through a
two-entry input register whose ready is a flop, and the intake picks among the
registers' heads. In a cycle without a port request, one of them (a probe
first, then the walker's prefetch, then the stride unit's) takes a wait buffer entry and the arrival queue like a port
request, and goes down the pipeline as a port request with operation PREFETCH
or PROBE. A probe carries its tag in the port and transaction fields and its
word index in the atomic offset. No intake is made while four or fewer wait
entries are free (by a count one cycle old), so prefetches never take the last
entries from port requests. That count also implies a free entry, so the intake
waits for neither the free entry search nor the D build's room check. The
windows and ``PF_CTRL.RESERVE`` are read through registers of the bank. A line
outside both windows is dropped at intake, and a probe of it answers DROPPED.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - S3 finds
     - PREFETCH
     - PROBE
   * - an MSHR, fill or victim entry
     - discarded, not counted
     - joins the wait list, answered when the entry serves it
   * - a hit
     - discarded, not counted
     - array read, answered from S6 with the word, POISON on a poisoned line
   * - a miss, more than ``PF_CTRL.RESERVE`` MSHRs free
     - allocates like a load miss, asks RdShared
     - allocates like a load miss, asks RdShared, answered by the fill
   * - a miss, no MSHR beyond the reserve
     - dropped and counted
     - dropped and counted, answers DROPPED

The reserve is compared with a registered count of free MSHRs less the
allocation of the cycle before, so the test never passes on a stale count. A
prefetch or probe waiter is satisfied by any grant, performs nothing on the
line and leaves the fill state as it is. Neither produces a port response: S6
and the fill path pass a probe's result to an eight-entry answer queue and drop a
prefetch's. A bank takes a probe only while fewer than eight of its probes are
unanswered, so the answer queue always has room.

Each fill entry records whether a prefetch or probe allocated it, with the
stream ID, source and allocation cycle, and whether a demand request has joined
it. An entry allocated by a prefetch that no demand joined installs its line
with the prefetched flag, source and stream ID in the tag entry (six bits more
per way than without the stream ID). A demand hit on a flagged line clears the
flag with a tag write in S3.

Training events and counter pulses come from S3, except the late count and
an unused line that S6 drops:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Cause
   * - demand miss
     - a load, store or atomic allocates an MSHR (Upgrades included). The
       latency sample is the cycles from allocation to the last fill beat of a
       demand-allocated entry.
   * - demand merge
     - a load, store or atomic joins a prefetch fill entry that no demand joined
       before and that has not installed. The training event leaves at once.
       The entry keeps a late-pending flag and the hidden cycles, those from the
       prefetch's allocation to the demand's S3.
   * - late count
     - a fill entry with the late-pending flag settles after the fill path
       performed a demand waiter of it or installed its line. An entry that
       settles without either (a parked snoop took its copy) drops the flag,
       and its demand waiters miss again on re-entry.
   * - first use
     - a load, store or atomic hits a flagged line. Hidden cycles are the bank's
       average fill latency of prefetch entries (average of eight), not the
       line's own.
   * - unused
     - S3 invalidates a flagged line, as a victim, under SnpInv or by a line
       operation, or S6 drops one for an uncorrectable data error (a walker
       probe's read). S3 passes the hit way's flag, source and stream to the
       data stages for this.

``issued`` pulses when a prefetch or probe allocates an MSHR. The pulses and
hidden cycles go to the registers through one register stage, while the
events pass a four-entry queue that sends one a cycle through an output
register. Fill completions come from the link response, so they are registered
before the latency sample and the prefetch fill average are formed. S6's unused
report enters through a register. At most three events arise in one cycle (a
demand miss that evicts a flagged line, and S6's report), and an event that
finds the queue full is dropped and counted with the bank's drops. S6 holds S3
in the cycle of its tag write, so at most two unused reports meet, and the
unused pulse carries one of them to the next cycle. A late count and a first
use in one cycle add their hidden cycles, held at 16 bits.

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
   * - ``ctrl``
     - ``err_report_t``, ``bank_events_t``
     - Error reports of S3, S6, the fill path and stray link messages pass a
       four-entry queue, one a cycle, and leave through a register. A report
       that finds the queue full is dropped and pulses ``err_lost``. Event
       pulses and the injection's ``inj_done`` are registered, so ARM clears a
       cycle later than the injection. The arrays apply one injection per arm,
       so the arm's extra cycle injects nothing.

Host agent
----------

The host agent holds one transmit credit counter per device-to-host channel and
registers every link output. Each cycle it sends at most one request, one snoop
answer, one data beat and, in the D build, one host response. Requests are
chosen round-robin over the link requests of the banks and BiasAcquire from the
device memory unit, which carries the all-ones tag. LinkReset goes out alone
before the link is up. Snoop answers are chosen round-robin over the banks.

Data arrives as beats, never as whole lines. Each bank offers snoop data and
writeback data on two beat streams, and the device memory unit offers host read
data on a third. A bank sends beat 0 before beat 1 of a line, and a header may
reach the agent before or after its beats. The agent keeps no line in flops.
The d2h DATA arbiter takes one beat a cycle while a data credit is available.
Snoop beats of any bank go first, round-robin over the banks. Otherwise
writeback beats (round-robin over the banks) and host read beats take turns.
A beat is taken only from the head of its stream, so the beats of one line leave
in order, and lines of different streams may interleave.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Port
     - Type
     - Use
   * - ``lreq[BANKS]``
     - ``sea_lreq_if``
     - link request headers of the banks, valid and ready
   * - ``snp[BANKS]``
     - ``sea_snp_if``
     - snoops to the banks and their answer headers
   * - ``snp_data[BANKS]``
     - ``sea_ldata_if``
     - forwarded snoop data beats, kind 1, snoop ID in tag bits [3:0]
   * - ``wb_data[BANKS]``
     - ``sea_ldata_if``
     - DirtyEvict and WbClean beats, kind 0, the writeback's link tag
   * - ``lrsp[BANKS]``
     - ``sea_lrsp_if``
     - responses and grant data beats to the banks, sunk every cycle
   * - ``dev``
     - ``sea_hostmem_if``
     - D build: host requests, host write beats, host responses, host read
       beats, BiasAcquire and BiasGrant. Tied off in the H build.
   * - ``err``
     - ``sea_err_if``
     - protocol errors for the error log

Ingress registers each channel once. Responses and grant data are routed by
the bank field of the tag. BiasGrant with the all-ones tag becomes a pulse on
``dev.bias_grant``. Host requests and host write beats go to the device memory
unit, which sinks them every cycle and returns one ``req_free`` pulse per freed
entry as an h2d REQ credit. Responses, grant data and host write data return
their credits as they are delivered. A response or grant beat that names no bank,
a BiasGrant with another tag, and host write data or BiasGrant in the H build
are dropped and reported as protocol errors. In the D build a BiasGrant is passed
on only while a BiasAcquire sent by the device has no BiasGrant yet, and is
otherwise dropped and reported in the same way. The H build ignores h2d REQ.

Snoops are routed by line to their bank through a snoop buffer of
``H2D_SNP_CREDITS`` (8) entries, with one index queue per bank so that a busy
bank does not hold up the others. A snoop keeps its credit while the bank holds
it. The agent records per snoop ID whether the answer header and the last data
beat have been taken, and the credit returns once the last of them is on the
link. The link reset sequence waits for the sweep, sends LinkReset, drops ingress
until LinkResetAck and then raises ``link_up``.

Device memory and bias (D build)
--------------------------------

``sea_devmem`` drives the 512-bit master and serves host requests to device
memory. ``sea_bias`` keeps the bias cache and runs the two flip sequencers. The
banks reach both units through one interface each per bank, the host agent reaches
``sea_devmem`` through ``sea_hostmem_if``, and ``sea_regs`` reaches both through
``sea_bias_regs_if``. ``sea_bias`` uses the master only through ``sea_devmem``.
In ``sea_top`` the registers' flip group drives ``sea_bias_regs_if`` (FLIP_CMD
with GO, FLIP_PAGE, the target, ``BIAS_BASE_*``), and STATUS.FLIP_BUSY shows
``flip_active``. ``sea_bias`` offers the line operations of both flip contexts
on one ``sea_bank_op_if`` per bank, and ``sea_top`` passes each to input 1
(OP_SRC_FLIP_SW) or 2 (OP_SRC_FLIP_HOST) of the bank's ``sea_bank_op_arb`` by its
source. The error reports of ``sea_devmem`` and ``sea_bias`` join those of the
host agent in ``sea_top_err_merge``, one report a cycle, on the error log's
agent input. A second report from one source while its first still waits is
dropped.

Device memory unit
~~~~~~~~~~~~~~~~~~

Every line address that enters the unit is turned into a device memory offset
(``line - DEV_BASE * 64``). Writes enter one write queue of 16 entries in the
order they are accepted: a victim or maintenance write when its second beat is
taken, a host write when its request issues, a table write when it is requested.
The queue entries carry the line address, the source and an index, never the
line's data. Victim beats are
written straight into two half-line RAMs indexed by ``{bank, victim}``, and host
write beats into two half-line RAMs indexed by host tag, with their byte masks and
poison. One beat 0 and one beat 1 from different banks can be taken in the same
cycle, so two or more banks together fill the master at one line a cycle.

The queue head issues when no write to its line is in flight, a write slot is
free and the AW and W register can take it. ``WRITE_SLOTS`` (64 by default) slots
hold the writes in flight, and the slot number is the AWID. The same compare
against the slots is the per-line hazard table: a write to a line with a write in
flight waits at the head for that write's response, so the slave never holds two
writes to one line. A write response frees its slot and produces the done of its
source: ``wr_done`` to the bank, HostWrAck to the host request, or the table write
done to the flip context. A write with SLVERR or DECERR is logged as
ERR_DECODE and completes normally.

Reads enter one read queue of 16 entries. Each read records the write order stamp
at its acceptance, and the head waits while any queued or in-flight write to its
line has an older stamp. ``READ_SLOTS`` (32) slots hold the reads in flight, and
the slot number is the ARID. Read data enters a one-line stage that sends a fill
as two beats to its bank, host read data as two d2h DATA beats, or the table line
to ``sea_bias``. A fill or a host read holds the stage for two cycles, or longer
while the bank or the d2h DATA channel is not ready, so reads return at most a
line every two cycles. A bank is not ready for a device memory beat in a cycle in
which a link response or grant beat for one of its MSHRs enters it, because the
link path has no ready. A bank that refuses a beat stops sending new requests
from its MSHR file (``stage_hold_q`` in ``sea_mshr_slice``) until the line's second
beat is in, so the line waits only for the answers to requests already on the
link. Victim writebacks are not held. ``m_axi_ruser[0]`` or an error response
poisons the beats, and an error response is logged as ERR_DECODE before the first
beat leaves.

A victim write cancelled by the bank is marked in a per-victim flag. When it
reaches the queue head it is dropped and reported with ``wr_done_cancelled``. A
write that has already left the queue completes normally, and a later write to the
line then waits for its response through the hazard check.

The host request queue has eight slots, one per h2d REQ credit. A request outside
the device window is logged as ERR_PROTOCOL and then served without device memory:
a HostRd with poisoned zero data, a HostWr with HostWrAck alone. Every other
request asks ``sea_bias`` for a decision. It is served, or parked until the next
flip ends, when it asks again. A slot issues only when no older slot holds its
line, so requests to one line are served in arrival order while other lines and
pages pass. A HostWr issues once both data beats are in, and one whose masks are
empty is acknowledged without a write. A slot is freed, and its credit returned,
when its response is loaded into the d2h RSP register. BiasGrantAck takes that
register ahead of host responses.

Bias unit
~~~~~~~~~

The bias cache is looked up by the banks, by the host request queue and by the
two flip contexts, one request a cycle, round robin. The lookup takes three
stages. The first registers the request, the second computes the page's table
position and reads the tag and data RAMs, and the third compares the four tags. A
hit answers at once. A miss stalls the pipeline, reads the table line through the
read queue of ``sea_devmem``, installs the word in an invalid way or the next way
of a round-robin pointer, and then answers. An update (the table write of a flip)
changes the page's bit in the cached word, writes the row back and sends the new
64-bit word to the write queue with byte strobes for that word. A table read with
an error response or poison is logged as ERR_BIAS_TABLE, is not installed, and is
answered as host bias. A ``config_write`` pulse clears every valid bit, and a
fill in progress at that time is not installed.

For a host request the unit decides as follows. A page marked by a flip to host
bias parks the request. A page marked by a flip to device bias is served. Any other
page is served in host bias, and in device bias the request is parked and, if the
host context is free, a host flip of the page starts in the same cycle.

Each flip context runs the same sequence. It marks its page and looks up the
page's bias, and a page already in the target bias ends the flip at once. It then
issues the page's 64 clean-invalidates, each to the bank that owns the line, one a
cycle per bank, and counts the dones that carry its source. A flip to device bias
sends BiasAcquire and waits for BiasGrant. The context then updates the table
through the cache, waits for the write response, sends BiasGrantAck for a flip to
device bias, clears its mark and pulses ``flip_release``. The software context
waits before its lookup while the host context holds the same page, and the host
context never starts on a marked page, so one page has one flip at a time. When
both contexts flush the same bank they take turns. A table read error during a
flip counts as host bias: a flip to host bias then ends at once, and a flip to
device bias whose update cannot read the table word ends without writing it.

A flip to host bias of a page with all 64 lines dirty, at 40-cycle device memory
latency, takes 491, 226 and 211 cycles at one, four and eight banks in the unit
testbench (``make test``, test ``flip_time``), against ``T_flip`` without its
maintenance operations, 952, 424 and 376 cycles, because no maintenance runs
there. Its bank stand-ins take a line operation every cycle, so the arbitration
share is not part of that figure.

Interfaces
~~~~~~~~~~

``sea_devmem_bank_if``, one per bank (modports ``bank``, ``dev``, ``mon``). Lines
are link line addresses. Valid/ready pairs follow the AXI handshake rules.

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 60

   * - Signal
     - From
     - Width
     - Meaning
   * - ``rd_valid``, ``rd_ready``
     - bank, dev
     - 1, 1
     - read of a device-bias line for a miss
   * - ``rd_line``, ``rd_mshr``
     - bank
     - 42, 7
     - the line and the MSHR that waits for it
   * - ``fill_valid``, ``fill_ready``
     - dev, bank
     - 1, 1
     - one fill beat, beat 0 then beat 1, taken in a cycle without a link data
       beat or grant for the bank
   * - ``fill_beat``, ``fill_mshr``, ``fill_poison``, ``fill_data``
     - dev
     - 1, 7, 1, 256
     - beat index, MSHR, poison and data
   * - ``wr_valid``, ``wr_ready``
     - bank, dev
     - 1, 1
     - one beat of a victim or maintenance write, beat 0 then beat 1 of one entry
   * - ``wr_line``, ``wr_victim``, ``wr_beat``, ``wr_poison``, ``wr_data``
     - bank
     - 42, 3, 1, 1, 256
     - line, victim index, beat index, poison and data, held on both beats
   * - ``cancel_valid``, ``cancel_victim``
     - bank
     - 1, 3
     - a SnpInv answer took the entry's data, sent only after its beat 1 was taken
   * - ``wr_done``, ``wr_done_victim``, ``wr_done_cancelled``
     - dev
     - 1, 3, 1
     - one pulse per accepted write, after its write response or when it was
       dropped by a cancel

``sea_bias_bank_if``, one per bank (modports ``bank``, ``bias``, ``mon``).

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 60

   * - Signal
     - From
     - Width
     - Meaning
   * - ``lookup_valid``, ``lookup_ready``
     - bank, bias
     - 1, 1
     - bias lookup for an MSHR of a device window line about to be sent
   * - ``lookup_line``, ``lookup_mshr``
     - bank
     - 42, 7
     - the line and the MSHR
   * - ``answer_valid``, ``answer_mshr``, ``answer_device``
     - bias
     - 1, 7, 1
     - the answer, sunk every cycle, tagged by MSHR, 1 for device bias
   * - ``dev_window``
     - bias
     - 72
     - the device window, which decides whether a line is device memory
   * - ``mark_valid``, ``mark_page``
     - bias
     - 2, 2 x 36
     - the page each flip context holds (index 0 software, 1 host)

An MSHR whose page is marked is not sent. An answer is stale if a mark on its
page was raised after the lookup was accepted, and the MSHR then looks up again
after the mark clears, so no miss is sent under a bias that a flip has changed.

``sea_bias_regs_if`` (modports ``regs``, ``bias``, ``devmem``).

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 60

   * - Signal
     - From
     - Width
     - Meaning
   * - ``dev_window``, ``bias_base``
     - regs
     - 72, 48
     - device window and bias table offset
   * - ``config_write``
     - regs
     - 1
     - a write to ``BIAS_BASE_*`` or ``DEV_*``, which empties the bias cache
   * - ``flip_go``, ``flip_page``, ``flip_target``
     - regs
     - 1, 36, 1
     - a FLIP_CMD write with GO, the page from FLIP_PAGE, the target bias
   * - ``flip_refused``
     - bias
     - 1
     - pulse, the command was refused (busy or outside the window): sets ERROR
   * - ``flip_busy``, ``flip_done``
     - bias
     - 1, 1
     - FLIP_STATUS.BUSY, and a pulse that sets DONE and IRQ_STATUS.FLIP
   * - ``flip_active``
     - bias
     - 1
     - STATUS.FLIP_BUSY, either context runs
   * - ``bias_hit``, ``bias_miss``
     - bias
     - 1, 1
     - one pulse per bias cache lookup that hit or missed

``sea_bias_devmem_if`` connects the two units: table line reads and their data,
table word writes and their done by context, the host request decision by queue
slot with the ``flip_release`` pulse, and BiasAcquire, BiasGrant and BiasGrantAck,
which ``sea_devmem`` passes to ``sea_hostmem_if``. Each unit reports errors on a
``sea_err_if`` of its own. ``sea_bias`` drives one ``sea_bank_op_if`` per bank with
clean-invalidates by line whose source is OP_SRC_FLIP_SW or OP_SRC_FLIP_HOST, and
counts the dones of its own sources.

Prefetch
--------

Two units prefetch for the banks. ``sea_pf_stride`` trains stride engines on the
banks' training events and issues prefetches a fixed number of lines ahead of
each stream. ``sea_pf_walker`` takes walker hints from the ports and walks the
hinted linked structure through probes to the banks. Both are standalone units
with the interfaces below. Prefetches and probes take lines readable only and
yield to demand misses at the bank, as the interface specification states.

Interfaces
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Interface
     - Direction
     - Content
   * - ``sea_train_if``
     - bank to stride unit, one a bank
     - ``valid`` and ``train`` (kind, source, stream ID, line) for a demand
       miss, a demand merge into a prefetch MSHR, a first use of a prefetched
       line or an unused eviction of one. ``issued`` pulses when a prefetch or
       probe allocates an MSHR. ``hidden_valid`` and ``hidden_cycles`` give the
       latency hidden by a used or late line. ``latency_valid`` and
       ``latency_cycles`` give the latency of a completed demand miss.
       ``used``, ``late``, ``unused`` and ``demand_miss`` pulse for each count
       before the bank's event queue, and ``dropped`` counts the bank's drops
       of the cycle. No ready: the unit queues or drops.
   * - ``sea_pf_req_if``
     - stride unit or walker unit to bank, one a bank
     - ``valid``, ``ready`` and ``req`` (line, stream ID, source). A unit only
       drives a line of the interface's bank. Each unit has its own set, and a
       bank takes both.
   * - ``sea_pf_probe_if``
     - walker unit to bank, one a bank
     - ``valid``, ``ready`` and ``probe`` (line, 64-bit word index within the
       line, stream ID, tag). The tag holds walker, walk generation, node slot
       and pointer index and is returned unchanged.
   * - ``sea_pf_answer_if``
     - bank to walker unit, one a bank
     - ``valid``, ``ready`` and ``answer`` (tag, status, 64-bit word). Status is
       OK, POISON or DROPPED (no MSHR under the reserve, or the line is outside
       the map). Answers may come in any order.
   * - ``sea_pf_hint_if``
     - port to walker unit, one a port
     - ``valid``, ``ready``, the 256-bit descriptor beat and the stream ID. The
       hint is queued or dropped in the cycle after ``ready``, and the port
       answers OKAY after the handshake.
   * - ``sea_pf_use_if``
     - stride unit to walker unit
     - ``valid``, stream ID and line of each first use or demand merge of a
       walker prefetch, as taken from the training queues.
   * - ``sea_pf_ctrl_if``
     - registers and each unit
     - ``fields`` (PF_CTRL, PF_DISTANCE.MAX and AFFINITY, both windows) to the
       units; ``count`` (per-cycle counter increments) and ``latency`` (the
       measured miss latency, PF_DISTANCE.LATENCY) back. The walker unit drives
       ``latency`` to zero.

``count`` carries increments for CNT_PF_ISSUED, CNT_PF_USED, CNT_PF_LATE,
CNT_PF_UNUSED, CNT_DEMAND_MISS, CNT_LAT_HIDDEN and CNT_PF_DROPPED. The stride
unit derives the first five and the hidden latency from every training event
and sample as it arrives, before its queue. It adds its dropped training events
to CNT_PF_DROPPED, and the walker unit adds its dropped hints, pointers and
frontier nodes.

In ``sea_top`` the registers take the first six counts from the banks' pulses on
``sea_train_if``, which are counted before any event queue, and the drops as a
count a cycle from each bank and from both units' ``count.dropped``. The
remaining fields of the units' ``count`` are not read. ``sea_top`` builds
``pf_ctrl_t`` from the register fields and the windows and gives it to both
units and to every bank. The ports pass well-formed hints to the walker unit on
``sea_pf_hint_if``. A hint's W beat is held with its line, and the line, which
completes with OKAY, leaves only after the handshake.

Stride unit
~~~~~~~~~~~

Each bank's events enter a four-entry queue in the unit. An event that finds its
queue full is dropped. One event a cycle is taken, round robin over the banks,
and the timestamp counts the events taken. Events pass a pipeline in order:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - T1
     - Stream ID compared against every allocated engine. Action: hit, allocate
       the lowest free engine, or PEM to the lowest-density engine. The engine
       record is read.
   * - T2
     - State machine, stride, predicted line, birth, death and length. The
       record is written. A record written in the cycle before bypasses the
       one read in T1.
   * - T3
     - Access interval average, stream age ``d - b + 1``.
   * - T4
     - Density and prefetch-ahead distance, written to the engine.

Walker source uses and merges go to ``sea_pf_use_if`` and train no engine. A
miss or a stride source event trains the engine keyed by its stream ID. An event
that finds no engine and is not a miss is discarded. When T2 finds its engine
freed by the event before, a miss allocates that engine instead.

The state codes are:

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - State
     - Code
     - Prefetches ahead
   * - OFF
     - 0
     - none, engine free
   * - SD, TC, AFD
     - 1, 2, 3
     - none
   * - LC1, HC1
     - 4, 5
     - 1
   * - HC2, HC4, HC6
     - 6, 7, 8
     - 2, 4, 6

Transitions follow the interface specification's table. A miss of the stream at
its predicted line (the last line plus the stride) is MP, and any other miss is
MU. A stride of zero or beyond ±2\ :sup:`15` lines is never measured, so an MP
always moves forward. Where the table says nothing, the engine keeps its state.
Each engine keeps the fields below and updates them as follows:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Fields
   * - allocation, a miss in AFD outside the window
     - stride 1 line, birth = death = now, length 1, interval cleared, last =
       the miss
   * - MP in SD or TC, MP in an active state, PU in AFD
     - length + 1, death = now, last = the line, interval sample, and the
       prefetch window restarts after the line
   * - PU in an active state
     - length + 1, death = now, last = the line, interval sample, one prefetch
       less ahead
   * - MU in SD or TC
     - death = now, last = the line, stride = the difference from the previous
       last line when it is non-zero and within ±2\ :sup:`15` lines
   * - a miss in AFD within the window (``now - death <= PF_DISTANCE.AFFINITY``)
     - birth = death = now, length 1, last = the miss, stride and interval kept,
       and the prefetch window restarts after the miss in HC1
   * - LM, PV, PEM
     - state only

The density of an engine is held as ``255 + code(l) - code(a)``, clamped to 0
to 255, where ``code(x) = 8 p + f`` with ``p`` the position of the leading one
of ``x`` and ``f`` the three bits below it. One step is an eighth of a binary
order of magnitude, and 255 is a density of one. A two-stage tree of registers
finds the allocated engine with the lowest density. Its first stage takes
groups of eight, its second the group minima, and a tie goes to the lower engine.
The minimum therefore reflects densities written about three cycles earlier.

The access interval of each engine and the miss latency are averages of eight,
held with three fraction bits: ``avg += sample - avg / 8``. The first sample
sets the average. Interval samples are the cycles between the engine's stream
accesses at T2. Latency samples come from the banks, one a cycle, and further
samples in the same cycle are skipped. The distance is the smallest ``d`` of 1
to 6 with ``d x interval >= latency``. The products are the interval shifted
and the sums ``2i + i``, ``4i + i`` and ``4i + 2i``, so no multiplier is
needed, and 6 is taken when none reaches the latency. Without an interval the
distance is 1. The distance is then limited by PF_DISTANCE.MAX and by the
state's number.

An engine in an active state issues while fewer prefetches than its distance
are outstanding beyond the stream's last access. An arbiter picks one engine a
cycle among those with room whose line's bank slot is free. The next cycle adds
the stride to the engine's next line and loads the bank's one-entry slot. An
engine waits while one of its events is in T2 to T4, so that a lower distance
takes effect before the next issue. Clearing PF_CTRL.STRIDE_EN turns every
engine off.

Walker unit
~~~~~~~~~~~

Hints are taken one a cycle, round robin over the ports, decoded and checked.
No hint or answer is accepted in reset.
A hint with zero or more than four offsets, depth zero, an offset that is not a
multiple of 8, address bits above 47 or a non-zero fourth word is dropped and
counted. A good hint enters the hint queue of four entries a port, or is
dropped and counted when the queue is full. An engine hints a few structures
ahead of the one it walks, so every port can have several hints waiting. While PF_CTRL.WALK_EN is clear, hints are
dropped uncounted, the queue is emptied and every walk stops. The queue head
goes to the walker serving its stream ID, which restarts, or else to the lowest
free walker, and waits while there is neither.

A walk starts with the node base at level 0 in its frontier, a 64-entry queue.
It holds the widest level below the last of a binary tree eight levels deep, so
only leaves, whose lines are prefetched anyway, are lost to overflow there.
A node leaves the frontier for one of four node slots when its level is below
the last used level plus the hint's depth, and when every busy slot holds a node
of the same level. Each slot probes the pointer word at every listed offset
(node addresses are taken as 8-byte aligned). Each answer that holds a non-zero
pointer inside the host or device window gives a child one level down, whose line
is prefetched and which enters the frontier. A child that finds the frontier full
is still prefetched, is not walked, and is counted. A zero pointer, or a POISON
or DROPPED answer, ends the branch. A pointer outside the map ends it and is
counted. A slot is freed when all its answers are in.

Each walk keeps the lines of the root and of its last sixteen children with
their levels. A use of one of them, arriving on ``sea_pf_use_if`` with the
walk's stream ID, raises the last used level to the node's level and restarts
the idle count. An answer to one of the walk's probes restarts it too, so a
walk hinted well ahead of its first use is not cut off while it still fetches. A walk stops when its idle count reaches PF_CTRL.WALK_TIMEOUT x
16 cycles, when its frontier and slots are empty, or when a new hint for its
stream restarts it. A restart flushes the frontier and slots and advances the
walk generation, and answers carrying an older generation are discarded.

Answers are taken one a cycle, round robin over the banks, while the four-entry
prefetch queue has room for the answers in flight. Probes and prefetches leave
through a one-entry slot per bank.

Assertions
~~~~~~~~~~

``sea_pf_stride_checker`` and ``sea_pf_walker_checker`` are bound to the units.
They check that valid and payload hold until ready on every prefetch and probe
output, that each request goes to the bank of its line, that engine states are
legal, that no two allocated engines share a stream ID, that no engine has more
than six prefetches ahead, that a frontier never holds more than 64 nodes and
is empty while its walker is idle, and that the prefetch queue is never pushed
when full. The queues are checked by the common FIFO checker.

Maintenance and registers
-------------------------

``sea_regs`` decodes APB4 with no wait states. Read data and PSLVERR are
registered in the setup phase, and a write takes effect in the access phase. A
written register keeps the bytes whose strobe is clear from its own read value.
Registers sit with the unit that uses them: MAINT_CMD to MAINT_SETWAY are held in
``sea_maint`` and everything else in ``sea_regs``. Counters add a registered
per-cycle sum of their pulse inputs, so an event shows in its counter two cycles
later. The ``irq`` pin is a flop fed by ``IRQ_STATUS & IRQ_ENABLE``.

``sea_maint`` runs one command at a time. An accepted GO loads, for every bank,
the first line of the range that the bank owns and the number of lines it owns
(the range length shifted by ``log2(BANKS)``). A set/way command loads a single
operation for its bank. Each bank has one offer on its ``sea_bank_op_if``. It
shows the bank's next line, which advances only when the bank takes it. A
round-robin arbiter raises one offer a cycle among the banks that have lines
left and whose offer is free or being taken, so a range leaves at one line a
cycle and a bank that keeps ``ready`` low holds back only its own lines. A count of operations taken
minus ``done`` pulses of source ``OP_SRC_MAINT`` ends the command once every
line has been taken and every operation is done. A refused command changes
nothing but MAINT_STATUS.ERROR.

Whether a range lies in a window is computed every cycle from the command and
window registers and registered, so the GO path sees one flag and no 43-bit
compare. The flag is current at GO because the APB write that carries GO has a
setup cycle after the last register write. In the H build ``sea_regs`` drives an
empty device window, which no range lies in.

Every unit takes the device window from one output of ``sea_regs``. Its limit is the
lesser of ``DEV_LIMIT`` and ``DEV_BASE + 2^24``, computed from the values being
written and registered in the same edge as ``DEV_BASE`` and ``DEV_LIMIT``, so the
units see a new window in the cycle after the APB write, as they see the other
registers. The ports' map check, the bank's choice of device memory, bias
lookups, host requests, flips, the maintenance range check and the walkers all
compare against this window and keep no end of their own. ``DEV_LIMIT`` reads back
as written. The offers reach each bank through input 0 of
the bank's ``sea_bank_op_arb``.

.. list-table:: Register block interfaces
   :header-rows: 1
   :widths: 22 12 66

   * - Signal
     - Direction
     - Meaning
   * - ``sea_regs_maint_if.write``
     - to sequencer
     - APB write of MAINT_CMD to MAINT_SETWAY in its access phase
   * - ``sea_regs_maint_if.offset``, ``data``
     - to sequencer
     - word offset from MAINT_CMD and the written image of the register
   * - ``sea_regs_maint_if.host_window``, ``dev_window``
     - to sequencer
     - the host window and the device window as the units see it, for the range check
   * - ``sea_regs_maint_if.read_data``
     - to registers
     - value of the register at ``offset``
   * - ``sea_regs_maint_if.busy``, ``done``, ``refused``
     - to registers
     - a command runs, a one-cycle pulse when it completes, a one-cycle pulse
       when a GO is refused
   * - ``sea_regs_flip_if.start``, ``target``, ``page``
     - to bias unit
     - one-cycle pulse of an accepted software flip with its target bias and
       page
   * - ``sea_regs_flip_if.bias_base``, ``config_write``
     - to bias unit
     - BIAS_BASE offset bits [47:3], and a pulse on each write of BIAS_BASE or a
       DEV window register
   * - ``sea_regs_flip_if.busy``, ``done``
     - to registers
     - any flip runs, a one-cycle pulse when the software flip ends
   * - ``sea_regs_pf_if`` controls
     - to prefetch units
     - PF_CTRL and PF_DISTANCE fields
   * - ``sea_regs_pf_if.latency``
     - to registers
     - measured miss latency, read as PF_DISTANCE.LATENCY
   * - ``sea_regs_pf_if`` events
     - to registers
     - per-bank pulses for issued, used, late, unused and demand-miss counts,
       per-bank hidden cycles (16 bits, added every cycle), and drop pulses from
       the banks, the stride unit (element BANKS) and the walkers (element
       BANKS + 1)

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
       55 bits, 51 in the default build) wide
     - ``fakeregfile_64x64`` or ``fakeregfile_128x64``, stacked in depth. The
       layout build (``d_pnr``), whose sizes are reduced from the layout
       corner's for cell count (interface specification, section Parameters
       and builds), has 4 ways of 128 sets and uses 8 ``fakeregfile_128x64`` a
       bank for the two copies.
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
   * - wait headers
     - two ``sea_ram_1r1w``, one entry per wait entry, the request fields other
       than the line (46 bits)
     - flops up to 1,024 bits, else ``fakeregfile_32x46`` (one per RAM in
       the default build)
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
     - one ``sea_ram_1p``, 256 x 256 (four ways of 64 bits), written as a whole row
       after a read, because the macro has no write mask
     - ``fakeram7_256x256``
   * - bias cache tags
     - one ``sea_ram_1p``, 256 x 40 (four 10-bit tags)
     - ``fakeram_256x64``
   * - device memory write data
     - two ``sea_ram_1r1w`` in ``sea_devmem``, one per half line, ``8 * BANKS``
       entries of 256 bits
     - ``fakeregfile_64x64``, tiled in width
   * - host write data
     - two ``sea_ram_1r1w`` in ``sea_devmem``, one per half line, 64 entries (one per
       host tag) of 289 bits (data, byte mask, poison)
     - ``fakeregfile_64x64``, tiled in width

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
     - Eight snoop credits, all to one bank, each forwarding two beats, give 33
       cycles to the last beat: 3 ingress, 3 for the arbitration share, a
       forced fill slot and the S3-to-S0 register, 7 pipeline, 2 answer path, 1
       DirtyEvict beat in flight, 16 snoop beats and 1 egress register. The
       interface specification gives the sum.
   * - flip
     - ``T_flip`` of the interface specification, 440 cycles in the default
       build at 40-cycle device memory latency
     - One table read, the arbitration share for 16 flushes in each bank and
       the 4 maintenance operations that can come between them, three rounds of
       eight victim entries per bank at one line a cycle on the master, and the
       table write: ``56 + 96 + 3 * 80 + 48``.
   * - prefetch
     - coverage at least 50%, accuracy at least 70%, default build
     - Hints are queued three structures ahead. Walkers stay ``depth`` levels
       ahead of use.
