Seaside-ACC interface specification
===================================

Seaside-ACC is a write-back, write-allocate cache between accelerator engines and
two kinds of memory. Host memory is reached over a credited coherent link to a
home agent on the host, and the cache keeps MESI coherence with it. Device-attached
memory (D build only) is reached over a 512-bit AXI4 master, and each 4 KiB page
of it is in host bias or device bias. Engines reach the cache through AXI4 slave
ports, and software controls it through APB4 registers. The block has one clock
and one synchronous, active-low reset.

This document specifies what is seen at the ports and registers. A reference
model and tests can be written from it alone. Lines are 64 bytes, addresses are
48 bits and pages are 4 KiB throughout.

Parameters and builds
---------------------

.. list-table::
   :header-rows: 1
   :widths: 18 30 12 40

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``CAPACITY``
     - 64 KiB to 2 MiB, a power of two
     - 512 KiB
     - data capacity in bytes
   * - ``WAYS``
     - 4, 8, 16
     - 8
     - associativity
   * - ``BANKS``
     - 1, 2, 4, 8
     - 4
     - banks, interleaved on the low line-address bits
   * - ``PORTS``
     - 1 to 8
     - 4
     - AXI4 slave ports
   * - ``MSHRS``
     - 8 to 128, a multiple of ``BANKS``
     - 96
     - miss slots, ``MSHRS/BANKS`` in each bank
   * - ``STRIDE_ENGINES``
     - 4 to 32
     - 16
     - stride prefetch engines
   * - ``WALKERS``
     - 1 to 8
     - 4
     - pointer walkers
   * - ``DEVICE_MEM``
     - 0 or 1
     - 1
     - 0 selects the H build, 1 the D build

Sets per bank are ``CAPACITY / (64 * WAYS * BANKS)``. The H build caches host
memory only. In it the device window, the bias registers and the flip registers
read as zero and ignore writes, the home sends no host requests, and the
``d2h_rsp`` channel and the device memory master stay idle (outputs zero). The D
build adds device memory, host requests to it over the link, and page bias.

.. list-table:: Size corners used by the tests
   :header-rows: 1
   :widths: 16 14 10 10 10 12 12 12

   * - Corner
     - CAPACITY
     - WAYS
     - BANKS
     - PORTS
     - MSHRS
     - ENGINES
     - WALKERS
   * - smallest
     - 64 KiB
     - 4
     - 1
     - 1
     - 8
     - 4
     - 1
   * - default
     - 512 KiB
     - 8
     - 4
     - 4
     - 96
     - 16
     - 4
   * - largest
     - 2 MiB
     - 16
     - 8
     - 8
     - 128
     - 32
     - 8
   * - layout
     - 64 KiB
     - 8
     - 2
     - 4
     - 96
     - 16
     - 4
   * - layout build (reduced)
     - 64 KiB
     - 4
     - 2
     - 2
     - 8
     - 4
     - 1

The layout corner is the requirements' 64 KiB two-bank build with the other
sizes at their defaults. ``make pnr`` lays out the layout build instead, whose
ways, ports, MSHRs, engines and walkers are reduced for cell count, and takes it
unit by unit. The layout corner itself is not laid out.

Ports
-----

All signals are sampled on the rising edge of ``clk``. Valid/ready pairs follow the
AXI handshake rules: a transfer happens in a cycle in which both are high, and a
source does not wait for ready before asserting valid. Link channels have no
ready and are flow-controlled by credits.

Clock and reset
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 60

   * - Name
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - the only clock, 533 MHz in the reference flow
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low, resynchronized inside by two flops

AXI4 slave ports
~~~~~~~~~~~~~~~~

Each signal is a packed array with one element per port, and port ``p`` uses
element ``[p]`` (for example ``s_axi_awaddr[p]``, 48 bits). Widths below are per
port. The ports carry no AxCACHE, AxPROT, AxLOCK or AxQOS, and exclusive
accesses are not supported.

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 60

   * - Name
     - Direction
     - Width
     - Meaning
   * - ``s_axi_awvalid``, ``s_axi_awready``
     - in, out
     - 1, 1
     - write address handshake
   * - ``s_axi_awid``
     - in
     - 6
     - write ID
   * - ``s_axi_awaddr``
     - in
     - 48
     - byte address
   * - ``s_axi_awlen``, ``s_axi_awsize``, ``s_axi_awburst``
     - in
     - 8, 3, 2
     - burst length minus one, bytes per beat as a power of two, burst type
   * - ``s_axi_awuser``
     - in
     - 9
     - [5:0] stream ID, [8:6] write opcode
   * - ``s_axi_wvalid``, ``s_axi_wready``
     - in, out
     - 1, 1
     - write data handshake
   * - ``s_axi_wdata``, ``s_axi_wstrb``, ``s_axi_wlast``
     - in
     - 256, 32, 1
     - write data, byte strobes, last beat
   * - ``s_axi_bvalid``, ``s_axi_bready``
     - out, in
     - 1, 1
     - write response handshake
   * - ``s_axi_bid``, ``s_axi_bresp``
     - out
     - 6, 2
     - write response ID and code
   * - ``s_axi_arvalid``, ``s_axi_arready``
     - in, out
     - 1, 1
     - read address handshake
   * - ``s_axi_arid``, ``s_axi_araddr``
     - in
     - 6, 48
     - read ID and byte address
   * - ``s_axi_arlen``, ``s_axi_arsize``, ``s_axi_arburst``
     - in
     - 8, 3, 2
     - as for writes
   * - ``s_axi_aruser``
     - in
     - 6
     - stream ID
   * - ``s_axi_rvalid``, ``s_axi_rready``
     - out, in
     - 1, 1
     - read data handshake
   * - ``s_axi_rid``, ``s_axi_rdata``, ``s_axi_rresp``, ``s_axi_rlast``
     - out
     - 6, 256, 2, 1
     - read ID, data, response code, last beat

APB4 and interrupt
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 60

   * - Name
     - Direction
     - Width
     - Meaning
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 select, enable and direction
   * - ``apb_paddr``
     - in
     - 12
     - byte offset of the register
   * - ``apb_pwdata``, ``apb_pstrb``
     - in
     - 32, 4
     - write data and byte strobes
   * - ``apb_prdata``
     - out
     - 32
     - read data
   * - ``apb_pready``
     - out
     - 1
     - high, with no wait states, except during reset and in the cycle after it
   * - ``apb_pslverr``
     - out
     - 1
     - error on an unmapped offset or a write to a read-only register
   * - ``irq``
     - out
     - 1
     - level interrupt, the OR of ``IRQ_STATUS & IRQ_ENABLE``, registered

Link, device to host
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 60

   * - Name
     - Direction
     - Width
     - Meaning
   * - ``d2h_req_valid``
     - out
     - 1
     - one request message this cycle
   * - ``d2h_req_opcode``
     - out
     - 4
     - request opcode (table of request messages)
   * - ``d2h_req_tag``
     - out
     - 13
     - link tag of the request
   * - ``d2h_req_line``
     - out
     - 42
     - line address, byte address bits [47:6]
   * - ``d2h_req_credit``
     - in
     - 1
     - one request credit returned this cycle
   * - ``d2h_snprsp_valid``
     - out
     - 1
     - one snoop answer this cycle
   * - ``d2h_snprsp_opcode``
     - out
     - 2
     - snoop answer opcode
   * - ``d2h_snprsp_id``
     - out
     - 4
     - ID of the snoop answered
   * - ``d2h_snprsp_credit``
     - in
     - 1
     - one snoop-answer credit returned
   * - ``d2h_data_valid``
     - out
     - 1
     - one data beat this cycle
   * - ``d2h_data_kind``
     - out
     - 2
     - 0 writeback, 1 snoop data, 2 host read data
   * - ``d2h_data_tag``
     - out
     - 13
     - link tag, snoop ID or host tag, by kind
   * - ``d2h_data_beat``
     - out
     - 1
     - 0 for bytes 0 to 31 of the line, 1 for bytes 32 to 63
   * - ``d2h_data_poison``
     - out
     - 1
     - the beat's data is poisoned
   * - ``d2h_data_data``
     - out
     - 256
     - data, byte ``i`` of the beat in bits ``[8i+7:8i]``
   * - ``d2h_data_credit``
     - in
     - 1
     - one data credit returned
   * - ``d2h_rsp_valid``
     - out
     - 1
     - one response to a host request (D build)
   * - ``d2h_rsp_opcode``
     - out
     - 2
     - response opcode
   * - ``d2h_rsp_tag``
     - out
     - 6
     - host tag of the request answered
   * - ``d2h_rsp_credit``
     - in
     - 1
     - one response credit returned

Link, host to device
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 60

   * - Name
     - Direction
     - Width
     - Meaning
   * - ``h2d_rsp_valid``
     - in
     - 1
     - one response message
   * - ``h2d_rsp_opcode``
     - in
     - 4
     - response opcode
   * - ``h2d_rsp_with_data``
     - in
     - 1
     - a grant that comes with two data beats
   * - ``h2d_rsp_tag``
     - in
     - 13
     - link tag of the device request answered
   * - ``h2d_rsp_credit``
     - out
     - 1
     - one response credit returned
   * - ``h2d_snp_valid``
     - in
     - 1
     - one snoop
   * - ``h2d_snp_opcode``
     - in
     - 2
     - snoop opcode
   * - ``h2d_snp_id``
     - in
     - 4
     - snoop ID, unique among the snoops outstanding at the device
   * - ``h2d_snp_grant_pending``
     - in
     - 1
     - GrantPending flag
   * - ``h2d_snp_grant_tag``
     - in
     - 13
     - tag of the request whose grant the flag refers to
   * - ``h2d_snp_line``
     - in
     - 42
     - line address
   * - ``h2d_snp_credit``
     - out
     - 1
     - one snoop credit returned
   * - ``h2d_data_valid``
     - in
     - 1
     - one data beat
   * - ``h2d_data_kind``
     - in
     - 1
     - 0 grant data, 1 host write data
   * - ``h2d_data_tag``
     - in
     - 13
     - link tag (grant data) or host tag in bits [5:0] (host write data)
   * - ``h2d_data_beat``, ``h2d_data_poison``
     - in
     - 1, 1
     - beat index and poison
   * - ``h2d_data_mask``
     - in
     - 32
     - byte mask of host write data, ignored for grant data
   * - ``h2d_data_data``
     - in
     - 256
     - data
   * - ``h2d_data_credit``
     - out
     - 1
     - one data credit returned
   * - ``h2d_req_valid``
     - in
     - 1
     - one host request to device memory (D build)
   * - ``h2d_req_opcode``
     - in
     - 1
     - 0 HostRd, 1 HostWr
   * - ``h2d_req_tag``
     - in
     - 6
     - host tag, unique among the home's outstanding host requests
   * - ``h2d_req_line``
     - in
     - 42
     - line address
   * - ``h2d_req_credit``
     - out
     - 1
     - one host request credit returned

Device memory master (D build)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 60

   * - Name
     - Direction
     - Width
     - Meaning
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1, 1
     - write address handshake
   * - ``m_axi_awid``, ``m_axi_awaddr``
     - out
     - 6, 48
     - write ID and device memory offset
   * - ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``
     - out
     - 8, 3, 2
     - always 0, 6 and INCR
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1, 1
     - write data handshake
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - out
     - 512, 64, 1
     - one line of data, byte strobes, always 1
   * - ``m_axi_wuser``
     - out
     - 1
     - bit 0 marks the written line as poisoned
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1, 1
     - write response handshake
   * - ``m_axi_bid``, ``m_axi_bresp``
     - in
     - 6, 2
     - write response ID and code
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1, 1
     - read address handshake
   * - ``m_axi_arid``, ``m_axi_araddr``
     - out
     - 6, 48
     - read ID and device memory offset
   * - ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``
     - out
     - 8, 3, 2
     - always 0, 6 and INCR
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1, 1
     - read data handshake
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in
     - 6, 512, 2, 1
     - read ID, one line of data, response code, last beat
   * - ``m_axi_ruser``
     - in
     - 1
     - bit 0 marks the returned data as poisoned

Each master transfer is one 64-byte beat with a line-aligned address. The
address is the byte offset into device memory, which starts at 0. Line writes
have all strobes set. Host writes and bias table writes set only the strobes of
the bytes written. IDs are chosen by the device, and the slave may reorder
transactions with different IDs. The device does not rely on that order. A read
or write to a line waits for the write response of each earlier write to that
line that it must follow.

The slave is reset together with the block. From the first clock edge with
``rst_n`` low until the resynchronization ends, ``m_axi_awvalid``,
``m_axi_wvalid`` and ``m_axi_arvalid`` are low, and ``m_axi_bready`` and
``m_axi_rready`` are low while ``rst_n`` is low. Transfers outstanding at the
reset are abandoned, including a write whose address or data alone was
handshaken. Whether the slave performed an abandoned write is left to the slave,
and it sends no B or R for one after the reset. After the reset every ID is free,
and the master issues its first transfer for a table read, fill, host request or
victim write that arrives after the reset. Lines the cache held dirty, and a flip
that was running, are lost without writeback or table write.

Address map
-----------

Software sets a host window and, in the D build, a device window, each a range of
page numbers with the base inclusive and the limit exclusive. Both reset to empty.
An access whose page is in neither window is outside the map. When the windows
overlap, the device window takes the page. The device window ends at
``DEV_BASE + 2^24`` (64 GiB) at most, and a page beyond it is in the map only if
the host window holds it.

A line of the device window has the device memory offset
``address - DEV_BASE * 4096``. On the link, each line is named by its 48-bit byte
address bits [47:6], device window lines included.

Lines are placed by their line address ``L`` (byte address bits [47:6]):

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Bits of ``L``
   * - bank
     - ``L[log2(BANKS)-1:0]``
   * - set within the bank
     - the next ``log2(sets per bank)`` bits
   * - tag
     - the remaining upper bits

Accelerator ports
-----------------

Each port accepts at most one AR, one AW and one W beat a cycle and returns at
most one R beat and one B a cycle. No port is ready while the block is in reset,
sweeping or waiting for the link reset to finish.

Bursts and sizes
~~~~~~~~~~~~~~~~

INCR and WRAP bursts are supported with every AxSIZE from 0 (1 byte) to 5 (32
bytes) and AxLEN from 0 to 255. Narrow and unaligned transfers follow the AXI4
rules for byte lanes. A FIXED burst, an INCR burst that crosses a 4 KiB boundary,
and a WRAP burst with an unaligned address or a length other than 2, 4, 8 or 16
beats are malformed and get SLVERR.

Reads return beats in burst order. Each R beat carries the whole aligned 32-byte
half-line that holds the beat's bytes. Lanes outside the transfer carry the
line's contents too, except in error beats, whose data is zero.

Line requests
~~~~~~~~~~~~~

A port splits each burst into line requests, one per 64-byte line the burst
touches, in burst order but for the wrap burst below. A line request reads or writes its line at one instant,
so all beats of a burst that fall in one line see one snapshot of that line, and
all its written bytes become visible together. A burst that spans several lines
is not atomic across them.

A wrap burst whose wrap boundary is wider than a line and which starts inside a
line comes back to its first line, and that line has one line request. A read
takes all its beats of that line from the request made at the start of the
burst. A write sends that line's request, with the bytes of its first and last
beats, after the requests of the burst's other lines. The beats of the return
to the first line take the burst's own map verdict, like every other beat of
the burst, whatever bursts the port accepts meanwhile. Such a read completes
whatever other reads its port holds, for example a read of 31 missing lines
accepted just before it.

The W beats of a write burst that fall in one line are merged into one line
request with a byte mask. A line request whose mask is empty is completed in the
port and writes nothing. A write line request also merges into an earlier write
line request to the same line that has not yet left the port, unless a read or
atomic to that line was accepted between the two. Merged requests are performed
at one instant, with the bytes of the later write on top. Merging may join
writes with different IDs, and each keeps a separate B.

A write is performed when its line has been written with write permission. B is
sent only after every line request of the burst is performed. BRESP is DECERR if
the burst was outside the map, else SLVERR if any line request failed, else OKAY.
RRESP is given per beat from the line request that supplied the beat.

Ordering
~~~~~~~~

The requests of a port are ordered by their address handshakes. When an AR and
an AW are accepted in the same cycle, the write counts as the earlier. Within a
port a line request does not pass an earlier line request to the same line. A
read therefore sees each earlier write from its port to the same bytes (or a
later value in the global write order), and a write is not seen by an earlier
read.

R bursts with one ID are returned in AR order and B responses with one ID in AW
order. Transfers with different IDs, reads against writes, and requests from
different ports complete in any order. The R of an atomic uses its AWID. A
master must not issue any read or write with the ID of an outstanding atomic.

AxUSER and write opcodes
~~~~~~~~~~~~~~~~~~~~~~~~

ARUSER[5:0] and AWUSER[5:0] carry the stream ID. It keys the stride engines and
the walkers and does not change a data result. AWUSER[8:6] selects the write
opcode:

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Value
     - Opcode
     - Effect
   * - 0
     - write
     - ordinary write
   * - 1
     - fetch-add
     - adds the operand to memory, wrapping at the operand width
   * - 2
     - swap
     - writes the operand
   * - 3
     - compare-swap
     - writes the operand if memory equals the compare value
   * - 4
     - walker hint
     - passes a traversal hint to the walkers, writes nothing
   * - 5 to 7
     - reserved
     - SLVERR, nothing written

Atomics
~~~~~~~

An atomic must have AWLEN 0, AWSIZE 2 (32 bits) or 3 (64 bits), AWBURST INCR and
an address aligned to its size. Its single W beat holds the operand (the addend,
the swap value or the compare-swap's new value) in the byte lanes of its address,
``addr mod 32`` up to ``addr mod 32 + size - 1``. A compare-swap's compare value is
in the lanes that start at ``(addr mod 32) XOR 16`` in the same beat. WSTRB must be
set over the operand lanes, and other strobes are ignored. Operands are little
endian.

An atomic reads and writes its location at one instant, with write permission on
the line. It always obtains write permission, even for a compare-swap whose
comparison fails (which writes nothing). It returns one R beat (RID =
AWID, RLAST = 1) with the old value in the operand lanes and zero in all other
lanes, and one B. R and B carry the same code and may come in either order.

A malformed atomic gets SLVERR on both R (data zero) and B and writes nothing.
An atomic outside the map gets DECERR on both.

Walker hints
~~~~~~~~~~~~

A hint must have AWLEN 0, AWSIZE 5 and AWBURST INCR, or it gets SLVERR.
AWADDR and WSTRB are not used. The single W beat carries the descriptor as four
little-endian 64-bit words:

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - Word (bytes)
     - Bits
     - Field
   * - 0 (0-7)
     - [47:0]
     - node base, byte address of the first node, with [63:48] zero
   * - 1 (8-15)
     - [16i+15:16i]
     - pointer offset ``i`` for ``i`` = 0 to 3, a byte offset from the node start,
       a multiple of 8
   * - 2 (16-23)
     - [2:0]
     - number of pointer offsets used, 1 to 4 (offsets 0 upward)
   * - 2 (16-23)
     - [11:8]
     - depth, 1 to 15 levels
   * - 3 (24-31)
     - all
     - zero

A well-formed hint gets OKAY as soon as it is queued or dropped. The hint queue
holds four hints a port. A hint is dropped while the walker enable bit
(``PF_CTRL.WALK_EN``) is clear, when the hint queue is full, or when its descriptor
is out of range. Drops with the walkers enabled are counted in
``CNT_PF_DROPPED``. A hint has no R beat and changes no data.

Responses and errors
~~~~~~~~~~~~~~~~~~~~

A failed transfer still completes in full. A read returns AxLEN+1 beats, and a
write consumes all its W beats and returns one B.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Response
     - Cause
   * - DECERR
     - a load, store or atomic whose page is outside the map. The whole burst
       gets DECERR (a legal burst stays in one page) and nothing is touched.
   * - SLVERR
     - a malformed burst, atomic or hint, a reserved opcode, a line request that
       meets poisoned data, or a line request that meets an uncorrectable data
       error on a dirty line. Nothing is written by a malformed request.
   * - OKAY
     - every other case, including a clean line whose uncorrectable error was
       repaired by refetching it

A malformed request gets SLVERR whatever its address.

Link protocol
-------------

The link has four channels in each direction. Header channels carry one message
a cycle. Data channels carry one 32-byte beat a cycle, two beats a line, and each
beat names its line by tag, beat index and kind. Beat 0 holds bytes 0 to 31. The
device sends beat 0 before beat 1 of one line. The home may send the two beats
in either order. Beats of different lines may interleave in both directions. The
device may send the data beats of a DirtyEvict, a WbClean or a forwarding snoop
answer before or after the message they belong to. On d2h DATA, snoop data goes
ahead of writeback and host read data.

Credits
~~~~~~~

Each message costs the sender one credit of its channel, and a data beat is one
message. The receiver returns a credit as a one-cycle pulse on the channel's
``credit`` signal when it frees the buffer entry, at most one per channel a
cycle. Initial credits equal the receiver's buffer depth.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Channel
     - Credits
     - Given to the sender by
   * - d2h REQ
     - 16
     - the home, after LinkResetAck
   * - d2h SNPRSP
     - 16
     - the home, after LinkResetAck
   * - d2h DATA
     - 32
     - the home, after LinkResetAck
   * - d2h RSP (D)
     - 16
     - the home, after LinkResetAck
   * - h2d RSP
     - 8
     - set by the home when it sends LinkResetAck
   * - h2d SNP
     - 8
     - set by the home when it sends LinkResetAck
   * - h2d DATA
     - 16
     - set by the home when it sends LinkResetAck
   * - h2d REQ (D)
     - 8
     - set by the home when it sends LinkResetAck

The device's transmit counters are zero after reset, and it counts returned
credits from the cycle after it receives LinkResetAck and ignores earlier
pulses. The home returns the device's initial credits as pulses starting the
cycle after it sends LinkResetAck. The snoop credits are the device-wide snoop
limit. A held snoop keeps its credit, and the credit returns when the last
message of the answer (the SNPRSP or its last data beat) has been sent.

Link reset
~~~~~~~~~~

After the reset sweep the device sends LinkReset on d2h REQ (opcode 15, tag and
line zero). LinkReset spends no credit and the home always accepts it. Until
LinkResetAck arrives the device sends nothing else, drops every other ingress
message and returns no credit for what it drops.

On LinkReset the home abandons every transaction with the device (outstanding
grants, snoops, writebacks, host requests and bias acquisitions), records every
line of host memory it held as owned by the device (E or M) as poisoned in its
memory, records the device as holding no line, and sends LinkResetAck on h2d RSP
(opcode 15, tag zero, spending no credit). A host-bias line of device memory
that the device held E or M is not poisoned. It keeps what device memory holds,
and the device's stores to it that were not written to device memory are lost.
After LinkResetAck it sends nothing that it generated
before LinkReset. ``STATUS.LINK_UP`` rises and the accelerator ports become ready
the cycle after LinkResetAck arrives. A LinkResetAck while the link is up is a
protocol error, which is logged and ignored.

Tags
~~~~

A link tag is 13 bits, ``{victim, bank[2:0], index[6:0], gen[1:0]}``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - User
     - Tag
   * - MSHR request (RdShared, RdOwn, Upgrade)
     - ``{0, bank, MSHR index in the bank, gen}``. Gen is a 2-bit counter per MSHR,
       reset to 0 and incremented at every allocation, and a request carries the
       incremented value, so the first request of an MSHR after reset carries
       gen 1. A re-issue after Retry keeps the gen.
   * - writeback (DirtyEvict, WbClean)
     - ``{1, bank, victim index (0 to 7), 0}``
   * - BiasAcquire
     - all ones (``0x1FFF``)
   * - snoop data
     - snoop ID in bits [3:0], other bits zero
   * - host read data and host write data
     - host tag in bits [5:0], other bits zero

Messages
~~~~~~~~

.. list-table:: Device to host requests (d2h REQ)
   :header-rows: 1
   :widths: 10 18 72

   * - Opcode
     - Message
     - Use
   * - 0
     - RdShared
     - read miss or prefetch, asks for a readable copy
   * - 1
     - RdOwn
     - store or atomic miss with no copy, asks for a writable copy
   * - 2
     - Upgrade
     - store or atomic on a line held S
   * - 3
     - DirtyEvict
     - eviction of an M line of host memory, with two data beats (kind 0)
   * - 4
     - WbClean
     - maintenance clean of an M line of host memory, with two data beats, after
       which the device keeps the line E
   * - 5
     - BiasAcquire
     - flip of a page to device bias (D build), with the first line of the page
       in the line field
   * - 15
     - LinkReset
     - start of the link session

.. list-table:: Host to device responses (h2d RSP)
   :header-rows: 1
   :widths: 10 18 72

   * - Opcode
     - Message
     - Use
   * - 0, 1, 2
     - GrantS, GrantE, GrantM
     - grant of a request in the state named, with ``with_data`` = 1 when two
       data beats (kind 0, with the tag of the request) belong to it, sent before
       or after the response
   * - 3
     - Retry
     - the request is refused and must be sent again
   * - 4
     - WbAck
     - a writeback has been accepted
   * - 5
     - BiasGrant
     - the home has recalled the page (D build)
   * - 15
     - LinkResetAck
     - end of the link reset

.. list-table:: Snoops and answers
   :header-rows: 1
   :widths: 24 12 64

   * - Channel
     - Opcode
     - Message
   * - h2d SNP
     - 0
     - SnpInv, the device must give up the line
   * - h2d SNP
     - 1
     - SnpShared, the device may keep a read-only copy
   * - d2h SNPRSP
     - 0
     - RspI, the device holds no copy, no data
   * - d2h SNPRSP
     - 1
     - RspS, the device keeps a clean S copy, no data
   * - d2h SNPRSP
     - 2
     - RspIFwdM, the device holds no copy and forwards dirty data (two beats,
       kind 1)
   * - d2h SNPRSP
     - 3
     - RspSFwdM, the device keeps S and forwards dirty data

.. list-table:: Host requests to device memory (D build)
   :header-rows: 1
   :widths: 24 12 64

   * - Channel
     - Opcode
     - Message
   * - h2d REQ
     - 0
     - HostRd, read one line
   * - h2d REQ
     - 1
     - HostWr, write one line under the byte mask of its two data beats (kind 1)
   * - d2h RSP
     - 0
     - HostRdData, answer to HostRd, with two data beats (kind 2) sent before or
       after it
   * - d2h RSP
     - 1
     - HostWrAck, the write is in device memory
   * - d2h RSP
     - 2
     - BiasGrantAck, the device has ended the acquisition (tag zero). The page
       is in device bias, or in host bias after a failed table update.

Requests and grants
~~~~~~~~~~~~~~~~~~~

The device has at most one request per line on the link, counting writebacks. A
miss to a line with a writeback outstanding waits for the WbAck. Every grant that
answers RdShared or RdOwn carries data. The device installs the line in the state
that the following table gives.

.. list-table:: Device state changes for device requests
   :header-rows: 1
   :widths: 26 14 30 30

   * - Event
     - State before
     - Device sends
     - State after
   * - load hit
     - S, E, M
     - nothing
     - unchanged
   * - load miss
     - I
     - RdShared
     - S on GrantS, E on GrantE
   * - prefetch or walker probe miss
     - I
     - RdShared
     - S on any grant (an E grant is taken as S)
   * - store or atomic
     - M
     - nothing
     - M
   * - store or atomic
     - E
     - nothing
     - M
   * - store or atomic
     - S
     - Upgrade
     - M on GrantM
   * - store or atomic miss
     - I
     - RdOwn
     - M on GrantE or GrantM, after the store
   * - eviction
     - S, E
     - nothing (silent)
     - I
   * - eviction, host memory
     - M
     - DirtyEvict with data
     - I
   * - maintenance clean, host memory
     - M
     - WbClean with data
     - E
   * - eviction, device memory (either bias)
     - M
     - a master write, no link message
     - I
   * - maintenance clean, device memory
     - M
     - a master write, no link message
     - E
   * - maintenance clean-invalidate, host memory
     - M
     - DirtyEvict with data
     - I
   * - maintenance clean-invalidate, device memory
     - M
     - a master write, no link message
     - I
   * - maintenance clean-invalidate or invalidate
     - S, E
     - nothing (silent)
     - I
   * - maintenance invalidate
     - M
     - nothing, the data is dropped
     - I

A store that waited on a read miss and is not satisfied by its grant (a store
behind GrantS) is replayed with every later request to that line and sends an
Upgrade. The home may answer RdShared, RdOwn or Upgrade with Retry, and the device
then sends the same request again with the same tag. A grant whose data beats
carry poison installs the line poisoned. Upgrade is answered GrantM without data
when the device still holds S in the home's records, and GrantM with data when
the S copy was invalidated meanwhile. The device then installs the granted data.

A response or a grant data beat is taken only when it matches a request that
waits for it. Every other one is a link protocol error. It is dropped, changes
no state, has its credit returned, and is logged as one ERR_PROTOCOL event with
the bank of its tag and a zero line address, set and way. A request counts as
sent from the cycle in which the host agent takes it from its bank, which is the
cycle before it is on d2h REQ. A response or grant data beat reaches the bank two
cycles after it is on h2d RSP or h2d DATA, so one that is on the link one or two
cycles before the request, or in the same cycle, still matches it. A home that
answers only requests it has received never sends such a message, and the
device does not detect it. A request that still waits in the device for a
credit or for its turn has not been sent, and no response matches it. The rules
for a match are these:

- A grant or Retry matches when its tag names an MSHR of the bank that is
  allocated with the same gen, has sent its request and has received neither a
  grant nor a Retry since. A tag whose gen differs matches nothing, even while
  the MSHR with that index is in use.
- A grant matches only in a state that its request allows: GrantS or GrantE for
  RdShared, GrantE or GrantM for RdOwn, and GrantM for Upgrade. A grant without
  data matches only an Upgrade.
- A Retry matches only while no grant data beat of the MSHR has arrived. A
  Retry that arrives with or after such a beat does not match, and the beats
  stay for the grant.
- A grant data beat matches an MSHR as a grant does, except that it may arrive
  before or after its grant. A beat index that has already arrived, or any beat
  after a grant without data, does not match. An unmatched beat writes no fill
  entry.
- A WbAck matches when its tag is a writeback tag with gen 0 that names a
  victim entry whose DirtyEvict or WbClean has been sent and not yet
  acknowledged.
- In the D build, BiasGrant matches while a BiasAcquire is outstanding.

A response whose opcode does not fit its tag (a WbAck with an MSHR tag, or a
grant or Retry with a writeback tag) matches nothing.

Snoops
~~~~~~

Snoops are answered against the line's current state in the cache, in a fill
buffer entry (a grant whose data has arrived but is not yet written) or in a
victim entry (a writeback or device memory write not yet acknowledged).

.. list-table:: Snoop answers
   :header-rows: 1
   :widths: 34 33 33

   * - Device holds the line as
     - SnpInv: answer, then state
     - SnpShared: answer, then state
   * - nothing (I)
     - RspI, I
     - RspI, I
   * - S
     - RspI, I
     - RspS, S
   * - E
     - RspI, I
     - RspS, S
   * - M
     - RspIFwdM, I
     - RspSFwdM, S
   * - a victim entry only (dirty eviction)
     - RspIFwdM, I
     - RspIFwdM, I
   * - E in the cache and a WbClean victim entry
     - RspIFwdM, I
     - RspSFwdM, S
   * - a victim entry whose data a snoop has forwarded, and S or nothing in the cache
     - RspI, I
     - RspS, S if the cache holds S, otherwise RspI, I

A victim entry that answers a snoop still waits for its WbAck or write response.
It forwards its data once. The home holds the data after that answer, so later
snoops to the line are answered from the cache alone, without data.

Forwarded data is the line's current value, with poison on both beats if the line
is poisoned or an uncorrectable error is found while reading it. A snoop to a
device-bias line is a protocol error when the device holds the line in the
cache, in a fill buffer entry or in a victim entry. It is logged and answered
RspI, and nothing changes. A snoop to a device-bias line that the device does
not hold is answered RspI and logs nothing.

A snoop with ``grant_pending`` = 1 is held only if MSHR ``grant_tag.index`` of bank
``grant_tag.bank`` is valid for the snoop's line, has the same gen, has sent its
request and has not yet received all of its grant (the response and, for a grant
with data, both data beats) or a Retry. Every other snoop is answered at once. A
held snoop is answered after the whole grant has arrived. A snoop to a line whose
grant has arrived only in part is held in the same way, because the line's state
is not known until the last beat. A snoop to a line whose grant has just
completed waits until the oldest waiting request that the grant satisfies has
been performed. If the oldest waiter is not satisfied, the snoop is answered
right after the fill. A Retry releases a held snoop, which is
then answered against the current state. A snoop that arrived before the Retry
of the MSHR it names is not held, even where that MSHR has sent its request
again by the time the snoop is looked up.

Home obligations
~~~~~~~~~~~~~~~~

The device relies on the home to keep these rules. A testbench home model keeps
them and checks the device's side.

1. The home has at most one snoop per line outstanding at the device, and answers
   each device request with one response: a grant or Retry for
   RdShared, RdOwn and Upgrade, WbAck for DirtyEvict and WbClean, BiasGrant for
   BiasAcquire.
2. RdShared is granted S or E with data, RdOwn E or M with data, Upgrade M as
   stated above. A grant that must supply data always carries it.
3. The home sinks SNPRSP, DATA and (D build) RSP messages without waiting on any
   device request, and returns SNPRSP and DATA credits within 4 cycles of
   receiving the message.
4. The home sets ``grant_pending`` = 1 on a snoop only if it has sent the device a
   grant for that line and has since received from the device neither a message
   about that line nor a request whose tag has the same bank and index as that
   grant's tag. ``grant_tag`` is then the tag of that grant's request. Because the
   device frees an MSHR only after its grant arrives, this rule makes a held
   snoop always wait for a grant in flight.
5. A writeback's data is written by the home only if the home still records the
   device as the line's owner in E or M when the writeback request arrives.
   Otherwise the device lost ownership through a snoop whose answer carried the
   same data, and the home answers WbAck and discards the writeback data. A
   WbClean that is written leaves the device recorded as E.
6. On a host-bias line of device memory the home reads the line with HostRd before
   it grants with data, and writes dirty data it receives back with HostWr. An
   answer RspI from a device recorded as owner of such a line means that device
   memory is current, because the device writes dirty host-bias victims to
   device memory directly and sends no DirtyEvict.
7. On BiasAcquire for page P the home recalls every copy of P held by other
   agents, writes dirty ones to the device with HostWr, completes all its HostRd
   and HostWr to P, and sends BiasGrant only after the HostWrAck of every one of
   them. It sends no HostRd or HostWr to P after BiasGrant until it has received
   BiasGrantAck, and it holds a BiasAcquire for P that arrives before that
   BiasGrantAck until the acknowledgement is in. A device request for a line
   of P that arrives in the same window is answered with Retry.
8. A device request for a line that arrives while the home's GrantPending snoop
   to that line is unanswered is answered with Retry. The Retry releases the
   held snoop, and the snoop's bound then counts from the Retry. With the 2-bit
   gen this case needs four allocations of one MSHR while one snoop is in
   flight, and the rule keeps it safe when it happens.
9. Writes to one line of device memory take effect in the order the device
   accepted them, HostWr and victim writes alike. The device keeps this order by
   holding a HostWr behind an issued victim write to the same line until the
   write response, and by cancelling an unissued victim write whose data a
   SnpInv has taken.

Device memory and bias (D build)
--------------------------------

Bias table
~~~~~~~~~~

The bias of a page is one bit of a table in device memory, 0 for host bias and 1
for device bias. Page ``p`` of the device window is bit ``(p - DEV_BASE) mod 64`` of
the 64-bit little-endian word at device memory offset
``BIAS_BASE + 8 * floor((p - DEV_BASE) / 64)``. Software initializes the table
before it opens the device window and places it where engines do not write. The
block writes the table only when a flip ends.

The table is cached in 1,024 entries of 64 pages, four ways, written through. A
miss reads the line holding the word over the master. Bias is looked up when a
miss to a device window line is about to be sent and when a host request
arrives. Hits need no lookup because cached lines carry their owner. A write to
``BIAS_BASE_*`` or ``DEV_*`` empties the bias cache. Software changes them only
while no traffic uses the device window.

A table read with an error response is logged as ERR_BIAS_TABLE, and the page it
was read for becomes a failed page. The failed read installs nothing in the bias
cache, so every later lookup of a page of that table line reads it again, the
lookups of a flip of the page included. A failed page has one bias for device misses
and host requests alike, host bias, until it stops being failed as stated below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Request to a failed page
     - Handling
   * - device miss
     - Sent to the home, whatever a later table read gives.
   * - host request, page not yet flushed
     - Parked, and a flip to host bias of the page starts, because the device may
       hold lines it read directly while the page was in device bias. The flip
       flushes the page whatever the table gives. During a flip of the page to
       device bias the request is parked only until that flip's first flush
       ends.
   * - host request, page flushed
     - Served from device memory, whatever a later table read gives.
   * - software flip
     - Flushes the page whatever the table gives, then writes the table. A flip
       to device bias flushes it twice, as stated under Flips.

A page is flushed once a flip of it has flushed its 64 lines. A line whose miss
the flush passed at the home counts as flushed, because the device holds no copy
of it. A page stops being failed when a table read without error gives
host bias for it, when a flip's table update of it succeeds, or on a write to
``BIAS_BASE_*`` or ``DEV_*``. A good read that gives device bias leaves it failed.
The block holds four failed pages. While four are held, a lookup whose table read
fails for another page is not answered; its read is repeated, each failure
logged, until one succeeds, and all other lookups wait meanwhile.

Bias rules
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Bias
     - Behaviour
   * - device
     - Misses read device memory directly and install E (loads and prefetches)
       or M (stores and atomics), owner device. The host holds no copy. A snoop
       to such a line that the device holds is a protocol error, and one to a
       line it does not hold is answered RspI and logs nothing.
   * - host
     - Misses go to the home as for host memory. Dirty victims and maintenance
       cleans are written to device memory directly, not sent to the home.
       The victim entry stays until the write response.

Flips
~~~~~

A flip to host bias starts on a host request to a device-bias page or on an APB
command. The page is marked, which holds new misses to it in their MSHRs, and
its 64 lines are clean-invalidated through the banks, dirty ones written to
device memory. A flush that meets an MSHR sent to device memory waits for its
fill, and one that meets an MSHR held by the flip passes it. A flush that meets
an MSHR already sent to the home (a miss that a bias table read error sent there
as host bias) also passes it, because its grant may wait for a HostRd that is
parked behind this flip. Its line is installed under host bias. When all write
responses have returned the table is written, the mark is cleared and the held
misses and parked host requests proceed under host bias.

A flip to device bias starts only on an APB command. The page is marked, the
copies held by the device are clean-invalidated, and BiasAcquire is sent. On
BiasGrant the table is written. After its write response the mark is cleared and
BiasGrantAck is sent. A flush that meets an MSHR sent to the home waits for its
fill, because the host requests that its grant may need are served meanwhile.
A failed page is flushed twice. The first flush passes an MSHR sent to the home,
whose grant may need a HostRd that is parked until this flush ends. The second
waits for that fill and clean-invalidates the line, so that no copy granted by
the home stays when the page is in device bias. BiasAcquire is sent after the
second flush, and the flip's bound takes the flush and writeback terms of
``T_flip`` twice.

While a flip to device bias has the page marked, a host request to the page is
served as host bias once the flip has found the page in host bias, or for a
failed page once its first flush has ended, because the device then holds no
line of the page that it read directly. Before that, a request is served as
host bias when its own bias lookup gives host bias. One whose lookup gives
device bias is parked until the flip ends and then looks the page up again,
because the flip has not yet found the page in device bias or ends at once
without a change. One to a failed page that is not yet flushed is parked until
the flip's first flush ends. The home completes its host requests to the page
before BiasGrant and sends none until BiasGrantAck, so none meets the table
write.

A flush passes an MSHR held by the flip's mark only when the line misses in the
tag array, and a held miss never hits there in the cycle that S3 performs the
flush's operation. A held Upgrade has invalidated its way in the pass that moved
its shared copy to the fill buffer. An operation that entered S3 right behind
the Upgrade was read before that tag write and still shows the old hit, so it
holds in S3 until the write has reached it and then decides on the miss. The
flush therefore passes the Upgrade instead of waiting for a fill that the flip
holds. The shared copy stays in the fill buffer, and the Upgrade is sent when
the mark is cleared.

A flip's operation never waits behind another request of its line, because such
a request can wait for an MSHR, and while the flip's mark holds every MSHR of the
bank only the end of the flip frees one. A fill entry whose line has been
installed or given up, and a victim entry whose WbAck or write response has
arrived, no longer hold the operation. It acts on the line as the cache holds it,
ahead of the requests still waiting on such an entry, and those requests are
performed after it, so a miss among them is held by the mark until the flip ends.
Where the operation waits for a fill or a write response as stated above, it
waits ahead of the requests already waiting for the same entry and is performed
first when the entry completes. A request that waited behind it for a fill is
then not completed by the fill but performed after the operation. Requests of
the line that wait to replay do not hold the operation either. A request that is
re-entering from a list as the operation arrives is performed on whichever side
of it the bank pipeline puts it, and sees the line as the operation leaves it
when it comes second.

A flip's table update reads the table word first when the bias cache does not
hold it. If that read fails, the flip ends without a table write: the page stays
in the bias its table word holds, and becomes a failed page that is flushed, so
it is served as host bias. A flip to device bias still sends BiasGrantAck, which
ends the home's acquisition and lets it send HostRd and HostWr to the page again.
A software flip that ends this way sets FLIP_STATUS.ERROR together with DONE.

A mark holds only misses that have not been sent. A device memory read counts as
sent once the bank has offered it to the device memory path, so a read on offer
when the mark is set is still issued on the master and installs its line with
owner device, and the flip's flush of that line waits for the fill and then
flushes it. A bias lookup on offer when the mark is set is still made, its
answer is dropped, and the miss looks its page up again after the flip. A miss
that the home answers with Retry while its page is marked is sent to the home
again at once, because the flush may already wait for its fill.

Software flips and host-triggered flips have separate contexts, and one of each
can run at once, on different pages. A software flip of a page that the host
context has marked waits until that flip ends and then looks the page up. A host
request to a page that the software context has marked never starts a flip of
its own. Under a flip to host bias it is parked until the flip ends, and under
a flip to device bias it is parked or served as host bias as described above. A
flip to the bias the page already has completes at once. A host request that
waits for a flip is parked. Requests to other pages proceed, and requests to one
line are served in arrival order.

A host request to a device-bias page that finds the host context busy, or finds
an older request waiting for it, waits for the host context. Waiting requests
start their flips in the order in which they began to wait, and a new request
waits behind all of them. At most ``HOST_SLOTS`` (8, one for each h2d REQ
credit) host requests are in the device, so a waiting request sees at most
``HOST_SLOTS - 1`` other host-triggered flips start before its own.

Host requests
~~~~~~~~~~~~~

A HostRd to a host-bias line reads device memory and answers HostRdData with two
beats. Read data with ``m_axi_ruser[0]`` set or an error response is sent
poisoned.
A HostWr writes its two beats into one line write with the beats' byte masks as
strobes, and HostWrAck is sent after the master's write response. A HostWr
whose masks are empty is acknowledged without a write. Host requests do not wait
on the link requests of the device.

The home sends the two data beats of a HostWr in the cycle of the HostWr or later,
each once, and a host tag's beats only while its HostWr is outstanding. A host
write data beat that no outstanding HostWr waits for (no HostWr with its tag, or
a beat already received) is a link protocol error. It is dropped and does not
reach device memory or a later HostWr of the same tag. Up to 15 such beats wait
for the error log, and a report beyond that is dropped and sets
``ERR_STATUS.LOST``.

The device memory path keeps read-after-write and write-after-write order per
line across victim writes, maintenance writes, host writes and fills. A victim
write that a SnpInv answer has taken the data of is cancelled if it has not been
issued on the master. If it has been issued, a later HostWr to the line waits
for its write response. A host request outside the device window is a protocol
error. A HostRd is then answered with poisoned data, and a HostWr is
acknowledged without a write.

Ordering and outcomes
---------------------

The reference model keeps one global write order per byte address. Stores and
atomics of the device join it when they are performed in a bank with write
permission. Writes of other agents join it at the home. The rules below give
the outcome, or state that the order is free, wherever requests meet.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests that meet
     - Outcome
   * - loads, any source
     - A line request returns, for every byte, the value current in the global
       write order at one instant between its address handshake and its
       response. All bytes of one line request come from the same instant.
   * - same port, same line
     - Performed in the port's request order.
   * - same port, different lines, or different ports
     - Order free. Each request is performed at one instant between its
       address handshake and its response.
   * - atomics against any access to the location
     - The read and the write of an atomic are one instant. No write to the
       location comes between them, from any port or agent.
   * - atomic or store against a snoop
     - A snoop waits for a read-modify-write in progress on its line. The
       snooping agent sees the line before or after the write, not half of
       it.
   * - merged writes
     - Performed together. A read between them in the port order prevents the
       merge.
   * - maintenance against traffic
     - A line operation takes its place in the line's order when it reaches the
       bank. Clean: memory then holds at least the value current at that
       place. Invalidate: the device copy is dropped there without writeback,
       so writes the device performed on it and had not written back are lost
       and the line reads the memory value afterwards. Clean-invalidate: as
       clean, then dropped. Set/way operations read the tag and then act on
       the line found, under the same rules.
   * - flip against engine traffic (D)
     - Each engine access to the page is performed under the old bias before its
       line is flushed, or under the new bias after the flip. No write is lost.
   * - flip against host requests (D)
     - During a flip to host bias, host requests to the page are parked and
       served after it. During a flip to device bias they are parked or served
       as host bias as section Flips states.
   * - host requests against device misses (D)
     - A host request never waits on a device request. Device memory sees the
       line's writes in the order the rules above make them.
   * - snoop against a victim entry
     - The entry answers with its data, as the snoop answer table gives.
   * - poison
     - Poison stays with the data it marks: in the cache, in fill, wait and
       victim entries, on link data, on snoop data, on host read data and on
       the master's user bits. A demand access that meets it gets SLVERR.
   * - register writes against traffic
     - A window or control write applies to requests accepted after the APB
       write completes.

Errors
------

Codes
~~~~~

Data is protected by a (39,32) SECDED code per 32-bit word, tags by a SECDED code
per entry copy. Both are extended Hamming codes with ``K`` data bits and ``h``
Hamming bits, the smallest ``h`` with ``2^h >= K + h + 1``. Data bit 0 takes
position 3 and each further data bit the next position that is not a power of two
(3, 5, 6, 7, 9 and so on). Hamming bit ``i`` sits at position ``2^i`` and is the
XOR of the data bits whose position has bit ``i`` set. The parity bit is the XOR
of all data and Hamming bits. The code word is stored as
``{parity, Hamming bits h-1 to 0, data bits K-1 to 0}``, so code bit ``K + i`` is
Hamming bit ``i`` and code bit ``K + h`` the parity bit.

The syndrome is ``{parity of the whole received word, Hamming bits recomputed XOR
received}``, ``h + 1`` bits. An odd parity is a single error at the position the
low bits name (the parity bit itself when they are zero) and is corrected. An even
parity with non-zero low bits, or an odd parity naming a position beyond the code
word, is uncorrectable.

A tag entry holds, from bit 0 upward: the MESI state (2 bits, I=0, S=1, E=2,
M=3), the owner (0 host, 1 device), poison, the prefetched flag, the prefetch
source (0 stride, 1 walker), the stream ID of a prefetched line (6 bits) and the
tag. Each entry is stored twice, and each copy has separate check bits.

Handling
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Error
     - Handling
   * - tag, correctable in the first copy
     - The lookup is discarded, both copies are rewritten corrected, and the
       request replays with every later request in the bank pipeline, in order.
       Logged ERR_TAG_CE.
   * - tag, uncorrectable in the first copy, second copy good or correctable
     - The entry is repaired from the second copy and the line keeps its state.
       Logged ERR_TAG_CE.
   * - tag, both copies uncorrectable
     - The way is invalidated and the uncorrectable-error interrupt raised.
       Logged ERR_TAG_UE. A dirty line cannot be written back because its
       address is lost.
   * - data, correctable
     - Corrected data is returned and a scrub rewrites the word. Logged
       ERR_DATA_CE.
   * - data, uncorrectable, clean line
     - The line is invalidated and the request misses and refetches once. A
       second uncorrectable error on the refetched line gets SLVERR. Logged
       ERR_DATA_UE.
   * - data, uncorrectable, dirty line
     - The request gets SLVERR, the line is written back poisoned and
       invalidated. Logged ERR_DATA_UE.
   * - poison consumed
     - A demand access to a poisoned line, or one satisfied by a poisoned fill,
       gets SLVERR and changes nothing. Logged ERR_POISON.
   * - link protocol error
     - An unexpected message (a snoop to a device-bias line that the device
       holds, a response or grant data beat that matches no request under the
       rules of Requests and grants, a host request outside the device window,
       a host write data beat that no HostWr waits for). The message changes
       nothing and its credit is returned. Logged ERR_PROTOCOL, once for each
       message.
   * - master error response
     - Read data is treated as poisoned, and a write is complete. Logged
       ERR_DECODE. The write is not retried, and the line then holds whatever
       the slave left in it.
   * - bias table read error
     - Logged ERR_BIAS_TABLE, once for each failed read, and not also as
       ERR_DECODE. The record's ERR_ADDR holds the device memory offset of
       the table line that was read, and ERR_LOC and ERR_SYNDROME read 0.
       The page is handled as the section Bias table states.

A lookup that reads a tag error in any way of its set is discarded, whichever
way the request hits or would evict, and the request replays. The lookup
rewrites every way of the set with an error in one tag write, so the request
replays once however many ways hold errors, and each corrected way is logged as
one event. No request is performed or answered from a set, and no victim is
chosen in it, until its lookup reads no error. A repair is not written over a
way that a fill install or another tag write has replaced since the lookup read
it, and an error replaced before any lookup decides its repair is not logged.
When the replaced way is the lowest-numbered one with an error, the lookup
repairs and logs nothing, and its replay reads the other errors again.

A scrub reads the line and writes it back corrected, holding the line against
other requests from its read to its write like a read-modify-write. A scrub
reports no error of its own unless it finds an uncorrectable one. A way with a
read-modify-write or a scrub in flight is not chosen as a victim. An evicted or
forwarded poisoned line keeps its poison. DirtyEvict and snoop data beats carry
it, and a device memory write sets ``m_axi_wuser[0]``. A clean poisoned line is
dropped silently on eviction.

Error log
~~~~~~~~~

ERR_TYPE values are ``sea_pkg::err_type_e``: 1 TAG_CE, 2 TAG_UE, 3 DATA_CE,
4 DATA_UE, 5 POISON, 6 PROTOCOL, 7 DECODE, 8 BIAS_TABLE. Types 1 and 3 are
correctable, and all others are uncorrectable.

Each error event (one access, snoop, scrub or link message that finds one or
more errors) is reported once, for the lowest-numbered word with the most severe
error. When ``ERR_STATUS.VALID`` is clear, an event fills the record (type, line
address, bank, set, way, syndrome and word where they apply, zero otherwise) and
sets VALID, and UE if it is uncorrectable. While VALID is set, a further event
sets OVERFLOW and leaves the record. Each event adds one to ERR_CE_COUNT or
ERR_UE_COUNT, which saturate at ``0xFFFFFFFF``. An uncorrectable event also sets
``IRQ_STATUS.UE``. An event in the same cycle as a clear is captured.

The tag errors that one lookup repairs are reported together. The
lowest-numbered way is the one that fills the record, the other ways set
OVERFLOW, and every way adds one to ERR_CE_COUNT or ERR_UE_COUNT by its own
severity, in the same cycle.

Each bank passes its events to the log through a queue of four entries, one
report a cycle. The tag errors of one lookup take one entry, and are dropped
together when it finds the queue full. The queue takes new events only into the entries free at the
start of the cycle. The other units pass theirs through one register for each
source (the host agent's response, data and snoop checks, the device memory path
and the bias unit). One event a cycle in all is taken from these registers, the
first in that order of priority. The device memory path also counts up to 15
host write data beats that no HostWr waits for. An event that finds its queue,
register or count full is dropped: it fills no record and adds to no count, and
it sets ``ERR_STATUS.LOST`` one to three cycles later. LOST stays set until
software writes 1 to it, and a drop that reaches it in the same cycle as that
write sets it again. Clearing VALID leaves LOST as it is.

Error injection
~~~~~~~~~~~~~~~

Writing ERR_INJECT with ARM set arms one injection. The next write to the chosen
array of the chosen bank is stored with code bit BIT0 inverted, and bit BIT1 too
when DOUBLE is set. ARM then clears. A write of ERR_INJECT with ARM set
replaces an arming not yet applied. An injection applied in the cycle of that
write, or in the cycle before it, clears only the arming it applied, and the new
arming stays set. A bank applies no arming in the cycle after the write that
made it. For data, the write must write the chosen
word, or the injection waits for one that does. For tags, the flip applies to the
first copy of the way written, or to both copies when BOTH is set. Bit numbers
index ``{check, data}`` from bit 0, and a number at or beyond the code width
flips nothing. Any tag write counts, including sweep writes.

Prefetch and walkers
--------------------

Prefetches and walker probes take lines only readable. They send RdShared for
host memory and host-bias lines, and read device memory for device-bias lines.
They allocate an MSHR only while the bank has more free MSHRs than
``PF_CTRL.RESERVE``, and are dropped otherwise. A prefetch or pointer whose page
is outside the map is dropped. A prefetch to a line that is present or has an
MSHR is discarded without counting. A demand request that meets a prefetch MSHR
joins it. Prefetches do not change data or produce AXI responses.

Training events
~~~~~~~~~~~~~~~

Banks report training events with the stream ID and line address: a demand miss,
a demand merge into a prefetch MSHR, the first demand use of a prefetched line,
and the eviction or invalidation of a prefetched line never used. Each bank
queues four events, and the engines take one a cycle, round robin over the
banks. An event that finds its queue full is dropped and counted in
``CNT_PF_DROPPED``. The metric timestamp counts training events taken.

Stride engines
~~~~~~~~~~~~~~

An engine is keyed by stream ID and runs the confidence state machine of the
reference dissertation on prefetching linked data structures, chapter 2,
section 2.3, with states OFF, SD, TC, AFD, LC1, HC1, HC2, HC4 and HC6. The
events map as follows: a demand miss of the engine's stream at its predicted next
address is MP, any other miss of its stream is MU (LM in an active state), a
first use or a demand merge of one of its prefetches is PU, an unused eviction
of one is PV, and a miss of a stream without an engine is PEM, delivered only to
the engine with the lowest density.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Transitions
   * - OFF
     - a miss of a stream without an engine allocates the engine: SD, stride
       guess 64 bytes
   * - SD
     - MP: LC1. MU: SD with the stride measured. PEM: TC.
   * - TC
     - MP: LC1. MU: SD. PEM: OFF.
   * - AFD
     - a miss within ``PF_DISTANCE.AFFINITY`` events of the stream's death
       rebases the engine at the miss with the old stride: HC1. A later miss:
       SD. PU: LC1. PEM: TC.
   * - LC1, HC1, HC2, HC4, HC6
     - PU: next higher state (HC6 stays). PV, LM or PEM: next lower state, LC1
       falls to AFD.

An active engine keeps prefetches issued for the next ``n`` addresses of its
stream, where ``n`` is the smallest distance with ``n`` times the stream's access
interval at least the measured miss latency (both shift-averaged), capped by the
state's number (1, 1, 2, 4 or 6) and by ``PF_DISTANCE.MAX``. Each average is a
sum ``s`` that starts at ``8x`` on the first sample ``x``, becomes
``s + x - floor(s / 8)`` on each later one, and is read as ``floor(s / 8)``. The
latency's samples are those of ``PF_DISTANCE.LATENCY``. The interval's sample is
taken at each access of the stream (an MP in SD, TC or an active state, or a PU
in AFD or an active state) as its engine takes it, and is the number of cycles
since the stream's last access or, for the first, since the stream started. A
new stream starts its interval again unless affinity rebases it, and until the
first interval sample ``n`` is 1. Each engine keeps the birth ``b``, death ``d``
and length ``l`` of its stream. The density ``δ = l / (d - b + 1)`` is held as
an 8-bit logarithm.

Walkers
~~~~~~~

A queued hint is taken by a free walker, or by the walker already serving its
stream ID, which drops its old walk. From the node base, the walker visits nodes
breadth first. For each node it probes the line of every listed pointer word
(a 64-bit little-endian word at node start plus offset). A hit returns the word,
and a miss allocates a prefetch MSHR whose fill returns it. A non-zero pointer
inside the map is a node of the next level, and its line is prefetched. The
walker stays at most ``depth`` levels ahead of the level of the last node its
stream has used. It stops on a new hint for its stream, or when for
``PF_CTRL.WALK_TIMEOUT`` times 16 cycles none of its nodes has been used and none
of its probes has been answered. A null pointer ends its
branch, and a pointer outside the map ends its branch and is counted as dropped. A
pointer into a host-bias page goes through the home. Each walker holds up to 64
nodes of its frontier, and further nodes are dropped and counted.

Metrics
~~~~~~~

The metrics follow the definitions in the reference dissertation on prefetching
linked data structures, chapter 1: coverage is the share of would-be misses that
prefetching hides, accuracy the share of prefetches that are used, and timeliness
the share of the memory latency that a used prefetch hides. From the counters:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Metric
     - Formula
   * - coverage
     - ``PF_USED / (DEMAND_MISS + PF_USED + PF_LATE)``
   * - accuracy
     - ``(PF_USED + PF_LATE) / PF_ISSUED``
   * - timeliness
     - ``LAT_HIDDEN / ((PF_USED + PF_LATE) * PF_DISTANCE.LATENCY)``

``PF_DISTANCE.LATENCY`` averages demand misses only and reads 0 until the first,
so timeliness from the counters has no value when every miss was prefetched.

A prefetched line counts as used or late at its first demand access, and then
no more. A demand access that joins a prefetch MSHR in the cycle the fill
installs the line re-enters and counts as a use. When a snoop takes the
prefetched copy before the fill has served the joined access or installed the
line, the access is not late. It misses again and counts in CNT_DEMAND_MISS
alone. A store or atomic that joins a prefetch MSHR granted shared counts as
late, and its Upgrade counts in CNT_DEMAND_MISS. A prefetched line counts as
unused once, when it leaves the cache unused, except a way invalidated for an
uncorrectable tag error, whose flag cannot be trusted. A bank adds at most
65,535 cycles to CNT_LAT_HIDDEN in one cycle, and a use and a late count of
the same cycle add their sum up to that value.

Maintenance
-----------

One maintenance command runs at a time. A range command applies its operation to
``MAINT_LINES`` consecutive lines from ``MAINT_ADDR``, issuing one line a cycle
over the banks. A set/way command applies it to the line held in one way.
Absent lines are skipped. Each line operation obeys
the per-line order. Clean on an M line sends WbClean (host memory) or writes
device memory, and leaves the line E. Invalidate drops the line without
writeback. Clean-invalidate cleans and then drops. The command is done when all
line operations are performed and all writebacks they caused are acknowledged.
Then ``MAINT_STATUS.DONE`` and ``IRQ_STATUS.MAINT`` are set.

A command written while one runs, with operation 0, with a range of 0 or more
than 2^24 lines, with a range whose lines do not all lie in the host window or
all in the device window (D build), or with a set, way or bank beyond the build,
sets ``MAINT_STATUS.ERROR`` and is ignored.

A command takes its operation from the MAINT_CMD write that carries GO and the
other fields from the registers as they stand. The registers can be rewritten
while a command runs, and the running command keeps the values it started with.
A read of MAINT_STATUS after the GO write shows BUSY or ERROR. DONE and ERROR
stay set until software clears them.

Progress under traffic
~~~~~~~~~~~~~~~~~~~~~~

A line operation takes a wait entry of its bank before it enters the pipeline,
and its place in the line's order is the order of allocation, except that a
flip's operation goes ahead of waiting requests as section Flips states. Port requests and
prefetches leave entries to line operations. While a line operation has been
offered to the bank in the last 16 cycles, a bank accepts a port request or
prefetch only while more than two entries (H build) or three entries (D build)
were free in the cycle before. Otherwise the D build keeps one entry, for a
flip's operations, and the H build none. In the D build a maintenance operation
is allocated only while more than two entries were free, so the last one stays
for a flip's operations. A maintenance operation can wait on the wait list of a
miss that the flip's mark holds, and only the end of the flip releases it. The
port and the line operations take turns at the allocation, and a line operation
is allocated only while no port request waits ahead of it for S0.

With one entry for its operations, a bank performs one line of a range every
``T_line`` cycles under any traffic, as long as the line has no MSHR, fill or
victim entry, no replay is waiting for it and, for the clean of a modified line,
a victim entry is free.

.. list-table:: One line of a range, worst case
   :header-rows: 1
   :widths: 70 30

   * - Term
     - Cycles
   * - previous operation from S0 to the release of its wait entry in S6
     - 7
   * - free count registered for the allocation
     - 1
   * - the port's turn at the allocation
     - 1
   * - two port requests accepted meanwhile take S0, one arbitration share each
     - 8
   * - allocation to the operation queue
     - 1
   * - arbitration share, the operation into S0
     - 4
   * - S0 held after a kill (S3 to S0 register)
     - 1
   * - forced fill slot
     - 1
   * - ``T_line``
     - 24

An operation that meets an MSHR, fill or victim entry of its line, or a replay of
its line, waits for it. So does the clean of a modified line that finds every
victim entry taken. Each of those waits is at most ``T_wait``. Every wait entry
of the bank can hold a request ahead of it, and each of those takes at most one
host latency ``L`` (a request to its grant's last data beat or to its WbAck, a
Retry included) and the MSHR reuse bound.
The first operation of a command can find every entry taken by requests that
arrived while no operation ran, and waits up to ``T_wait`` for one to free. The
command is done once the last writeback is acknowledged.

.. code-block:: text

   WAITS   = MSHRS / BANKS + 8
   T_wait  = WAITS * (L + 12)
   T_range = T_line * ceil(N / BANKS) + (n + 1) * T_wait + L

``N`` is the number of lines of the range and ``n`` the number of them that have
such an entry or replay, or need a victim entry, when their operation arrives.
The time runs from the APB write of GO to the setting of ``MAINT_STATUS.DONE``.

In the D build a bank takes a flip's operations ahead of maintenance, but not
without limit. Once the bank has taken four flip operations since it last took
a maintenance operation, a waiting maintenance operation is offered next. Each
line of the range therefore waits behind at most four flip operations at its
bank, each taking at most ``T_line``. While flips run, back to back or not, the
bound is

.. code-block:: text

   T_range_flip = 5 * T_line * ceil(N / BANKS) + (n + 1) * T_wait + L

A single flip adds at most ``T_line`` for each line of its page in the bank to
``T_range`` instead, which is less for a long range. An operation that meets a
miss held by a flip's mark waits for the end of that flip.

Invalidate of a modified line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An invalidate drops a modified host memory line, or a modified host-bias line
of device memory, without a message, so the home still records the device as
holding the line in M. The device sends nothing more about that copy: no
DirtyEvict, WbClean or snoop data. The home takes the device's next message for
the line as the end of that copy, and neither of the following is a protocol
error.

- A snoop to the device, SnpInv or SnpShared, is answered RspI without data.
  The home records the device as I, keeps the memory value (for a host-bias line
  of device memory, the value in device memory) and completes the snoop's
  transaction with it, as for any owner that answers RspI.
- A RdShared or RdOwn from the device, with no snoop in between, is served as a
  request from I. The home records the device as I before it handles the
  request, sends the device no snoop for it, and grants with the memory value
  (after a HostRd for a host-bias line of device memory). It does not wait for a
  writeback, since none comes. If a GrantPending snoop of the line to the device
  is unanswered when the request arrives, the home answers the request with
  Retry as rule 8 of Home obligations states.

In both cases the writes that the device performed on the line and had not
written back are lost, as the command asks, and every agent then reads the
memory value. An invalidate of a line the device holds in S or E changes the
home's view in the same way, and the home already handles it as a silent
eviction.

Registers
---------

Registers are 32 bits at the offsets below. Reserved bits read 0 and ignore
writes. Bytes whose PSTRB bit is clear are not written. An unmapped or misaligned
offset gets PSLVERR and read data 0. So does a write to a read-only register,
which changes nothing. A read of a write-only register returns 0. D-build
registers read 0 and ignore writes, without error, in the H build.

.. list-table:: Access types
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Meaning
   * - RO
     - read only
   * - RW
     - read and write
   * - WO
     - write only, reads 0
   * - W1C
     - writing 1 clears the bit
   * - WC
     - any write clears the register

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Type
     - Reset
     - Content
   * - 0x000
     - ID
     - RO
     - 0x5EAC0001
     - block identifier
   * - 0x004
     - CONFIG0
     - RO
     - build
     - size parameters
   * - 0x008
     - CONFIG1
     - RO
     - build
     - resource counts
   * - 0x010
     - STATUS
     - RO
     - 0
     - sweep, link and busy flags
   * - 0x014
     - SWEEP
     - RO
     - 0
     - reset sweep progress
   * - 0x020, 0x024
     - HOST_BASE_LO, HI
     - RW
     - 0
     - host window base page
   * - 0x028, 0x02C
     - HOST_LIMIT_LO, HI
     - RW
     - 0
     - host window limit page
   * - 0x030, 0x034
     - DEV_BASE_LO, HI
     - RW (D)
     - 0
     - device window base page
   * - 0x038, 0x03C
     - DEV_LIMIT_LO, HI
     - RW (D)
     - 0
     - device window limit page
   * - 0x040, 0x044
     - BIAS_BASE_LO, HI
     - RW (D)
     - 0
     - bias table offset in device memory
   * - 0x050
     - PF_CTRL
     - RW
     - 0x00400040
     - prefetch enables, reserve, walker timeout
   * - 0x054
     - PF_DISTANCE
     - RW, RO
     - 0x0000C810
     - distance cap, affinity window, measured latency
   * - 0x060
     - MAINT_CMD
     - RW
     - 0
     - maintenance command
   * - 0x064, 0x068
     - MAINT_ADDR_LO, HI
     - RW
     - 0
     - range start
   * - 0x06C
     - MAINT_LINES
     - RW
     - 0
     - range length in lines
   * - 0x070
     - MAINT_SETWAY
     - RW
     - 0
     - set/way target
   * - 0x074
     - MAINT_STATUS
     - RO, W1C
     - 0
     - maintenance status
   * - 0x080
     - FLIP_CMD
     - WO (D)
     - 0
     - flip command
   * - 0x084, 0x088
     - FLIP_PAGE_LO, HI
     - RW (D)
     - 0
     - page to flip
   * - 0x08C
     - FLIP_STATUS
     - RO, W1C (D)
     - 0
     - software flip status
   * - 0x100
     - ERR_STATUS
     - RO, W1C
     - 0
     - error log status
   * - 0x104
     - ERR_TYPE
     - RO
     - 0
     - type of the first error
   * - 0x108, 0x10C
     - ERR_ADDR_LO, HI
     - RO
     - 0
     - line byte address of the first error
   * - 0x110
     - ERR_LOC
     - RO
     - 0
     - bank, set and way of the first error
   * - 0x114
     - ERR_SYNDROME
     - RO
     - 0
     - syndrome and word of the first error
   * - 0x118
     - ERR_CE_COUNT
     - WC
     - 0
     - correctable events, saturating
   * - 0x11C
     - ERR_UE_COUNT
     - WC
     - 0
     - uncorrectable events, saturating
   * - 0x120
     - ERR_INJECT
     - RW
     - 0
     - error injection
   * - 0x130
     - IRQ_STATUS
     - W1C
     - 0
     - interrupt causes
   * - 0x134
     - IRQ_ENABLE
     - RW
     - 0
     - interrupt enables
   * - 0x1FC
     - CNT_CTRL
     - WO
     - 0
     - counter control
   * - 0x200 to 0x238
     - CNT_*
     - RO
     - 0
     - event counters

Fields
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 12 16 52

   * - Register
     - Bits
     - Field
     - Meaning
   * - CONFIG0
     - [2:0]
     - CAPACITY
     - log2(CAPACITY / 64 KiB)
   * - CONFIG0
     - [5:4]
     - WAYS
     - log2(WAYS) - 2
   * - CONFIG0
     - [10:8]
     - BANKS
     - log2(BANKS)
   * - CONFIG0
     - [14:12]
     - PORTS
     - PORTS - 1
   * - CONFIG0
     - [16]
     - DEVICE_MEM
     - 1 in the D build
   * - CONFIG1
     - [7:0]
     - MSHRS
     - MSHRS (128 reads 0x80)
   * - CONFIG1
     - [13:8]
     - ENGINES
     - STRIDE_ENGINES
   * - CONFIG1
     - [19:16]
     - WALKERS
     - WALKERS
   * - STATUS
     - [0]
     - SWEEP_DONE
     - the tag sweep has finished
   * - STATUS
     - [1]
     - LINK_UP
     - LinkResetAck received, ports ready
   * - STATUS
     - [2]
     - MAINT_BUSY
     - a maintenance command runs
   * - STATUS
     - [3]
     - FLIP_BUSY
     - a software or host-triggered flip runs
   * - SWEEP
     - [15:0]
     - SETS
     - sets swept in each bank (banks sweep in lockstep)
   * - HOST_BASE_LO, HOST_LIMIT_LO, DEV_BASE_LO, DEV_LIMIT_LO, FLIP_PAGE_LO
     - [31:0]
     - PAGE
     - page number bits [31:0]
   * - HOST_BASE_HI, HOST_LIMIT_HI, DEV_BASE_HI, DEV_LIMIT_HI, FLIP_PAGE_HI
     - [3:0]
     - PAGE
     - page number bits [35:32]
   * - BIAS_BASE_LO
     - [31:3]
     - OFFSET
     - offset bits [31:3], 8-byte aligned
   * - BIAS_BASE_HI
     - [15:0]
     - OFFSET
     - offset bits [47:32]
   * - PF_CTRL
     - [0]
     - STRIDE_EN
     - stride engines enabled
   * - PF_CTRL
     - [1]
     - WALK_EN
     - walkers enabled
   * - PF_CTRL
     - [11:4]
     - RESERVE
     - MSHRs per bank kept free of prefetches, reset 4
   * - PF_CTRL
     - [23:16]
     - WALK_TIMEOUT
     - walker idle timeout in units of 16 cycles, reset 64
   * - PF_DISTANCE
     - [5:0]
     - MAX
     - largest prefetch-ahead distance, reset 16
   * - PF_DISTANCE
     - [15:8]
     - AFFINITY
     - affinity window ``w`` in training events, reset 200
   * - PF_DISTANCE
     - [31:16]
     - LATENCY
     - RO, latency in cycles of demand misses only, from allocation to the
       last beat of the fill, shift-averaged with at most one sample a cycle
       over the banks, 0 until the first
   * - MAINT_CMD
     - [1:0]
     - OP
     - 1 clean, 2 invalidate, 3 clean-invalidate
   * - MAINT_CMD
     - [4]
     - SETWAY
     - 0 range, 1 set/way
   * - MAINT_CMD
     - [31]
     - GO
     - write 1 to start, reads 0, other fields read back
   * - MAINT_ADDR_LO
     - [31:6]
     - ADDR
     - start byte address bits [31:6]
   * - MAINT_ADDR_HI
     - [15:0]
     - ADDR
     - start byte address bits [47:32]
   * - MAINT_LINES
     - [24:0]
     - LINES
     - 1 to 2^24
   * - MAINT_SETWAY
     - [15:0], [19:16], [26:24]
     - SET, WAY, BANK
     - target entry
   * - MAINT_STATUS, FLIP_STATUS
     - [0]
     - BUSY
     - RO, a command runs
   * - MAINT_STATUS, FLIP_STATUS
     - [1]
     - DONE
     - W1C, the last command finished
   * - MAINT_STATUS, FLIP_STATUS
     - [2]
     - ERROR
     - W1C, a command was refused, or (FLIP_STATUS) a flip's table update failed
   * - FLIP_CMD
     - [0]
     - TARGET
     - 0 host bias, 1 device bias
   * - FLIP_CMD
     - [31]
     - GO
     - write 1 to start, refused (ERROR) while busy or for a page outside the
       device window
   * - ERR_STATUS
     - [0]
     - VALID
     - W1C, writing 1 clears the whole record, OVERFLOW and UE included
   * - ERR_STATUS
     - [1]
     - OVERFLOW
     - another event came after the first
   * - ERR_STATUS
     - [2]
     - UE
     - the first event was uncorrectable
   * - ERR_STATUS
     - [3]
     - LOST
     - W1C, an error queue was full and dropped an event
   * - ERR_TYPE
     - [3:0]
     - TYPE
     - error type of the first event
   * - ERR_ADDR_LO
     - [31:6]
     - ADDR
     - line byte address bits [31:6]
   * - ERR_ADDR_HI
     - [15:0]
     - ADDR
     - line byte address bits [47:32]
   * - ERR_LOC
     - [3:0], [6:4], [31:16]
     - WAY, BANK, SET
     - location in the cache
   * - ERR_SYNDROME
     - [7:0], [11:8]
     - SYNDROME, WORD
     - syndrome (of the first copy for tags) and word index (data)
   * - ERR_INJECT
     - [0]
     - ARM
     - arm one injection, clears when applied
   * - ERR_INJECT
     - [1]
     - TARGET
     - 0 tag array, 1 data array
   * - ERR_INJECT
     - [2]
     - DOUBLE
     - flip BIT1 as well
   * - ERR_INJECT
     - [3]
     - BOTH
     - tag target: flip the same bits in both copies
   * - ERR_INJECT
     - [10:4], [18:12]
     - BIT0, BIT1
     - code bit numbers
   * - ERR_INJECT
     - [22:20], [27:24]
     - BANK, WORD
     - target bank, and word for data
   * - IRQ_STATUS, IRQ_ENABLE
     - [0]
     - MAINT
     - maintenance done
   * - IRQ_STATUS, IRQ_ENABLE
     - [1]
     - UE
     - an uncorrectable error event
   * - IRQ_STATUS, IRQ_ENABLE
     - [2]
     - FLIP
     - software flip done
   * - CNT_CTRL
     - [0]
     - CLEAR
     - write 1 to clear all counters

Counters
~~~~~~~~

Counters are 32 bits and wrap. Each event is taken in the cycle in which its
bank (or, for a drop in the stride or walker unit, that unit) acts on it, and a
read whose setup phase is three or more cycles later sees it. A snoop is taken
when its bank takes it, at the earliest two cycles after it is on h2d SNP, and a
Retry two cycles after it is on h2d RSP. A DirtyEvict or WbClean is taken when
it enters its bank's link request queue, at least two cycles before it is on d2h
REQ, and a dirty line written to device memory when the device memory path takes
its last beat from the bank. Hits, misses and the prefetch events are taken in
the tag pipeline, except that a late prefetch is taken in the cycle after its
fill finishes and a line dropped for an uncorrectable data error is taken one
or two cycles after its data check. None of them has a fixed time at the
ports. An event taken in the cycle before the access phase of a CNT_CTRL.CLEAR
write, or later, is counted after the clear, and an earlier one is cleared.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Offset
     - Name
     - Counts
   * - 0x200
     - CNT_HIT
     - port line requests that found the line present with the permission they
       need when they reached the tag pipeline
   * - 0x204
     - CNT_MISS
     - port line requests that did not hit (they allocated an MSHR or waited on
       an MSHR, fill or victim entry)
   * - 0x208
     - CNT_SNOOP
     - snoops received
   * - 0x20C
     - CNT_WRITEBACK
     - DirtyEvict and WbClean sent, and dirty lines written to device memory
   * - 0x210
     - CNT_RETRY
     - Retry responses received
   * - 0x220
     - CNT_PF_ISSUED
     - prefetches and walker probes that allocated an MSHR
   * - 0x224
     - CNT_PF_USED
     - first demand accesses to a prefetched line present in the cache
   * - 0x228
     - CNT_PF_LATE
     - first demand accesses that joined a prefetch MSHR, each counted when
       its fill finishes, and only if the fill performed a demand access or
       installed the line before a snoop took the copy
   * - 0x22C
     - CNT_PF_UNUSED
     - prefetched lines evicted, invalidated by a snoop or a line operation,
       or dropped for an uncorrectable data error, before any demand use
   * - 0x230
     - CNT_DEMAND_MISS
     - port line requests that allocated an MSHR, for a miss or an Upgrade
   * - 0x234
     - CNT_LAT_HIDDEN
     - cycles of miss latency hidden: for a used line its fill latency, for a
       late one the cycles from the prefetch request to the demand's arrival,
       added with its CNT_PF_LATE count
   * - 0x238
     - CNT_PF_DROPPED
     - prefetches, walker pointers, hints and training events dropped

Reset
-----

The block has one clock domain and one reset. While ``rst_n`` is low, and for the
two cycles of its resynchronization, every control state is cleared: registers
take their reset values, windows are empty, MSHRs, queues, buffers, the bias cache
and the error log are empty, and counters are zero. No AXI port is ready, every
link output (valid and credit) is low, ``apb_pready`` and ``irq`` are low, and
the device memory master issues nothing. ``apb_pready`` is driven from a flop, so
it falls at the first clock edge with ``rst_n`` low and rises one cycle after the
resynchronization ends. An access phase in the cycle before it rises is a wait
state, and the access is served in the next cycle. Data arrays are not cleared. A reset in
mid-traffic abandons everything in flight, including AXI transfers partly
handshaken.

After reset each bank sweeps its tags, one set a cycle, all banks in lockstep,
writing every way invalid with correct check bits (``SWEEP`` shows the progress
and ``STATUS.SWEEP_DONE`` the end). The device then sends LinkReset and waits for
LinkResetAck as the link protocol states. APB works from the end of reset,
through the sweep and the link reset. The ports accept transfers from the cycle
that ``STATUS.LINK_UP`` rises, including an access presented in that first
cycle.

The home sees every device output low during reset, then LinkReset. Its obligations
on LinkReset (abandon, poison lines recorded as device-owned, re-issue credits)
are given under Link reset. A device reset is the only way to restart the link.

Bounds
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Bound
     - Value
   * - snoop answer
     - A snoop's answer, with its data beats, is sent within 40 cycles of the
       snoop's arrival, or of the arrival of the grant it is held for.
   * - snoops in flight
     - At most 8 snoops are outstanding at the device (its snoop credits).
   * - MSHR reuse
     - An MSHR is allocated again at most 12 cycles later than the host latency
       of its previous request, from the cycle in which the host agent takes the
       request from its bank to the cycle in which the last data beat reaches
       the bank, two cycles after it is on h2d DATA. The cycles from allocation
       to the request leaving, from the last data beat to free, and from free to
       the next allocation sum to at most 12. In the D build a device memory
       line that the bank refuses delays the request further (``T_stage``
       below).
   * - arbitration share
     - In any four consecutive cycles in which a request other than a snoop or a
       replay is waiting at a bank's arbiter, at least one cycle grants such a
       request. Among those, flip operations come first, then maintenance,
       except for the turn that maintenance gets behind four flip operations
       (Maintenance, progress under traffic).
   * - flip to host bias
     - ``T_flip`` below, for a page with no misses in flight.
   * - maintenance range
     - ``T_range``, or ``T_range_flip`` while flips run, under Maintenance,
       progress under traffic.
   * - host request waiting for the host flip context
     - ``T_host`` below.
   * - device memory read data stage
     - ``T_stage`` below.
   * - host request service
     - ``T_rd`` and ``T_wr`` below, for a host-bias page and no flip.

The snoop bound holds in the worst case that the snoop credits allow. All 8
outstanding snoops go to one bank and each forwards dirty data, so 16 snoop data
beats share d2h DATA. A DirtyEvict beat has just been taken for the link when the
first snoop beat is offered, a fill that has waited two cycles takes the data
array once, and the S0 arbiter gives one slot to a waiting request because of
the arbitration share. S3 reaches S0 through a register, so S0 holds for one
cycle after a kill. The home returns DATA credits within 4 cycles, and 32
credits therefore never stall the channel. The sum below bounds the last beat of
the last answer.

.. list-table:: Snoop answer, worst case
   :header-rows: 1
   :widths: 70 30

   * - Term
     - Cycles
   * - ingress register, snoop buffer and the bank's snoop queue
     - 3
   * - arbitration share, one slot to a waiting request
     - 1
   * - forced fill slot
     - 1
   * - S0 held after a kill (S3 to S0 register)
     - 1
   * - bank pipeline S0 to S6, first snoop
     - 7
   * - answer path from S6 to the host agent
     - 2
   * - DirtyEvict beat in flight
     - 1
   * - snoop data beats, 8 snoops of 2 beats
     - 16
   * - egress register onto the link
     - 1
   * - total
     - 33, a margin of 7 against 40

The other seven snoops do not lengthen the sum. The 8 snoops take S0 within 11
cycles (8 slots and 3 share slots), so the last one offers its beats 24 cycles
after arrival, while the channel needs 2 cycles per snoop and stays busy with
snoop beats from the first answer on. Fifteen credits would need 30 beats and
give 47 cycles. A held snoop keeps its credit, is one of the 8, and counts from
the arrival of its grant or Retry, whose ingress takes no longer than the
snoop's.

The flip bound assumes a device memory that is always ready and answers reads in
``L_r`` cycles and writes in ``L_w`` cycles (last W beat to B), a master that
carries no other traffic than the flip's and the victim writes of other lines, and
no eviction of another line that takes a victim entry while the flip runs. A
victim entry that another line holds when the flip starts is released by the
write response of a device memory line, or by the WbAck of a host memory line's
DirtyEvict or WbClean. Such writebacks hold at most seven of a bank's eight
victim entries, because a bank keeps one for the heads of its draining fill
lists and a flip's operations. ``L_wb`` is the home's writeback latency, from the
writeback request leaving the device to its WbAck arriving, which the home
determines. The bound is the sum of four terms.

1. Start. A bias cache miss reads the table line, and the flip looks up the page
   once more before it flushes. The read takes ``L_r`` and the queues and the two
   lookups 16 cycles.
2. Flush. The 64 clean-invalidates are issued one a cycle to every bank at once,
   so the bank with the most lines of the page gets ``ceil(64 / BANKS)``. A
   maintenance command can place one operation after every four of them, which
   adds ``ceil(64 / (4 * BANKS))`` operations. The arbitration share lets each
   operation in within four cycles. The bank pipeline, the victim read and the
   return of the done add 16 cycles.
3. Writebacks. A dirty line leaves through one of the eight victim entries of its
   bank. Each round writes at most ``8 * BANKS`` lines and waits one write
   latency. The master takes one line a cycle, and a bank sends one line every two
   cycles, so a round issues in ``max(8 * BANKS, 16)`` cycles. The write queue, the
   write response stage and the done take 8 more. One extra round covers victim
   entries that other lines hold when the flip starts. It waits
   ``L_held = max(L_w, L_wb)`` for them, because an entry held by a host memory
   writeback is released only by its WbAck.
4. Table write. The update passes the cache, takes the write queue and waits one
   write latency, 8 cycles beyond ``L_w``.

.. code-block:: text

   T_flip = (L_r + 16)
          + 4 * (ceil(64 / BANKS) + ceil(64 / (4 * BANKS))) + 16
          + ceil(64 / (8 * BANKS)) * (L_w + max(8 * BANKS, 16) + 8)
          + (L_held + max(8 * BANKS, 16) + 8)
          + (L_w + 8)

The figures below take ``L_wb <= L_w``, so ``L_held = L_w``. With ``L_r = L_w =
40`` the default build (``BANKS = 4``) gives ``56 + 96 + 3 * 80 + 48 = 440``
cycles. The smallest corner (``BANKS = 1``) gives ``56 + 336 + 9 * 64 + 48 =
1,016`` cycles, two banks ``56 + 176 + 5 * 64 + 48 = 600`` cycles and the largest
corner (``BANKS = 8``) ``56 + 56 + 2 * 112 + 48 = 384`` cycles. For a software
flip the time runs from the access phase of the FLIP_CMD write to the first
cycle from which a read of FLIP_STATUS returns DONE set, the cycle in which the
page's mark clears. A host-triggered flip runs from the arrival of its host
request to the clearing of the mark, which the ports show only through
``T_host``. The bound is for a flip that runs alone and requires ``WRITE_SLOTS``
of at least ``8 * BANKS``. A second flip at the same time takes every other flip
slot of a bank both flush and shares the victim entries and the master, which at
most doubles the flush and writeback terms. A flip to device bias has the same
bound plus the time from BiasAcquire to BiasGrant, which the home determines.

A host request that must wait for the host flip context (section Flips) first
waits for the flip that is running, then for at most ``HOST_SLOTS - 1`` flips of
older waiting requests, and then runs its own. Every waiting request looks its
page up again when a flip ends. The bias cache takes one lookup a cycle in turn
from the ``BANKS`` banks, the host requests and the two flip contexts, and the
host requests take their turns in slot order, so the oldest request's lookup is
answered within ``T_look`` cycles and the next flip starts then.

When its own flip ends the request looks its page up again, within
``T_look``, and is then served. A HostRd is on the master's AR channel 3 cycles
after its lookup answer, and its HostRdData is on d2h RSP 5 cycles after the
read data. A HostWr is on AW and W 3 cycles after its answer, and its HostWrAck
is on d2h RSP 4 cycles after the write response.

.. code-block:: text

   T_look = L_r + 16 + HOST_SLOTS * (BANKS + 3)
   T_host = T_flip + HOST_SLOTS * (T_look + T_flip) + T_look + max(L_r, L_w) + 8

``T_host`` runs from the request's arrival on h2d REQ to its HostRdData or
HostWrAck on d2h RSP, for flips that run alone under the assumptions of
``T_flip``, with d2h RSP and DATA credits available and no snoop data waiting
for d2h DATA. The default build with ``L_r = L_w = 40`` gives ``T_look = 112``
and ``T_host = 440 + 8 * 552 + 112 + 48 = 5,016`` cycles. A software flip of the
same page parks the request behind its own mark instead, which adds one
``T_flip``.

Device memory read data enters the banks one 32-byte beat a cycle, and a bank
takes a device memory beat only in a cycle in which it takes no link response
or grant data beat that matches one of its requests. A bank that refuses a device
memory beat sends no new request from its MSHRs on d2h REQ until the line's
second beat is in. Requests already in its two-entry link request queue still
leave, and so do writebacks, because a WbAck does not refuse the beat. The line therefore waits only for the answers to requests that the bank
sent before the hold, and each of its ``MSHRS / BANKS`` entries brings at most a
response and two data beats, whatever the home's latency. A fill line leaves the
stage, and the stage takes the next R beat, within

.. code-block:: text

   T_stage = 3 * MSHRS / BANKS + 2

cycles of the line's R handshake (74 cycles in the default build, 26 at the
smallest corner). A hold ends in the cycle after the line's second beat is in,
so each line delays the bank's requests by at most ``T_stage + 1`` cycles. Holds
can follow one another only while answers to requests sent before them arrive,
and the entries bound those answers. A host read line leaves the stage
within 4 cycles when d2h DATA credits are available and no snoop data waits,
because snoop data goes first and each of its beats waits for at most one
writeback beat. A table line leaves in the cycle after its R handshake. A line
whose read has an error response first waits until the error log takes its
report.

The stage holds one line at a time for every bank, the host reads and the table
reads, and the read queue and the read slots are shared the same way. A HostRd or
HostWr to a page in host bias that waits for no flip is answered within ``T_rd``
or ``T_wr`` cycles. The time runs from the latest of the request's arrival on h2d
REQ, the answer to an earlier host request to the same line, and for a HostWr
its last data beat, to its HostRdData or HostWrAck on d2h RSP. The bounds assume
a device memory slave that is always ready, answers every read within ``L_r``
cycles of its AR handshake in the order of the AR handshakes, and answers every
write within ``L_w`` cycles. They also assume d2h RSP and DATA credits available,
no snoop data waiting for d2h DATA, and no bias cache miss other than one for
the request's own page. The bound is the sum of the following terms.

1. Lookup. The request's lookup is answered within ``T_look``, and the request
   reaches its queue 3 cycles later.
2. Queue. Host requests are offered in turn over the host slots, and each queue
   takes one request a cycle in turn from the ``BANKS`` banks, the host requests
   and the bias table, so at most ``HOST_SLOTS * (BANKS + 2)`` requests enter
   before it, and it may find 16 already queued.
3. Writes. The write queue issues one write a cycle while a write slot is free.
   A full set of slots frees one within ``L_w + 2`` cycles, and a write to a line
   with a write in flight waits as long, so every write that the device memory
   path holds is answered within ``T_wq = 17 * (L_w + 2)`` cycles of entering the
   write queue. A HostWr is answered
   4 cycles after its write response.
4. Reads. A read issues when a read slot is free and no earlier write to its line
   is pending. Those writes were all accepted before the read entered the queue,
   which adds ``T_wq`` once for the reads ahead of it and its own. With every
   read slot in flight, the oldest read returns within ``L_r`` of its AR handshake
   and the stage takes it within ``T_stage``, so a slot frees within
   ``max(T_stage, L_r) + 1`` cycles. After its AR handshake a read waits at the
   stage behind at most ``READ_SLOTS - 1`` (31) reads and the line already
   there, each within ``T_stage``. HostRdData is on d2h RSP within 9 cycles of
   the read's R handshake.

.. code-block:: text

   T_wq = 17 * (L_w + 2)
   T_rd = T_look + T_wq + (HOST_SLOTS * (BANKS + 2) + 16) * (max(T_stage, L_r) + 1)
        + L_r + READ_SLOTS * T_stage + 16
   T_wr = T_look + (HOST_SLOTS * (BANKS + 2) + 17) * (L_w + 2) + 16

With ``L_r = L_w = 40`` the default build gives ``T_rd = 112 + 714 + 64 * 75 + 40
+ 32 * 74 + 16 = 8,050`` and ``T_wr = 112 + 65 * 42 + 16 = 2,858`` cycles, and the
smallest corner ``T_rd = 88 + 714 + 40 * 41 + 40 + 32 * 26 + 16 = 3,330`` and
``T_wr = 88 + 41 * 42 + 16 = 1,826`` cycles. A request that waits for a flip is
bounded by ``T_host`` instead. The bounds count every read slot and queue entry as
taken by another line, so they are far above the times of ordinary traffic.
