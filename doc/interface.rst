Lena-PMC interface specification
================================

Lena-PMC is a pooled-memory controller for a type-3 memory expander. It joins
``NUM_HOSTS`` host ports to ``NUM_MEDIA`` AXI4 media ports and lets the hosts
share the DRAM behind the media ports. Every host sees memory through its own
address decoders, and every access is checked against the extent table before
it reaches media. Each media port has one home, the unit that serves and
orders every request to that port, so home m is media port m. The block runs
on one clock (``clk``, 360 MHz in the ASAP7 reference flow) with one
active-low asynchronous reset (``rst_n``).

This document describes what you see at the ports and registers. It is the
reference for your testbench and for software. The internal structure is
described in Lena-PMC microarchitecture.

Parameters
----------

============================ ========= ===================================================
Parameter                    Default   Legal values
============================ ========= ===================================================
``NUM_HOSTS``                4         1 to 8
``NUM_MEDIA``                8         1 to 16
``TRACKER_ENTRIES``          512       64 to 2048, shared equally among the homes, at
                                       least 8 per home
``SF_ENTRIES``               65536     4096 to 131072
``NUM_DECODERS``             8         1 to 8 per host
``MEDIA_EXTENTS``            256       power of two, 16 to 1024 per media port
``EXTENT_SHIFT``             28        14 to 28, the extent is 2^EXTENT_SHIFT bytes
``MEDIA_ID_WIDTH``           4         2 to 8
``REQ_CREDITS``              16        8 to 64 REQ credits advertised per host
``XBAR_DEPTH``               2         1 to 8, per-(host, home) request FIFO depth
``READ_BUF_SLOTS``           64        8 to 256 read-buffer slots per media port (see
                                       Media ports for the reads in flight)
``FEATURE_SF``               1         0 or 1, needs ``FEATURE_DC``
``FEATURE_DC``               1         0 or 1
``FEATURE_SCRUB``            1         0 or 1
``FEATURE_QOS_REG``          1         0 or 1
============================ ========= ===================================================

Each home has E = floor(``TRACKER_ENTRIES`` / ``NUM_MEDIA``) tracker entries
for requests, and the remainder of the division is not used (170 per home for
512 entries on 3 media ports). ``TRACKER_ENTRIES`` counts only these request
entries. The background entry of each home and, with ``FEATURE_SF``, its
eviction entries and dirty-data slots come in addition. ``BUILD_TABLE`` reads
the parameter as built, so it reads 512 in that build although 510 entries are
used. The address width of a media port is
``AXI_ADDR_W = EXTENT_SHIFT + log2(MEDIA_EXTENTS)``, 36 bits in the default
build. The minimal build sets the four ``FEATURE_`` parameters to 0.

Every integer inside a range is legal, and only ``MEDIA_EXTENTS`` must be a
power of two. A parameter outside its legal values stops elaboration with an
error message that names the rule. This includes ``FEATURE_SF`` = 1 with
``FEATURE_DC`` = 0 and a build with fewer than 8 tracker entries per home (for
example 64 entries on 16 media ports). The range of ``SF_ENTRIES`` is checked
in every build, also with ``FEATURE_SF`` = 0, and ``BUILD_SF`` reads the
parameter.

Ports
-----

Every port is sampled on the rising edge of ``clk``. The host ports are arrays
indexed by host, and the media ports are arrays indexed by media port. Every
output is driven from flops, so no output depends on an input of the same
cycle.

=========================== ====== ======================= =============================================
Port                        Dir    Width or type           Description
=========================== ====== ======================= =============================================
``clk``                     in     1                       clock
``rst_n``                   in     1                       asynchronous reset, active low
``host_req_valid[h]``       in     1                       REQ transfer from host h
``host_req[h]``             in     ``host_req_t``          REQ payload
``host_req_credit[h]``      out    1                       one REQ credit returned to host h
``host_ndr_valid[h]``       out    1                       NDR transfer to host h
``host_ndr[h]``             out    ``host_ndr_t``          NDR payload
``host_ndr_credit[h]``      in     1                       one NDR credit returned by host h
``host_drs_valid[h]``       out    1                       DRS transfer to host h
``host_drs[h]``             out    ``host_drs_t``          DRS payload
``host_drs_credit[h]``      in     1                       one DRS credit returned by host h
``host_bireq_valid[h]``     out    1                       BIREQ transfer to host h
``host_bireq[h]``           out    ``host_bireq_t``        BIREQ payload
``host_bireq_credit[h]``    in     1                       one BIREQ credit returned by host h
``host_birsp_valid[h]``     in     1                       BIRSP transfer from host h
``host_birsp[h]``           in     ``host_birsp_t``        BIRSP payload
``host_birsp_credit[h]``    out    1                       one BIRSP credit returned to host h
``media_aw*[m]``            out    AXI4                    write address (``awid``, ``awaddr``,
                                                           ``awlen``, ``awsize``, ``awburst``,
                                                           ``awvalid``, ``awready`` in)
``media_w*[m]``             out    AXI4                    write data (``wdata`` 512, ``wstrb`` 64,
                                                           ``wlast``, ``wuser`` 1, ``wvalid``,
                                                           ``wready`` in)
``media_b*[m]``             in     AXI4                    write response (``bid``, ``bresp``,
                                                           ``bvalid``, ``bready`` out)
``media_ar*[m]``            out    AXI4                    read address (``arid``, ``araddr``,
                                                           ``arlen``, ``arsize``, ``arburst``,
                                                           ``arvalid``, ``arready`` in)
``media_r*[m]``             in     AXI4                    read data (``rid``, ``rdata`` 512,
                                                           ``rresp``, ``rlast``, ``ruser`` 2,
                                                           ``rvalid``, ``rready`` out)
``apb_*``                   in/out APB4                    configuration port, 16-bit byte address,
                                                           32-bit data
``irq``                     out    1                       level interrupt, see Registers
=========================== ====== ======================= =============================================

The other AXI4 and APB4 signals have their standard widths: ``AxLEN`` 8,
``AxSIZE`` 3, ``AxBURST`` 2, ``xRESP`` 2, ``apb_pstrb`` 4 and ``apb_pprot`` 3.
The ID width is ``MEDIA_ID_WIDTH`` and the address width ``AXI_ADDR_W``.

The media ports have no AxLOCK, AxCACHE, AxPROT, AxQOS, AxREGION, AWUSER,
ARUSER or BUSER. A media controller that has these inputs takes them as 0,
and any BUSER it returns is not used.

A payload is undefined while its valid is low, in both directions, and the
device ignores the host payloads then. The control outputs (every valid,
credit and ready output, ``apb_pready``, ``apb_pslverr`` and ``irq``) are
known at all times, and ``apb_prdata`` reads zero outside the last access
cycle of a read. ``apb_pslverr`` is 0 in every cycle except the last access
cycle of a transfer that fails. ``apb_pstrb`` is ignored on a read, so a read
with a nonzero strobe is served normally.

Host channel payloads
---------------------

The payload types are packed structs of ``lpc_pkg``. Fields are listed from
the most significant end.

``host_req_t``

=========== ===== ====================================================================
Field       Bits  Meaning
=========== ===== ====================================================================
``opcode``  2     ``OP_RD`` 0 read, ``OP_WR`` 1 full-line write, ``OP_WRP`` 2 partial
                  write, 3 reserved
``meta``    2     ``META_NC`` 0, ``META_S`` 1 or ``META_E`` 2 for RD, and ``META_NC``
                  0 or ``META_WB`` 3 (writeback) for WR and WRP
``addr``    46    host physical address bits 51 to 6 (one 64-byte line)
``tag``     12    transaction tag, unique among the host's outstanding requests
``mask``    64    byte enables of a WRP (bit i enables byte i), ignored otherwise
``data``    512   write data with byte i in bits 8i+7 to 8i, ignored for RD
=========== ===== ====================================================================

The other payloads are packed the same way:

================ ====================================================================
Type             Fields from the most significant end, with their widths
================ ====================================================================
``host_ndr_t``   ``tag`` (12), ``poison`` (1), ``load`` (2)
``host_drs_t``   ``tag`` (12), ``poison`` (1), ``load`` (2), ``data`` (512)
``host_bireq_t`` ``addr`` (46, HPA bits 51 to 6), ``id`` (8, the BI id)
``host_birsp_t`` ``id`` (8), ``dirty`` (1), ``poison`` (1), ``data`` (512, meaningful
                 when ``dirty`` is 1)
================ ====================================================================

``meta`` matters only on a line of a shared extent in a build with
``FEATURE_SF`` = 1 (see Back-invalidate). Everywhere else a request is served
as if its meta were ``META_NC``, so a writeback to a private extent, or in a
build without the snoop filter, is written to media like any other write. The
one difference that remains is that a writeback is never a forwarding source
(see Ordering and races).

Credits
-------

Every channel uses credit return. The sender may transfer only while it holds
a credit, and each transfer spends one. The receiver returns at most one
credit per cycle by raising its credit wire for one cycle. Both counts are
zero at reset.

================ ============ ==================================================
Channel          Receiver     Credits
================ ============ ==================================================
REQ              device       ``REQ_CREDITS`` per host
BIRSP            device       4 per host
NDR              host         chosen by the host, 1 to 64
DRS              host         chosen by the host, 1 to 64
BIREQ            host         chosen by the host, 1 to 64
================ ============ ==================================================

A credit can be spent from the cycle in which its wire is high, so a host may
send a REQ or a BIRSP in the cycle in which it sees the credit. The device
adds a host's credit to its count at the end of the cycle in which the wire is
high, so an NDR, DRS or BIREQ can use a credit returned in cycle t from cycle
t + 2 on.

The device returns a REQ credit for each request it takes out of its ingress
buffer into decode, including a request it drops as a duplicate. It returns one
owed credit in every cycle in which it owes one and the regulator allows it.
In an idle device
with the regulator disabled, or enabled with a bucket of at least one line, the
credit of a REQ sent in cycle t comes back in exactly cycle t + 2. A host that
sends one request per cycle gets each credit back 2 cycles after its REQ while
decode does not stall, so 2 credits sustain full rate in an idle device. The
minimum of 8 covers short decode stalls. The default build advertises 16. There
is no bound on the return while the host's decode is stalled (see below) or its
regulator withholds credits. A host may have as many requests outstanding as it
has tags.

The device returns its initial REQ and BIRSP credits once it has left reset and
the extent table walk has finished (see Reset), whatever the snoop-filter walk
is doing. Both start in the same cycle for every
host, the cycle in which ``STATUS.READY`` is set, and come one per cycle, so
the 4 BIRSP credits take 4 cycles and the REQ credits ``REQ_CREDITS`` cycles,
because every regulator is disabled after reset.

The device returns a BIRSP credit when the BIRSP leaves the 4-entry buffer of
the host port, which happens once the previous BIRSP of that host has been
taken by the home named in its id. In an idle device the credit of a BIRSP
sent in cycle t comes back in cycle t + 2. A host can pass one BIRSP every two
cycles. A home takes BIRSPs ahead of host requests and needs no tracker entry
for them, so the BIRSP credits come back whatever the REQ traffic.

The host must return a credit for every response it takes. It may return its
initial NDR, DRS and BIREQ credits in any cycle from cycle 2 on, before or
after the device's first REQ credit, and your testbench must not flag an early
return. A credit wire that is high while ``rst_n`` is low or in cycle 1 (see
Reset) is lost.

The device keeps one count per host and channel of the NDR, DRS and BIREQ
credits that it holds, adds each returned credit and subtracts each response
that it sends. It has no notion of the host's buffer depth, so a host may
return credits at any time, also beyond the number it returned first, as long
as that count never exceeds 64. A count above 64 has an undefined outcome, and
so has a REQ or BIRSP sent without a credit. The device does not check these
rules, so your testbench must treat a breach as an error of the host.

A host's requests pass, in order, its ingress buffer of ``REQ_CREDITS``
entries, two decode stages and one request FIFO of ``XBAR_DEPTH`` entries per
home. When a request finds the FIFO of its home full, decode stalls, and the
host's later requests to every home wait behind it. Decode misses and opcode
3 are answered at the host port from two two-entry queues, one for NDRs and
one for DRSs, and their REQ credits come back when they enter decode, before
their responses. A host that holds back its NDR or DRS credits fills a queue
after two such requests, and decode then stalls in the same way. While decode
is stalled its two stages hold up to two requests, whose REQ credits are
already owed.

The device sends at most one NDR, one DRS and one BIREQ per host per cycle.
Each host port picks its next NDR, and separately its next DRS, round robin
among the homes and its own queue of locally answered requests, one per cycle
while the host has a credit. A response at the head of a home's queue is
therefore sent within ``NUM_MEDIA`` other responses of its channel to that
host. BIREQs to a host are picked the same way, round robin among the homes,
one per cycle while the host has a BIREQ credit, so a BIREQ at the head of a
home's queue is sent within ``NUM_MEDIA`` - 1 other BIREQs to that host.

Requests and responses
----------------------

Each request gets exactly one response, a DRS for a read and an NDR for a
write, and responses come back in any order. A denied or failed request gets
its response with ``poison`` set. A denied read and a read that misses every
decoder get a DRS with zero data, and a read that media answers with poison
gets the data media returned (see Poison). The specification gives no bound in cycles on the time
from a REQ to its response, because a request waits for every earlier request
to its line, for media, for BIRSPs and for its own host's credits. Choose the
watchdog of your testbench from the media latency, the requests queued and the
credits it returns.

========================= ====================================== ====================
Request                   Outcome                                Error record
========================= ====================================== ====================
read, allowed             DRS with the line, poison from media   on media poison
write, allowed            NDR after the write's B handshake      on a write error
any, decode miss          DRS zero and poison, or NDR poison     ``ERR_DECODE_MISS``
opcode 3                  NDR poison                             ``ERR_BAD_OPCODE``
any, denied by firewall   DRS zero and poison, or NDR poison     ``ERR_DENIED``
tag outstanding           dropped, no response                   ``ERR_TAG_DUPLICATE``
========================= ====================================== ====================

The one request without a response is a request whose tag is still
outstanding at that host. It is dropped, its credit is returned and an error
record is logged, and the earlier request with that tag is not affected. A tag
becomes outstanding in the cycle of its REQ transfer and free in the cycle in
which the valid of its response is high. A REQ with that tag in the same cycle
as the response, or later, is a new request, and one in any earlier cycle is a
duplicate.

A request with several faults gets the outcome and the one record of the
first that applies, in the order duplicate tag, opcode 3, decode miss and
denial. Opcode 3 is answered at the host side whether or not its address hits
a decoder.

A meta value that is not defined for the opcode is taken as ``META_NC``. A
partial write changes only the bytes whose mask bit is set, and the mask of a
full write is ignored (all 64 bytes are written). A WRP is always served as a
partial write. With an all-zero mask it goes to media with ``wstrb`` 0 and
gets its NDR after the B response. With an all-ones mask it writes every
byte, and media sees all 64 strobes as for a full write, but it is never a
forwarding source (see Ordering and races). A write carries no poison from the
host. The device sets ``wuser`` (poison) only on a write of data that arrived
poisoned in a dirty BIRSP.

A read that media answers with poison or an error, and a write that media
refuses, complete with poison (see Poison). A refused write keeps its place in
the order of its line, and what media holds for the line after it is what media
made of the write, which the device does not define. A read served from media
later returns what media returns, and a read forwarded from the write before
its B response has already returned the written data. ``ruser[1]`` (corrected)
changes nothing at the host and is counted per media port. ``rresp`` and
``bresp`` of EXOKAY are taken as OKAY.

The ``load`` field of every NDR and DRS is a load level from 0 (light) to 3
(heavy), as Load level defines it. A request answered at the host side (a
decode miss or opcode 3) has no serving home and carries the regulator level
alone.

Address decode
--------------

A device physical address (DPA) is a media port and a byte address local to
that port. Each host has ``NUM_DECODERS`` decoders. A committed decoder maps a
window of host physical addresses (HPA) onto its target ports.

============== =================================================================
Field          Meaning
============== =================================================================
HPA base       first byte of the window, a multiple of the extent size
size           window size in bytes, a nonzero multiple of ways x extent size
DPA base       first local byte on every target port, a multiple of the extent
               size
ways           1, 2, 3, 4, 6, 8, 12 or 16 (codes in ``ways_e``)
granularity    256 B to 16 KB in powers of two (codes in ``gran_e``)
targets        media port of each way position, up to 16
============== =================================================================

======== ===== ========= ===========
Way code Ways  Gran code Granularity
======== ===== ========= ===========
0        1     0         256 B
1        2     1         512 B
2        4     2         1 KB
3        8     3         2 KB
4        16    4         4 KB
8        3     5         8 KB
9        6     6         16 KB
10       12
======== ===== ========= ===========

Every other code is undefined, so a way code of 5 to 7 or 11 to 15 and a
granularity code of 7 are refused.

For an HPA inside the window:

* offset = HPA - base
* chunk = offset / granularity
* position = chunk mod ways, row = chunk div ways
* port = targets[position]
* local = DPA base + row x granularity + (offset mod granularity)

A commit checks the decoder's fields in the order of the table below and is
refused with the status of the first check that fails. These checks keep two
HPAs of one host from reaching one media line. Decoders of different hosts may
overlap freely.

========================== ==== ===================================================
Status                     Code Commit refused when
========================== ==== ===================================================
``DEC_ST_ALIGN``           1    base, size or DPA base is not a multiple of the
                                extent size
``DEC_ST_WAYS``            3    the way code is undefined
``DEC_ST_GRAN``            4    the granularity code is undefined
``DEC_ST_SIZE``            2    size is zero or not a multiple of ways x extent
                                size, the window runs past the top of the 52-bit
                                HPA space, the DPA base is at or above the port
                                size (``MEDIA_EXTENTS`` << ``EXTENT_SHIFT``), or the
                                range [DPA base, DPA base + size / ways) runs past
                                the end of the port
``DEC_ST_TARGET``          5    a used target is at or above ``NUM_MEDIA``
``DEC_ST_REPEAT``          6    a port is repeated among the used targets
``DEC_ST_OVERLAP_HPA``     7    the HPA window overlaps that of another committed
                                decoder of the host
``DEC_ST_OVERLAP_DPA``     8    the DPA range on a target port overlaps that of
                                another committed decoder of the host on the same
                                port
========================== ==== ===================================================

A window that ends exactly at 2^52 and a DPA range that ends exactly at the end
of the port are legal. A commit that passes every check returns ``DEC_ST_OK``
(0). The time a command takes is given under Decoders.

A committed decoder's fields cannot be written. A locked decoder cannot be
uncommitted until reset (``DEC_ST_LOCKED``). An uncommit is also refused with
``DEC_ST_SHARED_BUSY`` while the decoder's DPA range on any of its target ports
contains a shared extent that is not FREE, because the host may still hold
lines of it that a back-invalidate must reach at the same HPA.

An HPA that no committed decoder of the host contains is a decode miss. The
host side answers it at once (see Requests and responses, and Performance for
its latency). A request is decoded once,
at the host side, so a request that has been decoded completes normally when
its decoder is uncommitted afterwards.

For a back-invalidate the device maps the DPA back to the host's HPA through
the committed decoder whose target list holds the port and whose DPA range
holds the address. The rules above make that decoder unique. If none exists,
the device does not send the BIREQ, completes the back-invalidate as a clean
response and logs an ``ERR_DECODE_MISS`` record for the host that the BIREQ
was for (see Error records). The uncommit rule makes this case unreachable for
a shared extent that is not FREE. A host becomes a holder only through its own committed decoder, and
reset clears the snoop filter with the decoders, so no sequence at the ports
reaches this case.

The BI id carries the home in bits 7 to 4 and the BI slot of that home in bits
3 to 0. Every home has 12 BI slots in every build. Slots 0 to 7 serve requests
and sanitize zero writes, and slots 8 to 11 serve evictions (see
Back-invalidate). Slot numbers 12 to 15 are never used. A BIRSP whose id names
a home at or above ``NUM_MEDIA`` is dropped at the host port and its credit
returned, and no record is logged for it.

Extents, firewall and sanitize
------------------------------

Media is divided into extents of 2^EXTENT_SHIFT bytes. The extent index is
{port, local address bits above EXTENT_SHIFT}, port-major, so there are
``NUM_MEDIA x MEDIA_EXTENTS`` extents. Each extent has a state, a host mask
and a shared bit.

=============== ==== ============================================ =================
State           Code Meaning                                      Mask and shared
=============== ==== ============================================ =================
FREE            0    zeroed and unowned, ADD_EXTENT may give it   both 0
                     to hosts
ALLOCATED       1    the hosts in its mask may access it          as added
RELEASING       2    the mask is cleared, requests accepted       mask 0, shared
                     earlier are draining                         kept
SANITIZING      3    every line is being zeroed, or is queued to  mask 0, shared
                     be                                           kept, both 0
                                                                  after reset
=============== ==== ============================================ =================

The code is ``extent_state_e``, and GET_EXTENT returns the state, mask and
shared bit of the table.

Every request to an extent is checked by its home. A request is allowed when
the extent is ALLOCATED and the requesting host is in the mask. Anything else
is denied with a poisoned response and an ``ERR_DENIED`` record, and no media
access happens. With ``FEATURE_DC`` = 0 there is no extent table, and every
request that hits a decoder is allowed.

You manage the table with three mailbox commands (see Mailbox for the
registers and return codes):

* ADD_EXTENT (first, count, host mask, shared) needs every extent in
  [first, first + count) to be FREE. The mask must be nonzero and name only
  hosts below ``NUM_HOSTS``, and shared must be 1 when the mask names more than
  one host. The extents become ALLOCATED. The command completes after every
  home has applied the new mask, so a request sent after software has seen the
  completion is checked against it.
* RELEASE_EXTENT (first, count) needs every extent in the range to be
  ALLOCATED. The extents become RELEASING, and the command completes after
  every home has cleared the mask, so every later request is denied. Requests
  that passed the check earlier complete normally, including reads still in
  flight at media. When they have drained, the extent becomes SANITIZING, every
  line is written with zeros, and after the last write response it becomes FREE
  and sets ``IRQ_STATUS.SANITIZE_DONE``. The shared bit is kept until FREE.
* GET_EXTENT (index) returns the state, mask and shared bit.

The drain of a release waits for the requests to the released extent that held
a tracker entry of its home when the home cleared the mask, until each of those
entries is freed (see Tracker and read-buffer shares). A home reports its
releases drained in the order it took them, and only in a cycle in which no
such entry of any of its undrained releases is still busy. The drain of an
extent therefore also waits for the requests to every other extent of the same
home that is released before the first extent has drained. Requests to extents
that are not being released never delay it. A host that holds back its NDR or
DRS credits can delay the zeroing only through its own requests to extents of
that home that are being released, taken before their release. The home then
queues the extent for zeroing. Each home zeroes one
extent at a time, in the order the extents were queued, and starts the next
extent once the one before is FREE. The homes work in parallel. A released
extent is queued behind every extent that the reset walk queued (see Reset).

A range may span several media ports. A command that fails changes no extent
(see Mailbox for the return codes). A command checks and changes its whole
range as one step against the end of zeroing, so an ADD that races the end of
zeroing of an extent in its range either finds it FREE and returns OK or
returns BAD_STATE, and which one is free.

Zero writes run at background priority under the rule of section Weighted
arbitration, and each home keeps one tracker entry for background ops (see
Quality of service), so zeroing progresses whatever the hosts do with their NDR
and DRS credits. Every line of the extent is written exactly once, with all
64 strobes set and ``wuser`` 0, and the order of the lines is free. A zero
write whose B response is SLVERR or DECERR still counts toward the extent, and
the home logs an ``ERR_MEDIA_WRITE`` record for it, so software that sees such
a record for a sanitized extent should keep the extent out of use.

A home takes at most one zero write per cycle, so zeroing an extent takes at
least 2^(EXTENT_SHIFT - 6) cycles. How many zero writes a home keeps in flight
depends on the tracker entries that the background rule leaves it, so the rate
of zeroing follows the media write latency and the host load, and the
specification gives no upper figure for it. Only the background entry is
certain, so a timeout that must hold under any host load allows one zero write
in flight per home at a time. An extent becomes FREE in the table, and
``IRQ_STATUS.SANITIZE_DONE`` reads 1, from cycle b + 10, where b is the cycle
of the B handshake of its last zero write, when no other zeroing step, mailbox
command or decoder check holds the master table and the home pipeline is empty
then. Otherwise it waits for them, as a hand-over does.

Media ports
-----------

Each media port is an AXI4 manager with 512-bit data. Every transfer is one
beat (``AxLEN`` 0, ``AxSIZE`` 6, ``AxBURST`` INCR, ``WLAST`` 1). The address is
the port-local byte address of the line, so bits 5 to 0 of ``araddr`` and
``awaddr`` are always 0. ``WSTRB`` is the byte mask of the write. It is all
ones for a full write, a zero write and every write of dirty BIRSP data.
``wdata`` carries the host's data on every byte lane of a WRP, also where the
strobe is low. A WRP whose holder answers dirty gives two writes, the dirty
line with all strobes set and then the WRP with its own mask. The device
follows the AXI4 handshake rules on all five channels and accepts any amount of
backpressure. It uses IDs 0 to 2^MEDIA_ID_WIDTH - 1 and relies only on the
AXI4 ordering of responses with the same ID. ``bready`` is high in every cycle
from cycle 3 after reset (see Reset). ``rready`` is high too, except for one
cycle per forwarded read, in which the copy of the forwarded line takes the
write port of the read buffer. That cycle lies between the read's REQ and its
DRS, and its place is free, so your monitor checks that the cycles from cycle 3
on with ``rready`` low are no more than the forwarded reads. Both are low in
cycles 1 and 2.

At most one transfer per line is outstanding at a port, counting host requests,
scrub reads, zero writes, eviction writes and the writes of dirty BIRSP data. A
read is outstanding from its AR handshake to its R handshake and a write from
its AW handshake to its B handshake, and the next op of the line is not issued
before that. Issued means that its valid is raised, so no ``arvalid``,
``awvalid`` or ``wvalid`` of a later op of the line is high before the cycle
after the R or B handshake of the op before it. The ID of every op is the low
``MEDIA_ID_WIDTH`` bits of its port-local line number (``awaddr`` or
``araddr`` bits 6 and up). The number of writes outstanding at a port is
bounded only by the tracker entries of its home. It is at most E + 1 with the
background entry, and E + 5 with ``FEATURE_SF``, which adds 4 eviction
entries. The write of dirty BIRSP data for a read or a WRP is an op of that
request's line, so it is outstanding instead of, never beside, the request's
own media op, and the 8 dirty-data slots of a home add no write. A W beat may
be sent before its AW, as AXI4 allows.

The device expects only the responses that AXI4 allows for its own
transfers. An R or B with an ID that has nothing outstanding has an undefined
outcome, so your testbench must treat it as an error of the media model.
``rlast`` is not checked, so every R beat is taken as the whole line.

A host read holds a tracker entry of its home until its data is in the read
buffer, and a physical read-buffer slot from its AR. A scrub read holds a
tracker entry until its R beat and never takes a read-buffer slot (see Tracker
and read-buffer shares). A port therefore has at most min(E, ``READ_BUF_SLOTS``) host
reads outstanding, and it reaches that number when the quotas let its home fill
that many entries with reads of distinct lines. With scrub reads counted, a
port has at most E + 1 reads outstanding, because the home has E + 1 entries
for requests and background ops. A read that waits behind an earlier request to
its line (see Ordering and races) holds its entry without an AR, so while the
entries are full each such read leaves the port one read short. In the default
build E and ``READ_BUF_SLOTS`` are both 64.

The device does not define what media holds for a line after a write that media
refuses (see Requests and responses). The media model of the tests keeps
poison per line as section Poison describes. A test can also set a read error
on a line (``ruser[0]``, SLVERR or DECERR on every read of it), which the model
keeps and clears like the line's poison, so a partial write leaves it and a
write with all 64 strobes set clears it. The model refuses a write only with
SLVERR, never with DECERR, and it then leaves both the data and the read error
of the line unchanged.

Reset
-----

``rst_n`` takes effect at once when it falls. Internally it is released two
clock edges after it rises. Reset discards every transaction in the device
without a response, clears every credit count, uncommits and unlocks every
decoder, clears the error FIFO, the interrupt status, the corrected-error
counts and thresholds, stops the patrol scrub and returns its progress to line
0. Every register returns to the reset value that its table gives, including
the decoder fields, the QoS registers, ``SCRATCH``, the mailbox command,
arguments and return code, ``IRQ_ENABLE``, ``SCRUB_INTERVAL``, ``ERR_DROPS``
and ``SCRUB_PASSES``. The host must treat a reset as the loss of every
outstanding request and reset its own credit counts. The media ports must be
reset with the device, because the device forgets every outstanding AXI
transfer.

Cycles after a reset are numbered from cycle 1, the clock cycle that starts
with the first rising edge at which ``rst_n`` is sampled high. The internal
reset is released at the edge that starts cycle 2, so the internal logic
first samples its inputs at the end of cycle 2. ``rst_n`` may fall at any
time and has no minimum low time beyond the cell library's pulse width,
because every flop is reset asynchronously. Its rise passes a two-flop reset
synchronizer, so you should let it rise away from a rising edge of ``clk``.
When it rises at an edge, whether that edge or the next one starts cycle 1 is
free.

The control outputs fall asynchronously with ``rst_n``. From the fall of
``rst_n`` until the internal release, every valid, credit and ready output,
``apb_pready``, ``apb_pslverr``, ``apb_prdata`` and ``irq`` is 0. The payload
outputs (host payloads, ``media_awaddr``, ``media_wdata`` and the like) are not
reset and stay undefined while their valid is low. A transfer counts only at a
rising edge at which ``rst_n`` is high, so a transfer, credit or handshake at
an edge that finds ``rst_n`` low is lost.

Initialization
~~~~~~~~~~~~~~

After the internal release the device initializes its tables before it takes
host traffic. With ``FEATURE_DC`` = 1 the extent table walk visits one extent
per cycle, in index order, and marks every extent SANITIZING. The DRAM keeps
its contents through a reset, so every extent is zeroed before it can become
FREE again, and no host can read the data of an earlier owner after a reset.
The host credit outputs stay 0 until the walk has finished. The media ports do
not wait for the walk. Each home starts the zero writes of its first extent as
soon as the walk has queued it, so the first AXI transfers of a port come
during the walk, long before the first REQ credit.

Each home zeroes the extents of its port one at a time, in index order.
Extent ``m x MEDIA_EXTENTS`` is therefore the first of port m to become FREE,
after its 2^(EXTENT_SHIFT - 6) zero writes. In the default build that takes at least
4M cycles (see Extents, firewall and sanitize for the rate), and the whole
zeroing after reset takes at least ``MEDIA_EXTENTS << (EXTENT_SHIFT - 6)``
cycles, about three seconds at 360 MHz. The actual time is longer and follows
the media write latency (see Extents, firewall and sanitize). There is no test mode that skips zeroing, so a testbench that needs host
traffic soon after reset uses a build with 16 KB extents (``EXTENT_SHIFT`` =
14, 256 lines per extent). Extents stay SANITIZING until their zeroing is
done, so requests to them are denied until software has added them again.

With ``FEATURE_DC`` = 0 there is no walk and nothing is zeroed.
``STATUS.SANITIZE_BUSY`` stays 0, ``SANITIZE_DONE`` is never set and media
keeps its contents. A line whose write was in flight at media when the reset
came holds whatever the media controller made of it.

With ``FEATURE_SF`` each home also clears its snoop filter after a reset, one
set per cycle from cycle 2, which takes ``SF_SETS`` cycles (see
Back-invalidate). A request to a shared extent that reaches the home earlier
waits in the home until the walk has finished, and every later op of that
home, of any host or background, waits behind it. This can happen only in a
build whose zeroing of an extent is shorter than the walk. No BIREQ is sent
for a line that a host cached before the reset, because the host holds no
line of the device after a reset.

+--------------+---------------------------------------------------------------------------+
| Port         | First transfer after reset                                                |
+==============+===========================================================================+
| APB          | ``apb_pready`` stays low until the internal reset is released. The        |
|              | setup cycle of the first transfer can be cycle 2, and ``apb_pready``      |
|              | is then high in cycle 4.                                                  |
+--------------+---------------------------------------------------------------------------+
| REQ, BIRSP   | The device returns the first credit in cycle                              |
|              | ``NUM_MEDIA x MEDIA_EXTENTS`` + 2, when the extent table walk has         |
|              | finished, or in cycle 3 with ``FEATURE_DC`` = 0. ``STATUS.READY``         |
|              | is set in the same cycle.                                                 |
+--------------+---------------------------------------------------------------------------+
| NDR, DRS,    | The device sends nothing until the host returns credits, which it may     |
| BIREQ        | do from cycle 2 on (see Credits).                                         |
+--------------+---------------------------------------------------------------------------+
| AXI          | No valid is high before cycle 3. With ``FEATURE_DC`` = 1 the zero         |
|              | writes of the walk make the first transfers, before any host can          |
|              | send a request. ``awvalid`` of port m is first high in cycle              |
|              | m x ``MEDIA_EXTENTS`` + 10 and ``wvalid`` in the next cycle. With         |
|              | ``FEATURE_DC`` = 0 the first valid follows the first request.             |
|              | ``bready`` and ``rready`` are high from cycle 3 (see Media ports).        |
+--------------+---------------------------------------------------------------------------+

Ordering and races
------------------

The home of a DPA is the single point that orders all requests to it. It
serves the requests to one line one at a time in the order they reach it. A
request waits for the one before it on its line only until that request's
release point, and never for its response credits:

============================== ==========================================================
Request before it              Release point
============================== ==========================================================
read served from media         its data is in the read buffer
read with dirty BIRSP data     the data of its read again is in the read buffer, or the
                               B response of its dirty-data write when media refuses it
scrub read                     its R beat
read served by forwarding      the release point of the write it was forwarded from
write (WR or WRP, meta NC)     its media write response, after every BIREQ it needed
writeback (meta WB)            its media write response, or at once when it is stale
eviction of a snoop-filter way the media write response (OKAY or an error) of its dirty
                               data, or its last BIRSP when no data came back dirty
denied request                 none, it joins no line's order
============================== ==========================================================

Scrub reads, zero writes and evictions take their place in the order of their
line like host requests. A scrub read is ordered as a read that is never
forwarded, a zero write as a write that is never a forwarding source, and an
eviction as the table shows. A writeback is never a forwarding source either.

The order respects real time across hosts. A request whose REQ transfer is in
or after the cycle in which another host's response valid is high, for a
request to the same line, comes after that request in the line's order. The
credit that the other host returns for the response plays no part. The port
that shows the order is the media port. The ops of one line that reach media
are issued on AR and AW in the line's order, one at a time (see Media ports). A
read forwarded from a write comes right after that write, and a stale writeback
or a denied request appears nowhere in the order. Requests to different lines
have no order, even from one host to one home. A host that needs an order
there must wait for the response of the first request before it sends the
second.

==================================== ================================================================
Case                                 Outcome
==================================== ================================================================
one host, one line                   Requests are served in the order the host sent them. A read
                                     returns the latest write before it in the line's serial order,
                                     as in the next row, merged byte by byte for partial writes. When
                                     no other host writes the line, that is the host's own latest
                                     earlier write.
two hosts, one line                  The home picks a serial order, and which host's request comes
                                     first is free. Every read returns the latest write before it in
                                     that order.
read after a full write              The read returns the written data when media accepts the write.
                                     It may be forwarded from the write buffer before media
                                     acknowledges the write (see Forwarding below).
read after a partial write           The read returns the merged line, read from media after the write
                                     is acknowledged.
responses                            Their order is free, even on one line. A read's DRS may leave
                                     before the NDR of an earlier write it was forwarded from.
access racing ADD_EXTENT             Requests checked before the home applied the mask are denied, later
                                     ones allowed. Which side a request in flight during the command
                                     falls on is free. A request whose response valid is high in or
                                     before the first access cycle of the doorbell write is before.
                                     A request whose REQ is in or after the last access cycle of an
                                     ``MB_STATUS`` read that returns ``BUSY`` 0 after the doorbell is
                                     after, and so is one whose REQ is in or after the first cycle
                                     in which ``irq`` is high for the ``MB_DONE`` of the command.
                                     Every other request is in flight, including one sent before
                                     the doorbell that still waits in a FIFO.
access racing RELEASE_EXTENT         Requests checked before the home cleared the mask complete
                                     normally, later ones are denied. Which side a request in flight
                                     falls on is free, with in flight as for ADD_EXTENT.
access racing a decoder command      The request is decoded with the decoder before or after a
                                     commit or uncommit, and which one is free. Decoders gives
                                     which requests are in this case. A lock opens no such race.
BI racing the host's own read        The host answers the BI at once (see Back-invalidate). The data of
                                     the fill is used once and not cached.
BI racing the host's own writeback   The host answers dirty with the writeback's data. A writeback
                                     is outstanding from the cycle of its REQ transfer, so this also
                                     holds when the REQ and the BIRSP are in one cycle. The request or
                                     eviction that sent the BIREQ comes before the writeback in the
                                     line's order, whichever of the writeback and the BIRSP reaches
                                     the home first, so the writeback is always stale and completes
                                     with an NDR and no media write.
zero write racing a former owner     Requests accepted before the release drain before zeroing starts.
                                     A writeback from a former owner after the release is denied.
duplicate tag                        The second request is dropped and the first is unaffected.
==================================== ================================================================

Forwarding
~~~~~~~~~~

A host read can be served from the write buffer, without a media read, when it
is the next request in its line's order after a WR whose meta is not
``META_WB``. The home forwards it when the read buffer has two free slots
(room for the copy), and otherwise the read waits for the write's release point
and is served from media. Which of the two serves a given read is free. A WRP
(whatever its mask), a writeback, a zero write and an eviction write are never
forwarding sources, in every build and on every extent, and with
``FEATURE_SF`` = 1 no read of a line of a shared extent is forwarded.

At most one read is forwarded from each write, because only the request right
after the write in the line's order can be. A later read of the line waits for
the release point of the forwarded read, which is that of the write, and is
then served from media. A read that the home takes after the write's release
point is served from media as well, so a read whose REQ transfer is in or after
the cycle of the write's NDR valid is never forwarded from it. A forwarded read
has no AR and takes the one ``rready``-low cycle of Media ports.

Every read served from media has its own AR, issued after the B handshake of
the write. Your testbench can therefore tell how many reads after a write were
forwarded by counting the ARs of the line. When reads of several hosts race
for the place right after the write, which host's read comes first, and so
which one is forwarded, is free, and your scoreboard must accept either
assignment. This matters when media refuses the write. A forwarded read has
then already returned the written data, and a read served from media returns
what media holds after the refused write (see Requests and responses).

Back-invalidate
---------------

Lines of shared extents are tracked by a snoop filter at their home, and with
``FEATURE_SF`` = 1 that holds for every extent added with shared 1, even when
its mask names one host. Before a host gets exclusive ownership or a write
completes, every other holder of the line is invalidated with a BIREQ, and the
BI completes when its BIRSP arrives. A host that follows the rules below can
never deadlock the device, because the BI completion never waits on the REQ
channel.

* A host answers every BIREQ without waiting on any of its own requests.
* A line held modified answers dirty with its data. A line held shared,
  exclusive clean or not at all answers clean. A line with a writeback sent
  but not yet completed answers dirty with that writeback's data.
* After answering, the host holds the line invalid.
* A host that sends a writeback holds the line invalid once its NDR arrives,
  whatever the NDR carries (written, stale, denied or poisoned), and answers a
  later BIREQ for the line clean. Such a BIREQ can come after a stale or a
  denied writeback, because the device may still count the host as a holder.
  The host has nothing to send again after a poisoned NDR. The data of a
  denied writeback is lost, and after a refused one the line holds what media
  made of the write.
* A host sends no new request to a line while its writeback to that line is
  outstanding.
* A host that holds a line modified sends no request to that line other than
  its writeback. To read or write the line through the device it writes the
  line back first.
* A fill whose line got a BIREQ while the read was outstanding is used once
  and not cached. The host may treat a BIREQ in the same cycle as the DRS of
  the fill either way. It uses the fill once, or it caches the fill and
  answers the BIREQ from the cached line, which drops it. Such a BIREQ always belongs to a
  request that comes after the read in the line's order, because a BIREQ of
  an earlier request must be answered before the read is served, so both
  outcomes are correct.
* Only the fill of a RD S or RD E of a line of a shared extent, in a build
  with ``FEATURE_SF`` = 1, may be kept as a cached copy, because only such a
  read makes the host a holder. The data of a RD NC is used once. Lines of
  private extents, and every line in a build without the snoop filter, are
  not tracked and get no BIREQ, so a host may cache them only where no other
  host writes them, for example in its own private extents, and drops those
  copies when software releases the extent.
* A host that sends a WR or WRP with meta NC to a line that it holds drops its
  copy when it sends the write. It may still be a holder for the device (see
  the table below), so a later BIREQ for the line can reach it, and it
  answers that BIREQ clean.
* A host may drop a clean line silently.
* A host always returns NDR, DRS and BIREQ credits, whatever it is waiting
  for.
* After a reset of the device, a host holds no line of the device.

The device always accepts a BIRSP, because every outstanding BI has a slot.
A BIRSP that no BIREQ asked for is dropped (see below).

Each home tracks the lines of its shared extents in a 16-way snoop filter of
``SF_SETS`` sets, where ``SF_SETS`` is ``SF_ENTRIES / (16 x NUM_MEDIA)``
rounded down to a power of two (1,024 sets of 16 ways for 65,536 entries on 3
media ports). The set of a line is the low log2(``SF_SETS``) bits of its
port-local line number (byte address bits 6 and up).

A host is a holder of a line from the turn of its RD S or RD E at the home,
which lies between its REQ and its DRS, so a write served in between sends it a
BIREQ. The host stays a holder, and exclusive after RD E, also when its DRS
carries poison, whether media returned poison or an error or refused the write
of dirty data, so later BIREQs for the line still reach it. It stays a holder
until the home takes its BIRSP for the line or its writeback as the exclusive
holder. A denied request has no turn and changes no holder state, so a denied
RD S or RD E makes no host a holder, and a denied writeback leaves its host a
holder as before. The home serves the requests to one line in the order they reach it,
and at its turn each request sees the holders below. The exclusive holder is a
host that is the only holder after a RD E.

========================= ======================================= ==========================
Request by h, at its turn What the home does                      h afterwards
========================= ======================================= ==========================
RD NC                     the read, after a BIREQ to the          unchanged
                          exclusive holder when another host
                          holds the line exclusive
RD S                      the same as for RD NC                   a holder, not exclusive
RD E                      the read, after a BIREQ to every other  the only holder, exclusive
                          holder
WR or WRP with meta NC    the write, after a BIREQ to every other a holder, not exclusive,
                          holder, and the NDR after its media     if it was one, otherwise
                          write response                          not a holder
WR or WRP with meta WB    the write (WRP with its byte mask) when not a holder when written,
                          h is the exclusive holder. Otherwise    unchanged when stale
                          the writeback is stale and gets an NDR
                          with no media write, because its data
                          came back earlier in a dirty BIRSP.
zero write of sanitize    zeros, after a BIREQ to every holder,   (no host holds the line)
                          and dirty data is dropped
========================= ======================================= ==========================

A host that held a line exclusive and clean and then sent RD S or a write with
meta NC to it is therefore no longer the exclusive holder, and a later
writeback of it is stale. A host that breaks the rule on modified lines is
served as this table shows, so its modified data is lost with a RD S or a
write, and a RD NC returns the copy in media, which is older than the host's
own. The NDR of a stale writeback has no poison, carries the load level of any
NDR from a home (see Requests and responses) and logs no record.

A way stops tracking its line when no holder is left after the exclusive
holder's writeback, after a write by a host that held no copy, or after a zero
write. A way whose holders left through BIRSPs to a RD NC keeps its line with
no holder. Such a way is not free. A new line of its set evicts it like any
other way, with an eviction entry and no BIREQ. A host that drops a clean line
silently stays a holder for the device.

A read that gets a dirty BIRSP writes that data to media (with ``wuser`` set if
the BIRSP carried poison) and, after the write response, reads the line again.
Its DRS therefore carries what media then returns, which is the BIRSP's data
and poison. As on any read, poison and a record are added if media reports
poison or an error on that read. If media refuses the write, the line is not read again and the
read gets a DRS with zero data and poison. Its successor on the line is served
after both. A full write to a line whose holder answers dirty overwrites the
dirty data. A WRP whose holder answers dirty first writes the dirty line and
then its own bytes over it, so the line ends as the dirty data with the WRP's
bytes merged in. The WRP's NDR is poisoned only when the B of its own write is
an error, also when the dirty data carried poison. When media refuses the write
of the dirty line, the home logs an ``ERR_MEDIA_WRITE`` record with the WRP's
host and tag and still issues the WRP's own write after that B, and the WRP's
NDR again depends only on the B of its own write. The line then holds the WRP's
bytes merged over what media made of the refused write.

The home treats every dirty BIRSP that it takes as an answer alike, whether the
answering host was the exclusive holder or one of several holders. When several
holders answer one BI dirty, which breaks the host rules, each answer is taken.
Under a full write or a zero write their data is dropped. For a read, a WRP or
an eviction their data goes to the same place, and one media write carries the
data of the answer that the home took last, with ``wuser`` set when any of the
answers carried poison. Which answer's data is written is free. If your host
BFM breaks the rules this way, your testbench must accept the data of any of
the dirty answers.

RD S and RD E on a line that the filter does not track need a way of its set.
They take a way that no line uses, or else evict another line of the set.
Every holder of the evicted line gets a BIREQ, and any dirty data is written to
media. The
host may therefore get a BIREQ for a line that it has not touched for a long
time. A way is chosen as the victim even when every way of the set is waiting
on a BI. The victim is the lowest-numbered way that is neither promised to
another eviction nor in a BI phase, or else the lowest-numbered way not
promised to another eviction. A new line takes the lowest-numbered free way.

A way is in a BI phase from the turn of the request, eviction or zero write
that launches BIREQs for its line until the home takes the last BIRSP that
those BIREQs ask for, and every op that the home takes later sees the phase
ended. At the ports the phase starts after the REQ transfer of the request that
needs the BIs and no later than the first BIREQ transfer that it causes, and it
ends at the take of the last BIRSP, which comes at most 9 cycles after that
BIRSP's transfer under the conditions given with the BIRSP buffer below.
Whether a way is in a BI phase is not visible at the ports, so which line an
eviction picks, and with it which BIREQs it sends, can be predicted exactly
only while no way of the set is in a BI phase. Your testbench can therefore
demand the exact victim of a RD S or RD E whose REQ transfer comes at least 9
cycles after the last BIRSP transfer of every BI of the set, when those BIRSPs
met the conditions of that bound and no other request or zero write to a line
of the set is in flight. Otherwise the choice is free, and your testbench
checks that every BIREQ names a line of which the host may still be a
holder.

A free choice can evict a way that has no holder, which sends no BIREQ, so
your model may then no longer know which line each way of the set holds. The
exact victim can be demanded only while the model knows the whole set, that is
while every earlier eviction in the set since reset was exact or showed its
line through its BIREQs. Once the model has lost track, treat every later
victim choice of that set as free until the set is empty again, for example
after the extents of all its lines have been sanitized.

Each home has 4 eviction entries, and a read that finds all of them busy waits
for one, in arrival order with the other reads that wait. The eviction runs
after every request that reached the home before it on the evicted line, and
the waiting read is served as soon as the eviction's BIRSPs have arrived and
any dirty data is on media. No request that reaches the home after the read can
delay it. If media refuses the dirty data of an eviction, the home logs an
``ERR_MEDIA_WRITE`` record with host 0 and tag 0, and the line then holds what
media made of the write. The eviction still ends at that B response, so the
waiting read and the next op of the evicted line go on as after an OKAY.

The wait of a RD S or RD E for a way has no fixed bound in cycles, because it
grows with the answer delay of the hosts, the media latency, the requests
already queued on the victim line and the evictions ahead of it. It is
bounded in those terms while no host holds back its NDR, DRS or BIREQ
credits, the media port of the home keeps ``media_arready``,
``media_awready`` and ``media_wready`` high, and no configuration op, zero
write or scrub read reaches the home. The terms are counted at the ports:

============ ==================================================================
Term         Meaning
============ ==================================================================
W            cycles from the REQ transfer of the read to its DRS transfer
D            the longest time that any host takes during the wait from a BIREQ
             transfer to the BIRSP transfer that answers it
L            the longest time at the media port of the home during the wait
             from an AR handshake to its R handshake, or from the later of the
             AW and W handshakes of a write to its B handshake
p            the requests of the home, the read excluded, whose REQ transfer
             came before the read's and whose BIREQs have not all been
             answered, counting those that have sent no BIREQ yet because the
             home runs at most 8 BI phases of requests at a time
q            the requests to the victim line whose REQ transfer came before
             the read's and whose response has not been sent. While a way of
             the set is in a BI phase the victim cannot be predicted, so take
             the largest q of any line of the set, and with e above 3 of the
             sets of the evictions ahead as well
a            the media accesses in sequence: 1 for the read, and for each of
             the q requests 1, or 2 for a read or WRP whose BIREQ is answered
             dirty, so a is at most 2q + 1
e            the evictions ahead, that is the earlier RD S and RD E of the home
             to untracked lines of full sets that have no DRS yet
============ ==================================================================

Each of the q requests may wait one BI round for a slot per 8 earlier BI
phases of the home and then takes its own round, and the eviction takes one
more, so b = q (floor((p - 1) / 8) + 1) + 1 rounds of BIREQ and BIRSP lie
in sequence (b = 1 when p is 0). A home has 4 eviction entries, so every 4
evictions ahead add the whole wait of one eviction once more:

::

   W <= 32 + 2 p + (floor(e / 4) + 1) x (b x (D + 32) + a x (L + 12))

For example, take an ``h8m3`` home whose set is full with 16 lines that host
0 holds, every second one modified, and 16 RD E of host 1 to those lines
waiting on BIREQs to host 0, each of which host 0 answers after D cycles.
Then p = 16, q = 1, a = 3, e = 0 and b = 3, and one RD S of another host to a
new line of that set has W <= 3 D + 3 L + 196.

A request, eviction or zero write that needs BIs takes one BI slot, and every
BIREQ it sends carries the id of that slot, whatever the number of target
hosts. The home sends at most one BIREQ per cycle over all its slots, and the
order and the cycles in which the BIREQs of one slot reach their hosts are
free. The BI phase ends when the home has taken the answer of every target.

A host has at most one BIREQ outstanding for a line. A second BIREQ for the
line comes only after the home has taken the answer to the first. A host can
have up to 12 BIREQs outstanding at each home, one per BI slot.

Each host port first checks every BIRSP against the BIREQs it has sent to its
host. The port keeps one outstanding bit per BI id of the build, that is for
all 16 slot numbers of every home below ``NUM_MEDIA``. The bits of slots 12 to
15 are never set, so a BIRSP with such an id is dropped with a record like any
other whose bit is clear. The bit of an id is set in the cycle a BIREQ with
that id is sent to the host (``host_bireq_valid`` high) and cleared when a
BIRSP with that id leaves the port for its home. The check is made when the
BIRSP reaches the head of the port's four-entry BIRSP buffer:

* A BIRSP whose id names a home at or above ``NUM_MEDIA`` is dropped without
  a record (see Address decode).
* A BIRSP whose id has its bit clear is dropped at the port. It reaches no
  home, so no home spends an op on it, and the port logs exactly one
  ``ERR_BI_UNEXPECTED`` record for it (see Error records).
* Any other BIRSP clears the bit and goes on to the home that the id names.

A reset clears every bit. A home therefore receives at most one BIRSP from
host h for each BIREQ that it has sent to h, whatever h sends. Every BIRSP
takes its buffer entry and returns its credit in the usual way, also when it
is dropped.

A BIRSP sent in cycle t reaches the head of the buffer in cycle t + 1 when the
buffer is empty, and otherwise in the cycle after the BIRSP ahead of it leaves.
A BIRSP that is dropped at the port leaves in the cycle in which it reaches the
head, unless the port's record output is busy. The port sends its
duplicate-tag and stray-BIRSP records to its producer register one per cycle,
with the duplicate-tag record first, so a stray BIRSP may wait at the head for
up to one cycle per duplicate-tag record of the same port that is logged
meanwhile. The port itself drops neither record, but the producer register may
drop the second of two records that reach it in consecutive cycles (see
Error-record registers). The port holds one stray-BIRSP record while a
duplicate-tag record goes first, so a second stray BIRSP waits at the head for
as long as the host causes a duplicate-tag record in every cycle, and the
BIRSPs behind it and their credits wait with it. Only a host that breaks two
rules at once meets this, and a test that sends both must allow for it in its
watchdog.

A BIRSP that goes on leaves the buffer once the BIRSP of the same host that
went on before it has been taken by its home, at the earliest in the cycle
after that take. The device owes one BIRSP credit for every BIRSP that leaves
the buffer, dropped or not, and returns owed credits one per cycle. The credit
of a BIRSP therefore comes back in the cycle after it leaves, unless earlier
credits are still owed, such as the initial credits after a reset, and then in
the cycle after the last of those.

A BIRSP that goes on is offered to its home in the cycle after it leaves the
buffer, so one sent in cycle t into an empty buffer is offered in cycle t + 2.
The home takes it, and the BIRSP enters the home, in the first cycle in which
it is offered and none of the following holds:

* An extent hand-over waits for the home (see Tracker and read-buffer
  shares). It holds every source until the home pipeline is empty and then
  for one cycle per extent that the command hands to that home.
* A request ahead of it in the home waits for a snoop-filter set that an older
  op is still writing, which lasts at most 3 cycles at a time.
* A background op takes the cycle under the rule of 32 picks (see Weighted
  arbitration).
* A BIRSP of a lower-numbered host is offered to the same home, because the
  home takes BIRSPs lowest host first.

In an otherwise idle device, a BIRSP sent in cycle t is taken by its home in
cycle t + 2. While no mailbox command hands an extent to the home and no BIRSP
of a lower-numbered host is offered to it, a BIRSP offered in cycle o is taken
by cycle o + 7, so by cycle t + 9 when it was sent into an empty buffer and no
earlier BIRSP of its host was still waiting for a home. Beyond that, each
BIRSP of a lower-numbered host that the home takes first, and each cycle in
which a hand-over holds the home, delays it by one cycle. The take is not
visible at the ports, but when the host's next BIRSP waits at the head of the
buffer, its credit comes back 2 cycles after the take.

The home takes a BIRSP as an answer only while the BI slot named by its id
waits on that host, and only if the slot still serves the line it served when
the BIRSP entered the home. A late or second answer that reaches the home
while its slot waits on the same host for a new BI of the same line may be
taken as the answer to that BI, and whether it is taken or dropped is free.
Every other BIRSP that reaches a home is dropped there, for example a late
answer whose slot was launched again for another line. A dropped BIRSP changes
no snoop-filter state, no BI and no request, and its data is not used. Each
dropped BIRSP whose id names a home of the build, at the host port or at the
home, logs exactly one ``ERR_BI_UNEXPECTED`` record (see Error records). A
BIRSP whose id names a home outside the
build reaches no home and logs no record (see Address decode). A host that
answers a BIREQ before it has received it breaks the rules above, and whether
that answer is taken or dropped is free. Either way it can act only on the
line of that BI.

A conflict-free shared read takes at most 10 cycles from ``host_req_valid``
to ``media_arvalid``, 2 more than the bound of a private read. At the ports it
is a read of a line of a shared extent that no other host holds exclusive,
whose set tracks the line or has a free way, sent while no other request or
BIRSP of the same home is in flight.

The snoop filter and BI engine are optional (``FEATURE_SF``). Without them the
device sends no BIREQ, so every BIRSP is dropped at its host port and its
credit returned, with its ``ERR_BI_UNEXPECTED`` record when its id names a home
below ``NUM_MEDIA`` and without one otherwise, as in every build, and
ADD_EXTENT of a shared extent whose mask names more than one host returns
``MB_RC_UNSUPPORTED``. An extent with shared 1 and one host is served like a
private one.

Quality of service
------------------

Four mechanisms share the device among the hosts. A token-bucket regulator per
host limits the rate at which the host may send requests. In every home a quota
and a reserve per host of the tracker entries and of the read-buffer slots keep
one host from taking all of a home's entries or slots, whatever it does with
its credits, and a weighted round robin shares each media port's AR and AW
issue slots. The load level in every NDR and DRS tells the host how busy the
serving home and its own regulator are. The regulators can be left out of a
build (``FEATURE_QOS_REG`` = 0). The quotas, reserves, weighted arbitration and
home level are in every build. Their registers are listed under QoS registers.

Regulator
~~~~~~~~~

The regulator of host h sits at its REQ ingress and acts on the REQ credit wire
alone. It never holds or drops a request that the host has sent with a credit,
so the host sees regulation only as credits that come back more slowly.

The bucket holds T tokens, counted in 1/65536 of a line. Its capacity is
C = max(``BURST``, 1) x 65536, and the rate is R = min(``RATE``, 0x10000), so
0x10000 is one line per cycle. While ``ENABLE`` is 1, every cycle does the
following, in this order:

1. A REQ credit is returned in this cycle when the device owes the host at
   least one credit and T >= 65536 at the start of the cycle. A credit that
   is owed from cycle t can be returned in cycle t.
2. If the device owed the host no credit at the start of the cycle, T becomes
   min(T + R, C). Otherwise T becomes T - 65536 x c + R, where c is 1 when a
   credit was returned and 0 otherwise.

The device owes the host a credit for every request that has left the ingress
buffer or been dropped as a duplicate, until the credit is returned, as
described in Credits. An empty bucket therefore withholds REQ credits. The
bucket is only cut to its capacity while nothing is owed, so a host that is
waiting for credits loses no tokens and gets R / 65536 credits per cycle on
average. Over any window of N cycles in which the host always has a request
waiting, the credits returned differ from N x R / 65536 by at most
max(``BURST``, 1) + 1.

The bound assumes that the host's requests leave its ingress buffer as fast
as the regulator allows. A request sent in cycle t into an empty ingress
buffer is owed from cycle t + 2 when decode is not stalled. While a full
request FIFO stalls the host's decode (see Credits), nothing more is owed, and
the host gets fewer credits than its rate.

A regulated host stays within 3% of its programmed rate over every 10,000-cycle
window at every ``RATE`` from 0x00DB up and at every ``BURST``. Once the bucket
it was enabled with has been spent, the device owes the host credits in every
cycle, so the bucket is never cut and a credit is returned in exactly the
cycles in which T reaches one line. The credits of any window of N cycles then
differ from N x R / 65536 by less than one, and one line is at most 3% of the
10,000 x R / 65536 lines of a window when R >= 0x00DB (one line per 300
cycles). Below that rate a single request is more than 3% of a window, and the
count of a window is within one of N x R / 65536.

The 3% is counted on the host's REQ transfers. It applies while the host
always has a request waiting, sends each request in the cycle in which it
receives the credit for it, and keeps its decode free of stalls (for example
with its tracker quota and media fast enough for its rate). The windows start
once the host has sent ``REQ_CREDITS`` + max(``BURST``, 1) requests after the
first access cycle of the write that set ``ENABLE``, because it has then spent
the credits it held and the full bucket. Your testbench must not count windows
in which the host's decode may have stalled.

Before the device has returned its first REQ credit after reset, T is cut to
min(T + R, C) in every cycle. While ``ENABLE`` is 0 the bucket is held full (T
= C) and owed credits are returned one per cycle, as in a build without
regulators. After reset every regulator is disabled, so the initial credits
come back at once. A regulator uses a new ``REG_RATE`` or ``REG_CONTROL`` value
from the second cycle after the first APB access cycle of the write.

================================= ==========================================================
Case                              Behaviour
================================= ==========================================================
``RATE`` 0                        No tokens are added. Once the bucket is empty no REQ credit
                                  is returned, and the host stops when it has spent the
                                  credits it holds. Requests already sent complete normally.
                                  Raising ``RATE`` or clearing ``ENABLE`` lets credits flow
                                  again.
``RATE`` 0x10000 or more          One line of tokens per cycle. One credit can be returned in
                                  every cycle, so the host runs at full rate.
``BURST`` 1 (or 0)                After a time in which nothing was owed, the bucket holds at
                                  most one line, so the host gets one credit at once and then
                                  one credit per 65536 / R cycles on average.
change of ``RATE`` or ``BURST``   The bucket keeps its tokens. A bucket above a lowered
                                  capacity is cut to it in the first cycle that starts with
                                  no credit owed.
``ENABLE`` 0 to 1                 The first cycle that uses the new value starts with a
                                  full bucket, so a credit that is owed is returned in that
                                  cycle.
``ENABLE`` 1 to 0                 Withheld credits are returned one per cycle.
reset                             Regulators disabled, buckets full, owed credits are the
                                  initial ``REQ_CREDITS`` (see Credits).
================================= ==========================================================

Tracker and read-buffer shares
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each home shares two resources among the hosts: its E tracker entries (see
Parameters, at least 8 in every legal build) and its
``READ_BUF_SLOTS`` read-buffer slots. Each host has a quota and a reserve of
each. The reserve is room that no other host can take. The rest of the home,
above the reserves, is a pool that every host can draw on up to its quota. One
set of registers applies at every home, and each home keeps its own counts.
Each home also has one tracker entry more than E, the background entry, which
only zero writes and scrub reads can use (see below).

The use u(h) of host h at a home is counted for each resource. A tracker entry
is held by every request of h that the home has taken, from the cycle the home
takes it from its request FIFO until the entry is freed. A read-buffer slot is
held by every read of h that the home has taken, from the cycle the home takes
it. The tables give when each is released.

==================================================== ==================================================
Op                                                   Tracker entry freed when
==================================================== ==================================================
read served from media                               its media data is in the read buffer
read forwarded from a write                          the write it was forwarded from reaches its
                                                     release point
denied read, or read whose dirty data media refused  its poisoned DRS enters the home's response
                                                     queue of its host (see Poison)
write, denied or not                                 its NDR enters the home's response queue of its
                                                     host and any forward from it has copied its line
zero write (background)                              its media write response
scrub read (background)                              its R beat
==================================================== ==================================================

==================================================== ==================================================
Read                                                 Read-buffer slot unit released when
==================================================== ==================================================
read that took a physical slot                       its data leaves the read buffer for the home's
                                                     one-entry DRS stage of h, or goes straight into
                                                     that stage when it arrives
denied read, or read whose dirty data media refused  its poisoned DRS enters the home's response
                                                     queue of its host
==================================================== ==================================================

The response queue of a host at a home passes NDRs and DRSs on to the host
port and fills while the host holds back its NDR or DRS credits, so such a host
keeps the entries of its denied requests and of its writes.

A read takes its physical slot when its AR is issued or when it is forwarded,
but its unit is held from the cycle the home takes it. With C the capacity of
the resource, q(h) the quota (0 counts as 1), r'(h) the reserve that the home
applies (see Changes under traffic), b the units that background ops hold and
r_b the background reserve (see below), the free part of the pool is

    F = C - max(b, r_b) - sum over all hosts of max(u(h), r'(h))

For the tracker entries C = E + 1 and r_b = 1 (the background entry). For the
read-buffer slots C = ``READ_BUF_SLOTS`` and b = r_b = 0, because no
background op takes a slot. The hosts together can therefore hold at most E
entries and ``READ_BUF_SLOTS`` slots of a home, as they could without the
background entry.

A host's use up to its reserve comes out of its reserve, and use above it
comes out of the pool, so a freed unit goes back to the pool while the host
uses more than its reserve.

The home takes a request of host h from its request FIFO only when all of the
following hold:

* For the tracker entries, u(h) < q(h), and u(h) < r'(h) or F >= 1.
* For a read, the same holds for the read-buffer slots.
* The tracker has a free entry.

Otherwise the request waits at the head of h's request FIFO. Once that FIFO is
full it stalls h's decode, and h's later requests to every home wait behind it
(see Credits). The home takes the requests of the other hosts in the meantime.
The home takes at most one op per cycle, so F is never negative. A freed unit
is subtracted from the use up to four cycles later and returns to the pool up
to eight cycles later, so the use and the pool that the home compares are
never more favourable than the true ones.

The home picks the op of each cycle from these sources, highest priority
first:

1. The hand-over of an extent command (see Extents, firewall and sanitize).
   It waits for an empty pipeline and holds every other source meanwhile.
2. A background op that has seen 32 picks of other sources (see Weighted
   arbitration), once it can be taken.
3. A BIRSP, lowest host first.
4. A retry, which is a request that the home has already taken and that takes
   its turn again, for example after its BI phase or after a wait for a way, a
   BI slot or an eviction entry.
5. A host request, from a host with the fewest recent takes (below) among the
   request FIFO heads that can be taken.
6. Any other background op.

Each home keeps a take count per host, which is 0 after reset. A request that
the home takes adds one to its host's count. In every 128th cycle after reset
the home first halves every count, rounding down, and then adds that cycle's
take, so a count never exceeds 256. Among the request FIFO heads that can be
taken, the home takes one of a host whose count is the smallest, round robin
among the hosts with that count. It compares the counts as they were one cycle
earlier. A host that floods a home therefore gets only
the take slots that the other hosts leave, and a burst of a lighter host is
taken at up to one request per cycle beside it.

A request or background op is taken only in a cycle in which the tracker has
room for it beyond the ops already in the home's pipeline. While no host with
a smaller count has a request that can be taken, a request that can be taken
waits for at most ``NUM_HOSTS`` - 1 requests of other hosts, plus the
hand-overs, BIRSPs and retries that the home takes meanwhile and the background
ops that Weighted arbitration allows. A waiting host takes nothing, so its
count reaches 0 within nine halvings (1,152 cycles), and no count is then
smaller than its own.

Because every unit is taken with the request, a request that the home has
taken never waits for a tracker entry or a read-buffer slot that another host
holds. A read is issued on AR as soon as its turn in the weighted round robin
comes (see Weighted arbitration), and the home checks no quota at AR. A host
that holds back its NDR or DRS credits keeps at most max(u(h), r'(h)) of each
resource, its reads never stop at AR, and neither the write that one of its
reads was forwarded from nor a request behind its reads on a line waits for
its credits.

Background ops (zero writes and scrub reads) hold tracker entries only. A
scrub read takes no read-buffer slot, because its data is dropped when it
arrives. The home takes a background op
only when both of the following hold:

* For the tracker entries, b < 1 (the background entry is unused) or F >= 1.
* The tracker has a free entry.

One background op at a time can therefore always take a tracker entry,
whatever the hosts hold, and further ones draw on the pool. No background op
takes a unit that backs a host's reserve.

A zero write that the home has taken waits only for media, for earlier
requests on its line up to their release points and, on a shared extent, for
the BIRSPs of its BIREQs. A scrub read that the home has taken waits only for
media and for earlier requests on its line up to their release points. The
wait of either to be taken is bounded by the background rule and by the
previous background op on the background entry, which waits for the same
things. Zero writes and scrub reads reach a home through one background input,
which offers them in turn (see Patrol scrub). When every host answers its
BIREQs, zeroing (and with it RELEASE_EXTENT and the zeroing after reset) and
the patrol scrub progress at every home within the bound of the background
rule, whatever the hosts do with their NDR and DRS credits. The one exception
is the drain before zeroing, which waits for the responses of requests to the
extents of that home that are being released, taken before their release (see
Extents, firewall and sanitize).

The isolation between hosts follows. Take any set of hosts that hold back
their NDR and DRS credits, and a host h whose credits flow and whose two
reserves are at least 1. A request of h that a home has taken waits only for
media, for its own credits and for earlier requests on its line up to their
release points (see Ordering and races), so on a line that h does not share
with the holding hosts it completes in bounded time. h's use then falls below
its reserve in bounded time, and the home takes h's next request within a
bounded number of cycles. A host whose reserve is 0 has no
such promise. It is served from the pool when the pool has room.

The specification gives this bound no figure in cycles. The home takes one
op per cycle, and ahead of h's request it can take at most one request of
each other host, but also every retry and BIRSP that is due, and their number
depends on the other hosts' traffic to lines that h does not use. Check this
promise in your testbench through the completion of every request of h and
through the isolation figure of section Performance, not through a latency
limit.

The promise does not extend to BIREQ credits. A host that holds them back
breaks the host rules of Back-invalidate and never answers its BIREQs, so the
BI slots, eviction entries and snoop-filter ways that wait on it stay busy.
Requests of other hosts to lines of shared extents can then wait as well,
even on lines that the holding host does not share, because they need a BI
slot of the same home. Lines of private extents never need one.

A BI cannot be completed without its host's answer, because the host may hold
the only modified copy of the line. Completing it after a time-out would
either lose that data or poison the line for every host that shares it.
Confining the wait to the lines that the withholding host shares would need a
share of the BI slots, eviction entries and wait queues per host in place of
the arrival-order queues that bound the wait for a way. This limit therefore
stays.

A host that sends BIRSPs that no BIREQ asked for cannot hold up a home. Its
host port drops every such BIRSP before it reaches a home (see
Back-invalidate), so no home spends an op on it, and each home sees at most one
BIRSP of that host per BIREQ it has sent the host.

A host can hold the whole home when the other hosts' reserves are 0 and its
quota is at least the capacity. With the reset values every host can hold its
reserve whatever the other hosts hold, and in the default build four
hosts with at least 16 reads each waiting can hold all 64 slots of a home
between them. A
media port can then have ``READ_BUF_SLOTS`` reads in flight when the home has
at least as many tracker entries and holds no write, because a write that the
home has taken holds an entry until its NDR. Writes that wait in the request
FIFOs behind the reads do not count.

The copy of a forwarded read (see Forwarding) waits only for the write buffer's
read port,
never for the reading host, so the write's entry is freed after its NDR
whatever the reading host does. A read that takes dirty data from a BIRSP first
writes that data to media from its own entry and then reads the line from media
under the unit it took when the home took it (see Back-invalidate), so it holds
nothing of the answering host's either. Counting the DRS stage, a host has at
most its read-buffer use + 1 reads at a home between their AR handshake or
forward and their DRS leaving the home, which is at most q(h) + 1 while
``RBUF_QUOTA`` has not been lowered below the use. Between a home and
``host_drs`` a DRS passes the two-entry response FIFO of that home and host, so
at the host port a host has at most q(h) + 3 reads of one home between their AR
handshake or forward and the cycle in which their DRS is on ``host_drs``. An
AR carries no host, so a monitor can attribute it only through the address
map, and it can check this bound only on lines that one host alone reads. The
use, r' and F are internal, so your testbench sees the shares through this bound,
through the progress of a host whose two reserves are at least 1 (above) and
through the isolation figure of section Performance.

Reserve registers
~~~~~~~~~~~~~~~~~

The sum of the host reserves never exceeds E for the tracker entries or
``READ_BUF_SLOTS`` for the read-buffer slots, so the background entry is never
part of a host reserve. A write to ``TRACKER_RESERVE[h]`` stores min(v, E - the
sum of ``TRACKER_RESERVE`` of every other host), where v is the written field
after the byte strobes are applied, and a write to ``RBUF_RESERVE[h]`` does the
same with ``READ_BUF_SLOTS``. The stored value reads back, so you can see the
clamp. To give one host more than its reset share, lower the other hosts'
reserves first. A reserve above the host's quota leaves the difference unused
by every host.

The reset reserves give every host half of an even share of each resource,
and the reset quotas give it an even share plus its reserve:

=================== ===================================================================
Register            Reset value
=================== ===================================================================
``TRACKER_RESERVE`` r_t = max(1, floor(E / (2 x ``NUM_HOSTS``)))
``RBUF_RESERVE``    r_s = max(1, floor(``READ_BUF_SLOTS`` / (2 x ``NUM_HOSTS``)))
``TRACKER_QUOTA``   floor(E / ``NUM_HOSTS``) + r_t
``RBUF_QUOTA``      floor(``READ_BUF_SLOTS`` / ``NUM_HOSTS``) + r_s
=================== ===================================================================

In the default build both quotas reset to 24 and both reserves to 8, so each
pool holds 32. A light host's burst of reads can then pass its even share of
16 while the pool has room, and a host that floods a home or holds back its
credits keeps at most 24 entries and 24 slots of it, which leaves 16 units of
each pool to the other hosts. The reset quotas of all hosts together can
exceed the capacity, so a host reaches its quota only while the pool has room.
To let one host use the room that idle hosts leave, raise its quota, and to
keep a host to less, lower it. The reset reserves fit in every legal build,
because ``NUM_HOSTS`` is at most 8 and both capacities are at least 8. With 8
hosts and 8 entries per home every host reserves one entry, its quota is 2 and
the pool is empty, so it holds one entry at most.

Changes under traffic
~~~~~~~~~~~~~~~~~~~~~

A change of a quota or a reserve never cancels anything and holds back only
requests that a home has not yet taken.

=============================== ================================================================
Change                          Behaviour
=============================== ================================================================
quota lowered below u(h)        The home takes no request of h that needs the resource until
                                u(h) has fallen below the new quota. The requests it has taken
                                complete normally, and its reads are issued on AR as usual.
quota raised                    Used within four cycles of the write.
reserve lowered                 r'(h) follows within four cycles of the write. The units of h
                                above the new reserve then count against the pool. F does not
                                fall.
reserve raised                  Each home raises the r' of one host by one unit per cycle, the
                                lowest host first, while F >= 1, and each step takes a unit of
                                the pool even when the host already holds more than its new
                                reserve. While any host's r' is below its register, no host
                                and no background op draws on that pool of that home. The two
                                resources are raised and frozen separately. Until the raise is
                                done h keeps the reserve it had.
=============================== ================================================================

Every unused reserve is therefore free at every moment. Note that a raised
reserve waits for the pool, so it takes effect only as the hosts that hold the
pool give units back. No register shows r'. When no host and no background op
holds units of the pool, a raise of n units is done within n + 8 cycles of the
write.

Weighted arbitration
~~~~~~~~~~~~~~~~~~~~

Each home keeps a read queue and a write queue per host, and picks the next AR
and the next AW each with its own weighted round robin. Let w(h) be
``WEIGHT[h]``, with 0 counting as 1. After a grant to host h, the arbiter
grants h again while h has an op ready and has had fewer than w(h) grants in a
row. Otherwise it grants the next host after h in index order, wrapping around,
that has an op ready. After reset each arbiter starts as if host 0 had just
been granted with no grant of its run used, so host 0 is granted first when it
has an op ready.

A host has an op ready at AR while its read queue at that port holds an op, and
at AW while its write queue holds one. The write of dirty BIRSP data for a read
or a WRP, and the read again of a read that took dirty data, go into the queues
of the requesting host. The write of dirty data of an eviction, every zero
write and every scrub read are background ops (below). No quota is checked at
these queues. A read that is issued at once because every read queue is empty
counts as a grant to its host.

A round is a sequence of grants in which every host that stays ready receives
its run of w(h) grants once. When every host always has ops ready at a port,
host h receives w(h) / (sum of w) of that port's AR slots (and of its AW
slots), measured over any whole number of rounds.

The arbiter picks an op in the cycle in which it loads it into the AR or AW
register, and the op's valid rises in the next cycle. A ``WEIGHT`` write whose
first access cycle is a is used by every pick from cycle a + 1 on, so every op
whose ``arvalid`` or ``awvalid`` first rises in cycle a + 2 or later was picked
under the new weight. A run in progress uses it too, and it ends once it has as
many grants as the new weight. Which op is in which queue depends on
pipeline timing, so check the shares over whole rounds rather than the exact
sequence of grants.

Background ops (zero writes and scrub reads) rank below every host, at the home
and at each media channel, except that a background op that has seen 32 picks
of other sources at the head of its queue takes the next pick it can take. The
count starts at zero when the op reaches the head. It counts picks and never
cycles, so the bound holds at any ``AxREADY`` rate and however seldom the home
has room. While a host has an op waiting, two background picks are therefore at
least 32 picks of other sources apart.

At a media channel a pick is an AR or AW handshake, and the other sources are
the hosts. The AR and AW channels of a port keep separate background heads and
counts. The AW head holds zero writes and the writes of eviction data and
counts only AW handshakes of host ops, and the AR head holds scrub reads and
counts only AR handshakes of host ops. A scrub read needs no read-buffer slot at
AR, so it never waits for one and never takes one that a host read needs.

At the home, zero writes and scrub reads share one background input, one head
and one count. A pick there is an op taken into the home, and the other sources
are host requests, BIRSPs and retries (an extent hand-over is not a pick). Once
it has seen 32, the background op waits until it can be taken (see Tracker and
read-buffer shares), and BIRSPs and retries, which need no entry, still go
ahead in the meantime.

Whether a host has an op waiting is internal, so your port monitor can check
this rule only over an interval in which the test keeps ops of every host
queued at the port, for example by flooding reads while ``media_arready`` is
low in most cycles.

Load level
~~~~~~~~~~

The home level compares two occupancies of the home against the thresholds of
``LEVEL_TRACKER`` and ``LEVEL_QUEUE``, with E as the capacity of both:

* N_t is the number of the home's tracker entries in use, of every host and
  background op. The background entry is included, so N_t can reach E + 1.
* N_q is the number of media ops waiting in the home's read and write queues,
  accepted from the pipeline but not yet issued on AR or AW, counted up to E.
  It counts host reads and writes, the writes of dirty BIRSP data and the reads
  again after them, eviction writes, zero writes and scrub reads. A read that
  goes to AR at once because every read queue is empty is never counted.

Level n (1 to 3) is reached when N_t x 256 >= t(n) x E or N_q x 256 >= q(n) x
E, where t(n) and q(n) are the level-n thresholds. The home level is the
largest n reached, or 0 when none is. A threshold of 0 is always reached, and a
threshold is not required to be larger than the one below it. The reset
thresholds 128, 192 and 224 put levels 1, 2 and 3 at one half, three quarters
and seven eighths of E.

The regulator level of host h is 0 while its regulator is disabled or the build
has no regulators. Otherwise, with W the REQ credits the device owes h, it is
3 when W x 4 >= 3 x ``REQ_CREDITS``, 2 when W x 2 >= ``REQ_CREDITS``, 1 when
W x 4 >= ``REQ_CREDITS``, and 0 otherwise. A host that sends faster than its
rate therefore sees its level rise as the regulator withholds its credits.

An NDR or DRS from a home, the NDR of a stale writeback included, carries the
larger of that home's level and the regulator level of its host. The home
level is taken at most four cycles before the response leaves the home, and the
regulator level at most three cycles before the response leaves the host port.
These moments are not visible at the ports, so in general traffic your
scoreboard checks only that ``load`` is 0 while the device is idle with its
reset settings (below) and, in the directed check at the end of this section,
the exact level. Other values of ``load`` are not checked. Both levels are 0 when the
device is idle with its reset settings, that is with no request, no zero
write and no scrub read in flight. While zeroing runs, the zero writes in
flight count in N_t, so the home level can be above 0.

To check a home level exactly, hold the occupancy still. With ``media_arready``
of a port held low and no background op at its home (which holds once
``SCRUB_CONTROL.ENABLE`` is 0 and both ``SCRUB_STATUS.BUSY`` and
``STATUS.SANITIZE_BUSY`` read 0), k reads of one host to distinct lines of that
port hold k tracker entries of the home (k no larger than either quota of the
host). A request that the home then denies gets a response whose level counts
those k entries, and whether it also counts the denied request's own entry is
free, so choose thresholds that k and k + 1 entries reach alike. Set
``LEVEL_QUEUE`` high enough that the queued reads reach no level.

Error records
-------------

Every unit that sees an error logs a record with its source, type, host, tag,
media port and address. Records go into a 32-entry FIFO read over APB. A record
that cannot be kept increments the drop counter (see Error-record registers).
The datapath never waits for an error record. Every event logs exactly one
record, so the records popped plus ``ERR_DROPS`` equal the events, and a read
whose R beat has both ``ruser[0]`` and an error response logs one record.

==== ====================== ==========================================================
Code Type                   Logged when
==== ====================== ==========================================================
0    ``ERR_TAG_DUPLICATE``  a request arrives with a tag that is still outstanding
1    ``ERR_DECODE_MISS``    a request misses every decoder, or a BI finds no HPA
2    ``ERR_DENIED``         the firewall denies a request
3    ``ERR_MEDIA_POISON``   a read returns poison or an R error
4    ``ERR_MEDIA_WRITE``    a write returns a B error
5    ``ERR_CORRECTED``      a media port's corrected-error count reaches its threshold
6    ``ERR_BI_POISON``      the home takes a dirty BIRSP that carries poison (see
                            Poison)
7    ``ERR_BAD_OPCODE``     a request carries opcode 3
8    ``ERR_SCRUB_POISON``   a patrol scrub read returns poison or an R error
9    ``ERR_BI_UNEXPECTED``  a BIRSP is dropped at its host port or at its home (see
                            Back-invalidate)
==== ====================== ==========================================================

The fields of each type are below. A request's address is its HPA with bits 5
to 0 zero, and a line's address is its port-local byte address. A field that
does not apply is 0. The producer is the unit whose register takes the record
(see Error-record registers).

+------------------------+-----------------------+--------------+---------------+------------+--------------+
| Type                   | Source (code)         | Host         | Tag           | Media port | Address      |
+========================+=======================+==============+===============+============+==============+
| ``ERR_TAG_DUPLICATE``  | ``SRC_HOST_PORT`` (0) | requester    | its tag       | 0          | request HPA  |
+------------------------+-----------------------+--------------+---------------+------------+--------------+
| ``ERR_DECODE_MISS``,   | ``SRC_DECODE`` (1)    | requester    | its tag       | 0          | request HPA  |
| request                |                       |              |               |            |              |
+------------------------+-----------------------+--------------+---------------+------------+--------------+
| ``ERR_BAD_OPCODE``     | ``SRC_DECODE`` (1)    | requester    | its tag       | 0          | request HPA  |
+------------------------+-----------------------+--------------+---------------+------------+--------------+
| ``ERR_DECODE_MISS``,   | ``SRC_DECODE`` (1)    | BIREQ target | BI id         | home       | line         |
| back-invalidate        |                       |              |               |            |              |
+------------------------+-----------------------+--------------+---------------+------------+--------------+
| ``ERR_DENIED``         | ``SRC_HOME`` (2)      | requester    | its tag       | home       | line         |
+------------------------+-----------------------+--------------+---------------+------------+--------------+
| ``ERR_BI_POISON``      | ``SRC_HOME`` (2)      | answering    | BI id         | home       | line         |
+------------------------+-----------------------+--------------+---------------+------------+--------------+
| ``ERR_BI_UNEXPECTED``  | ``SRC_HOME`` (2)      | answering    | BI id         | home       | 0            |
+------------------------+-----------------------+--------------+---------------+------------+--------------+
| ``ERR_MEDIA_POISON``   | ``SRC_MEDIA`` (3)     | requester    | its tag       | port       | line         |
+------------------------+-----------------------+--------------+---------------+------------+--------------+
| ``ERR_MEDIA_WRITE``    | ``SRC_MEDIA`` (3)     | requester,   | its tag, 0    | port       | line         |
|                        |                       | 0 for zero   | for zero and  |            |              |
|                        |                       | and eviction | eviction      |            |              |
|                        |                       | writes       | writes        |            |              |
+------------------------+-----------------------+--------------+---------------+------------+--------------+
| ``ERR_SCRUB_POISON``   | ``SRC_SCRUB`` (5)     | 0            | 0             | port       | line         |
+------------------------+-----------------------+--------------+---------------+------------+--------------+
| ``ERR_CORRECTED``      | ``SRC_MEDIA`` (3)     | 0            | 0             | port       | 0            |
+------------------------+-----------------------+--------------+---------------+------------+--------------+

A BI id fills tag bits 7 to 0, and tag bits 11 to 8 are 0. An
``ERR_BI_UNEXPECTED`` record names the home that the BIRSP's id names, also
when the host port drops the BIRSP. Source code 4 (``SRC_CAPACITY``) is
reserved. Each instance below is one producer with its own register, so a build
has 2 x ``NUM_HOSTS`` + 3 x ``NUM_MEDIA`` producers.

=========================================== ====================================================
Producer                                    Records
=========================================== ====================================================
each host port                              ``ERR_TAG_DUPLICATE``, and ``ERR_BI_UNEXPECTED`` (with
                                            source ``SRC_HOME``) for a BIRSP dropped at the port
the decoders of each host                   ``ERR_DECODE_MISS`` of requests and of
                                            back-invalidates, and ``ERR_BAD_OPCODE``
each home pipeline                          ``ERR_DENIED``, ``ERR_BI_POISON``, and
                                            ``ERR_BI_UNEXPECTED`` for a BIRSP dropped at the home
each home media side                        ``ERR_MEDIA_POISON``, ``ERR_MEDIA_WRITE`` and
                                            ``ERR_SCRUB_POISON``
the corrected-error threshold of each port  ``ERR_CORRECTED``
=========================================== ====================================================

A read that took dirty BIRSP data and whose write of it fails logs
``ERR_MEDIA_WRITE`` with the read's host and tag.

Poison
------

Poison marks data that must not be used. It reaches a host as the ``poison``
bit of a DRS or NDR, and media as ``wuser`` on a write. Media keeps poison per
line. A write with all 64 strobes set stores the line's new poison (``wuser``),
and a write with any strobe low merges its bytes and leaves the line's poison
as it was. What counts is the strobes on the W channel, not the opcode, so a
WRP with an all-ones mask clears the poison of its line like a full write.

+-------------------------------------+----------------------------------------------+------------------------+
| Case                                | Outcome                                      | Error record           |
+=====================================+==============================================+========================+
| host read, media returns poison     | DRS with ``poison`` set and the data media   | ``ERR_MEDIA_POISON``,  |
| (``ruser[0]``, SLVERR or DECERR)    | returned. The read changes nothing in media, | ``SRC_MEDIA``          |
|                                     | and the line stays as it was                 |                        |
+-------------------------------------+----------------------------------------------+------------------------+
| scrub read, media returns poison    | no response, and the line stays as it was    | ``ERR_SCRUB_POISON``,  |
|                                     |                                              | ``SRC_SCRUB``          |
+-------------------------------------+----------------------------------------------+------------------------+
| sanitize                            | zero writes only, with all strobes set and   | none                   |
|                                     | ``wuser`` 0, so zeroing clears the poison of |                        |
|                                     | every line of the extent. Sanitize never     |                        |
|                                     | reads.                                       |                        |
+-------------------------------------+----------------------------------------------+------------------------+
| dirty BIRSP with ``poison`` set,    | the data is written to media with ``wuser``  | ``ERR_BI_POISON``, and |
| answering a read or an eviction     | 1, and every read served from that data      | ``ERR_MEDIA_POISON``   |
|                                     | (the read that caused the BI, or a later     | for each read that     |
|                                     | read of the line) gets ``poison`` set        | media answers with     |
|                                     |                                              | poison, including the  |
|                                     |                                              | read again of the read |
|                                     |                                              | that caused the BI     |
+-------------------------------------+----------------------------------------------+------------------------+
| dirty BIRSP with ``poison`` set,    | the data is written to media with ``wuser``  | ``ERR_BI_POISON``      |
| answering a partial write           | 1 and the partial write merges over it, so   |                        |
|                                     | the line stays poisoned, unless the WRP's    |                        |
|                                     | mask is all ones, whose write clears it      |                        |
+-------------------------------------+----------------------------------------------+------------------------+
| dirty BIRSP with ``poison`` set,    | the data is dropped under the write, which   | ``ERR_BI_POISON``      |
| answering a full write or a zero    | clears the line's poison                     |                        |
| write                               |                                              |                        |
+-------------------------------------+----------------------------------------------+------------------------+
| clean BIRSP with ``poison`` set     | the poison bit is ignored, because a clean   | none                   |
|                                     | answer carries no data                       |                        |
+-------------------------------------+----------------------------------------------+------------------------+
| BIRSP that no BIREQ or BI expects   | dropped, whatever its ``dirty`` and          | ``ERR_BI_UNEXPECTED``  |
|                                     | ``poison`` bits (see Back-invalidate)        | only                   |
+-------------------------------------+----------------------------------------------+------------------------+
| WRP with a mask bit clear to a      | NDR without poison. The line stays poisoned  | none                   |
| poisoned line                       | in media, so a later read returns poison.    |                        |
+-------------------------------------+----------------------------------------------+------------------------+
| full write, or WRP with an all-ones | NDR without poison, and the poison is        | none                   |
| mask, to a poisoned line            | cleared                                      |                        |
+-------------------------------------+----------------------------------------------+------------------------+
| host write, B is SLVERR or DECERR   | NDR with ``poison`` set                      | ``ERR_MEDIA_WRITE``    |
+-------------------------------------+----------------------------------------------+------------------------+
| read that took dirty BIRSP data,    | DRS with zero data and ``poison`` set. The   | ``ERR_MEDIA_WRITE``    |
| B of its media write is SLVERR or   | line is not read again, and it holds what    |                        |
| DECERR                              | media made of the refused write (see         |                        |
|                                     | Requests and responses)                      |                        |
+-------------------------------------+----------------------------------------------+------------------------+
| denied read (firewall, not          | DRS with zero data and ``poison`` set, no    | ``ERR_DENIED``         |
| ALLOCATED, or outside the mask)     | media access                                 |                        |
+-------------------------------------+----------------------------------------------+------------------------+
| denied write                        | NDR with ``poison`` set, no media access     | ``ERR_DENIED``         |
+-------------------------------------+----------------------------------------------+------------------------+
| decode miss                         | DRS zero and poison, or NDR poison           | ``ERR_DECODE_MISS``    |
+-------------------------------------+----------------------------------------------+------------------------+

The home logs one ``ERR_BI_POISON`` record (see Error records) for every
dirty BIRSP with ``poison`` set that it takes as an answer. Like every record
it is counted in ``ERR_DROPS`` instead when it cannot be kept.

A read that races a scrub read of the same line is ordered with it at the home,
and each gets the poison media returns to it. The host read gets a poisoned
DRS, and the scrub logs one record for its own read. The data of the scrub read
is dropped at its R beat whether or not it carries poison, so it never reaches
a host and never takes the read-buffer slot of the host read. A scrub read
whose R beat has both poison and ``ruser[1]`` logs its ``ERR_SCRUB_POISON``
record and increments ``CE_COUNT``, and the order of that record and of any
``ERR_CORRECTED`` record it causes is free. A host write never carries poison,
because the REQ channel has no poison bit.

Performance
-----------

These are the required figures. The measured values are in the README, each
with the make target that measured it. The figures hold for the default
parameters, and the extent size changes none of them, because it changes no
pipeline stage. They are measured on the default parameters with 16 KB
extents and 16 extents per port (``EXTENT_SHIFT`` = 14, ``MEDIA_EXTENTS`` =
16), after the zeroing that follows reset has finished, with the patrol scrub
disabled, so that no zero write or scrub read runs during a measurement. The
isolation figure is also measured on the minimal build with the same two
parameters.

+------------------------------------------------+---------------------------------------------+
| Figure                                         | Requirement                                 |
+================================================+=============================================+
| host REQ to media AR, uncontended private read | at most 8 cycles                            |
+------------------------------------------------+---------------------------------------------+
| media R to host DRS, uncontended               | at most 5 cycles                            |
+------------------------------------------------+---------------------------------------------+
| conflict-free shared read                      | at most 2 cycles more                       |
+------------------------------------------------+---------------------------------------------+
| read throughput, 4 hosts, 8 ways at 256 B,     | at least 3.6 lines per cycle                |
| 40-cycle media, random private reads           |                                             |
+------------------------------------------------+---------------------------------------------+
| the same with a 2:1 read-to-write mix          | at least 3.2 lines per cycle                |
+------------------------------------------------+---------------------------------------------+
| 99th-percentile read latency of each of three  | at most 1.5 times its value with the        |
| hosts at 20% of port rate, one host flooding   | flooding host idle, default and minimal     |
| at full port rate without a regulator limit    | builds                                      |
+------------------------------------------------+---------------------------------------------+
| requests of a regulated host that always has   | within 3% of its programmed rate in every   |
| one to send                                    | 10,000-cycle window                         |
+------------------------------------------------+---------------------------------------------+

A latency is the difference of two cycle numbers. The REQ to AR latency runs
from the cycle in which ``host_req_valid`` is high to the cycle in which
``media_arvalid`` is first high, and the R to DRS latency from the cycle of the
R handshake to the cycle in which ``host_drs_valid`` is high. A shared read adds its 2 cycles only from REQ to
AR, and its R to DRS bound is the same 5 cycles. A read is uncontended when it
is the only request and the only BIRSP in the device, no zero write or scrub
read is in the device, the host holds DRS credits and ``media_arready`` is
high. While zeroing runs, a read at that home can also wait for the zero writes
that the background rule lets ahead of it.

The design also has fixed latencies for other uncontended cases, which you can
use as tight bounds in directed tests. They are not required figures.
Uncontended has the meaning above, extended to every host and media channel
involved. Each request or BIRSP is the only one in flight, every host holds its
response and BIREQ credits and every ready input of the port is high. Each entry counts from the first cycle named to the first cycle in which
the second is high. With other traffic these latencies grow, and the
specification gives no bound for them then.

=================================================== ============================ ======
From                                                To                           Cycles
=================================================== ============================ ======
REQ of a decode miss or of opcode 3                 its DRS or NDR               5
REQ of a read that the firewall denies              its DRS                      11
REQ of a write that the firewall denies             its NDR                      10
REQ of a private full write                         ``media_awvalid``            9
REQ of a private full write                         ``media_wvalid``             10
B handshake of a host write                         its NDR                      7
REQ of a request that needs a BIREQ                 the first BIREQ              13
BIRSP that ends the BI phase of a write             ``media_awvalid``            13
clean BIRSP that ends the BI phase of a read        ``media_arvalid``            12
dirty BIRSP answering a read                        ``media_awvalid`` of its     13
                                                    data
B handshake of that write                           ``media_arvalid`` of the     9
                                                    read again
=================================================== ============================ ======

The throughput figures count every DRS and NDR transfer of the four hosts over
20,000 cycles that start after 2,000 cycles of warm-up. Every host keeps up to
256 requests outstanding, returns every credit at once, and runs with the
reset QoS settings. Each host has one decoder of 8 ways at 256 B over a private
region of 2 extents on each of the 8 media ports, and it draws the line of
every request uniformly at random from that region. Each media model answers a
read 40 cycles after its AR handshake and a write 40 cycles after the later of
its AW and W handshakes, with no backpressure. In the 2:1 mix every host picks
each request at random, a read with weight 2 and a full write with weight 1.

In the isolation figure all four hosts use private regions on one media port,
whose media model answers 40 cycles after each handshake with no
backpressure. Each of the three light hosts offers a RD NC with probability
0.2 in every cycle, and its latency is counted from the cycle in which the
read is offered to the cycle of its DRS, so a wait for a REQ credit counts.
The flooding host sends only reads, keeps up to 1,024 outstanding and returns
its credits at once. The run first measures the light hosts for 4,000 cycles
with the flooding host idle, which gives the unloaded value, and then, after
the flooding host has run for 1,000 cycles, for 4,000 cycles beside it. Each
phase gives each light host about 800 reads, and the 99th percentile is taken
over the reads of one phase. Every QoS register keeps its reset value.

Registers
---------

The configuration port is an APB4 completer on ``clk``. Addresses are byte
addresses of 32-bit registers, and ``apb_paddr[1:0]`` is ignored. Every access
takes one setup cycle and two access cycles, so ``apb_pready`` is low in the
first access cycle (one wait state) and high in the second. The device
captures ``apb_paddr``, ``apb_pwrite``, ``apb_pwdata`` and ``apb_pstrb`` in
the setup cycle, so they must be stable from the setup cycle to the end of the
transfer, as APB requires. The device reads and writes in the first access
cycle, and a write takes effect at the end of it. ``apb_prdata`` and
``apb_pslverr`` come from registers and are valid in the second access cycle.
``apb_pready`` is high only in the second access cycle of a transfer and low in
every other cycle. A transfer whose setup cycle directly follows the last
access cycle of the one before, with ``apb_psel`` held high, has the same one
wait state.

``apb_pprot`` is ignored. ``apb_pstrb`` is honoured on a write. A byte lane
whose strobe is low keeps its old value, and a write-one-to-clear or action bit
acts only when the strobe of its byte is high. A rule that changes a written
value, such as the clamp of ``REG_RATE`` or of a reserve, applies to the merged
word, that is the old bytes under the low strobes and the written bytes under
the high ones. A ``CONTROL`` write with the strobe of byte 0 low therefore
takes no action in every decoder state, and while a decoder command of the
same host runs it still completes with ``apb_pslverr``.

Every time in this document that is counted from the first access cycle of a
transfer counts from the cycle in which the device carries the transfer out,
which is always the cycle before the one with ``apb_pready`` high, and so
does a time counted from a write, such as "within four cycles of the write". A
read returns the registers as they are in that cycle. A request is sent after
software has read a value when its REQ transfer is in or after the last access
cycle (``apb_pready`` high) of that read, and a response comes before a write
when its valid is high in or before the first access cycle of the write.

``apb_pready`` is low while the device is in reset. The device samples
``apb_psel`` first at the end of cycle 2 (see Reset), so a setup cycle in cycle
1 or earlier fell in reset. The device then captures the transfer at the end of
cycle 2, carries it out in cycle 3 and raises ``apb_pready`` in cycle 4, so the
transfer completes with two wait states. A requester that holds its access
phase through a reset sees it carried out in the same cycles on the registers
as reset, so a held write takes effect (``SCRATCH`` then holds the written
value) and a held read returns a value after the reset. A transfer that the
requester abandons at a reset has no effect.

The requester must follow the APB4 protocol. A transfer that drops
``apb_psel`` before ``apb_pready``, changes the address, direction, data or
strobes during the transfer, or raises ``apb_penable`` without a setup cycle
has an undefined outcome, so your testbench must treat it as an error of the
requester.

An access to an address that no table below lists, including a per-host,
per-port or per-decoder register beyond the build's ``NUM_HOSTS``,
``NUM_MEDIA`` or ``NUM_DECODERS``, completes with ``apb_pslverr`` high, reads
zero and writes nothing. A write to a read-only register or field is ignored
and completes without error. Reserved bits read zero, and bits outside the
listed fields of a register are not stored. Every RW field reads back exactly
what was written to it after the byte strobes, also where the device uses
another value (a weight, quota or ``BURST`` of 0, a ``SCRUB_INTERVAL`` below 2,
an undefined way or granularity code). Only ``REG_RATE`` and the reserve
registers store a changed value, as given with them, decoder ``CONTROL``
reads as the decoder state, and ``SCRUB_CONTROL.RESTART`` is an action bit that
reads 0. Two writes to listed registers also complete with
``apb_pslverr`` and are ignored:

* a write to ``MB_DOORBELL`` that would start a command (bit 0 and its strobe
  set) while the mailbox is busy or not ready
* a write to a decoder ``CONTROL`` register while a decoder command of the
  same host is running

A command counts as running in the cycle in which a write is carried out
exactly when a read carried out in that cycle would return ``BUSY`` 1, from
``MB_STATUS`` for the mailbox or from the running decoder's ``DEC_STATUS``.

A doorbell write that starts nothing completes without error.

Access types are RO (read-only), RW (read-write), W1C (write one to clear) and
WO (write-only, reads zero).

Global registers
~~~~~~~~~~~~~~~~

======== ================ ====== ============ ============================================
Address  Name             Access Reset        Contents
======== ================ ====== ============ ============================================
0x0000   ID               RO     0x4C504D43   identity
0x0004   VERSION          RO     0x00010000   [31:16] major, [15:0] minor
0x0008   BUILD_SIZE       RO     build        [7:0] NUM_HOSTS, [15:8] NUM_MEDIA,
                                              [23:16] NUM_DECODERS, [31:24] EXTENT_SHIFT
0x000C   BUILD_TABLE      RO     build        [15:0] MEDIA_EXTENTS, [31:16] TRACKER_ENTRIES
0x0010   BUILD_FEATURES   RO     build        [0] FEATURE_SF, [1] FEATURE_DC,
                                              [2] FEATURE_SCRUB, [3] FEATURE_QOS_REG,
                                              [11:8] MEDIA_ID_WIDTH
0x0014   BUILD_SF         RO     build        [31:0] SF_ENTRIES
0x0018   SCRATCH          RW     0x00000000   [31:0] free for software
0x001C   STATUS           RO     0x00000000   [0] READY, [1] SANITIZE_BUSY
0x0020   IRQ_STATUS       W1C    0x00000000   [0] MB_DONE, [1] SANITIZE_DONE,
                                              [2] ERR_NONEMPTY, [3] ERR_DROP,
                                              [4] SCRUB_WRAP, [5] CE_THRESHOLD
0x0024   IRQ_ENABLE       RW     0x00000000   [5:0] one enable per IRQ_STATUS bit
======== ================ ====== ============ ============================================

The six bits of ``IRQ_ENABLE`` are read-write in every build. In a build
without the unit that sets an ``IRQ_STATUS`` bit (``SANITIZE_DONE`` without
``FEATURE_DC``, ``SCRUB_WRAP`` without ``FEATURE_SCRUB``) that bit is never
set and reads 0.

``REQ_CREDITS``, ``XBAR_DEPTH`` and ``READ_BUF_SLOTS`` have no register, so
software must know them from the build. E follows from ``BUILD_SIZE`` and
``BUILD_TABLE``, and a host sees ``REQ_CREDITS`` as the number of its initial
credits.

``STATUS.READY`` is set when the extent table walk after reset has finished
(at once with FEATURE_DC off) and stays set until the next reset. It reads 1
from the cycle of the first REQ credit (see Reset), so a read carried out in
that cycle returns 1 and a doorbell carried out in that cycle starts its
command.
``STATUS.SANITIZE_BUSY`` is set while any extent is queued for zeroing or being
zeroed, and not for an extent that is still RELEASING. After a reset every
extent is zeroed before it becomes FREE. With ``FEATURE_DC`` = 1
``SANITIZE_BUSY`` reads 1 from cycle 3, which is the first cycle in which a
read can be carried out, and stays set without a gap until every extent has
been zeroed (see Reset), so the first 0 that a poll reads after a reset marks
the end of that zeroing.

``irq`` is registered, so it is high in cycle c + 1 exactly when
``IRQ_STATUS & IRQ_ENABLE`` is not zero in cycle c. A write to
``IRQ_STATUS`` or ``IRQ_ENABLE`` whose first access cycle is a changes the
register from cycle a + 1, so a read carried out in cycle a + 1 returns the new
value, and ``irq`` takes its new level in cycle a + 2.

An ``IRQ_STATUS`` bit is set by its event and cleared by writing one to it. A
bit reads 1 from the cycle after its set event, given in the table below by the
first cycle in which the bit reads 1. A clear carried out in cycle a clears the
bit from cycle a + 1, unless a set event of the bit falls in cycle a, that is
unless the bit would read 1 from cycle a + 1 without the clear. The set then
wins, the bit stays set, and so does ``irq`` while the bit is enabled.

=============== ================================================ =====================================
IRQ_STATUS bit  Set by                                           Reads 1 from
=============== ================================================ =====================================
MB_DONE         a mailbox command finishing, whatever its        the first cycle in which
                return code                                      ``MB_STATUS.BUSY`` reads 0
SANITIZE_DONE   an extent becoming FREE after zeroing            the first cycle in which the extent
                                                                 is FREE in the table
ERR_NONEMPTY    every cycle in which the error-record FIFO is    the cycle after ``ERR_LEVEL`` first
                not empty, so a clear carried out while          reads a nonzero value
                ``ERR_LEVEL`` reads nonzero has no effect
ERR_DROP        an error record being dropped, anywhere it is    the cycle before ``ERR_DROPS`` first
                dropped                                          shows the drop
SCRUB_WRAP      the start of the reads of the last line of a     the cycle after ``SCRUB_PROGRESS``
                pass (see Patrol scrub)                          returns to 0
CE_THRESHOLD    a media port's corrected-error count reaching    cycle t + 4 (see Corrected-error
                its threshold                                    thresholds)
=============== ================================================ =====================================

The register map has four windows served by their own blocks: 0x0100 to 0x01FF
(QoS), 0x0400 to 0x04FF (RAS), 0x0500 to 0x05FF (snoop filter, no registers in
this version) and 0x1000 to 0x1FFF (decoders). Unlisted addresses inside a
window behave like every other unlisted address.

QoS registers
~~~~~~~~~~~~~

One set of QoS registers serves every home. The per-host registers of a host
at or above ``NUM_HOSTS`` are unmapped. ``REG_RATE`` and ``REG_CONTROL`` are
unmapped in a build without regulators (``FEATURE_QOS_REG`` = 0).

============== ================== ====== =========== ========================================
Address        Name               Access Reset       Contents
============== ================== ====== =========== ========================================
0x0100 + 4 h   WEIGHT[h]          RW     0x1         [3:0] dispatch weight of host h,
                                                     0 counts as 1
0x0120 + 4 h   TRACKER_QUOTA[h]   RW     see text    [11:0] tracker entries host h may hold
                                                     at each home, 0 counts as 1
0x0140 + 4 h   RBUF_QUOTA[h]      RW     see text    [8:0] read-buffer slots host h may hold
                                                     at each home, 0 counts as 1
0x0160 + 4 h   REG_RATE[h]        RW     0x00010000  [16:0] regulator rate in 1/65536 line
                                                     per cycle
0x0180 + 4 h   REG_CONTROL[h]     RW     0x00001000  [0] ENABLE, [15:8] BURST in lines,
                                                     0 counts as 1
0x01A0         LEVEL_TRACKER      RW     0x00E0C080  [7:0], [15:8], [23:16] tracker thresholds
                                                     of levels 1, 2 and 3 in 1/256 of E
0x01A4         LEVEL_QUEUE        RW     0x00E0C080  [7:0], [15:8], [23:16] media-queue
                                                     thresholds of levels 1, 2 and 3 in 1/256
                                                     of E
0x01C0 + 4 h   TRACKER_RESERVE[h] RW     see text    [11:0] tracker entries reserved for host
                                                     h at each home, clamped on write
0x01E0 + 4 h   RBUF_RESERVE[h]    RW     see text    [8:0] read-buffer slots reserved for host
                                                     h at each home, clamped on write
============== ================== ====== =========== ========================================

A write to ``REG_RATE`` stores min(written value, 0x10000), where the written
value is the full 32-bit word after the byte strobes are applied, so a rate
above one line per cycle reads back as 0x00010000. The reset quotas and
reserves and the clamp of a reserve write are given under Reserve registers.
The homes use new level thresholds within six cycles of the write. The cycle
from which every other QoS register takes effect is given with its mechanism
(Regulator, Changes under traffic and Weighted arbitration).

Mailbox
~~~~~~~

Software writes ``MB_COMMAND`` and the arguments, then writes 1 to
``MB_DOORBELL`` bit 0. The mailbox copies the command and arguments at the
doorbell, so they can be rewritten while a command runs. It sets
``MB_STATUS.BUSY`` from the cycle after the doorbell's first access cycle
until the command has finished. The return code and ``MB_RESULT`` change one
cycle before ``BUSY`` falls, and ``IRQ_STATUS.MB_DONE`` is set in the cycle in
which ``BUSY`` reads 0, so both a poll of ``BUSY`` and the interrupt find the
return code valid.

======== ============ ====== ========== ==============================================
Address  Name         Access Reset      Contents
======== ============ ====== ========== ==============================================
0x0200   MB_COMMAND   RW     0x00000000 [7:0] command (``mb_command_e``)
0x0204   MB_ARG0      RW     0x00000000 [31:0] first extent index (ADD, RELEASE) or
                                        extent index (GET)
0x0208   MB_ARG1      RW     0x00000000 [31:0] extent count (ADD, RELEASE)
0x020C   MB_ARG2      RW     0x00000000 [7:0] host mask (ADD)
0x0210   MB_ARG3      RW     0x00000000 [0] shared (ADD)
0x0214   MB_DOORBELL  WO     0x00000000 [0] write 1 to start the command
0x0218   MB_STATUS    RO     0x00000000 [0] BUSY, [1] READY, [15:8] return code of
                                        the last command (``mb_rc_e``)
0x021C   MB_RESULT    RO     0x00000000 GET_EXTENT result: [1:0] state
                                        (``extent_state_e``), [15:8] host mask,
                                        [16] shared
======== ============ ====== ========== ==============================================

``MB_STATUS.READY`` equals ``STATUS.READY``. An extent index is the global
index ``port * MEDIA_EXTENTS + local extent``, and the table holds
``NUM_MEDIA * MEDIA_EXTENTS`` extents. Bits of the arguments outside the
listed fields are ignored and read zero. The last index is computed without
wraparound, so ``ARG0`` 1 with ``ARG1`` 0xFFFFFFFF returns BAD_INDEX. Every
bit of the host mask counts toward "more than one host", including bits at or
above ``NUM_HOSTS``.

======================= ====== ===================================================
Command                 Code   Effect
======================= ====== ===================================================
NOP                     0x00   returns OK, changes nothing
ADD_EXTENT              0x01   every extent of [ARG0, ARG0 + ARG1) goes from FREE
                               to ALLOCATED with host mask ARG2 and shared ARG3
RELEASE_EXTENT          0x02   every extent of [ARG0, ARG0 + ARG1) goes from
                               ALLOCATED to RELEASING, then through SANITIZING to
                               FREE without further commands
GET_EXTENT              0x03   MB_RESULT gets the state, host mask and shared bit
                               of extent ARG0
======================= ====== ===================================================

The checks are made in the order of the table below, and the first that fails
gives the return code. A command that fails changes no extent, and
``MB_RESULT`` changes only on a GET_EXTENT that returns OK.

======================= ====== ===================================================
Return code             Code   Returned when
======================= ====== ===================================================
OK                      0x00   the command was carried out
BAD_COMMAND             0x01   the command code is not listed above
UNSUPPORTED             0x05   an extent command in a build with FEATURE_DC off,
                               or ADD with shared 1 and more than one host in a
                               build with FEATURE_SF off
BAD_ARGUMENT            0x04   ADD or RELEASE with a count of zero, or ADD with a
                               host mask that is zero, has a bit at or above
                               NUM_HOSTS, or names more than one host with
                               shared 0
BAD_INDEX               0x02   the first index, or for ADD and RELEASE the last
                               index ``ARG0 + ARG1 - 1``, is outside the table
BAD_STATE               0x03   ADD with an extent that is not FREE, or RELEASE
                               with an extent that is not ALLOCATED
======================= ====== ===================================================

The life of an extent through RELEASING and SANITIZING is described under
Extents, firewall and sanitize. ``IRQ_STATUS.SANITIZE_DONE`` is set in the
cycle in which its extent becomes FREE in the table, so every mailbox command
started after that finds the extent FREE. An ADD_EXTENT on an extent that is
still SANITIZING returns BAD_STATE.

A NOP, and every command that the argument checks refuse (BAD_COMMAND,
UNSUPPORTED, BAD_ARGUMENT and BAD_INDEX), sets ``BUSY`` in cycle a + 1 and
clears it in cycle a + 3, where a is the first access cycle of the doorbell
write, so no doorbell can meet a NOP still busy. The other commands read the
master table. They have no fixed latency, and the specification gives no bound
on them in cycles, because each command first waits while the master table
serves a zeroing step or a decoder uncommit check, and a home takes a
hand-over only once its pipeline is empty, so busy homes delay it. When the
master table is idle at the doorbell and every home takes its hand-overs at
once, ``BUSY`` clears in these cycles:

======================================================= =====================
Command                                                 ``BUSY`` clears in
======================================================= =====================
GET_EXTENT                                              cycle a + 7
ADD_EXTENT or RELEASE_EXTENT that returns BAD_STATE     cycle a + k + 7, where extent first + k is
                                                        the first in the wrong state
ADD_EXTENT of n extents                                 cycle a + 2n + 6
RELEASE_EXTENT of n extents                             cycle a + 3n + 6
======================================================= =====================

ADD_EXTENT scans its range at one extent per cycle and then hands one extent
per cycle to its home. RELEASE_EXTENT scans the same way and then takes two
cycles per extent. A home holds up to four released extents that are still
draining, counted per extent and not per command, and a RELEASE_EXTENT of a
fifth extent of that home waits until one of them has drained. ``BUSY`` stays
set meanwhile, and the home clears the mask of that extent only at its
hand-over, so its requests stay in flight until the command completes. A host
that holds back its NDR or DRS credits with requests to the four draining
extents can therefore hold the mailbox busy. A released extent with no request
in flight is reported drained within 3 cycles of its hand-over, so the
RELEASE_EXTENT figure of the table holds for any n while no request to the
released extents is in flight.

A GET_EXTENT of a released extent that starts soon after the RELEASE_EXTENT
has completed may find it RELEASING or SANITIZING, and which one is free. The
extent stays RELEASING while requests to it are in flight.

Error-record registers
~~~~~~~~~~~~~~~~~~~~~~

The error-record FIFO holds 32 records. ``ERR_RECORD0`` to ``ERR_RECORD2``
show the oldest record while ``ERR_LEVEL`` is not zero and read zero
otherwise. Writing ``ERR_POP`` removes the oldest record. A pop of an empty
FIFO is ignored.

=========== ============ ====== ========== ==============================================
Address     Name         Access Reset      Contents
=========== ============ ====== ========== ==============================================
0x0300      ERR_LEVEL    RO     0x00000000 [5:0] records in the FIFO
0x0304      ERR_POP      WO     0x00000000 [0] write 1 to remove the oldest record
0x0308      ERR_RECORD0  RO     0x00000000 [3:0] source (``err_source_e``), [7:4] type
                                           (``err_type_e``), [10:8] host, [23:12] tag,
                                           [27:24] media port, [31] valid
0x030C      ERR_RECORD1  RO     0x00000000 [31:0] address bits 31 to 0
0x0310      ERR_RECORD2  RO     0x00000000 [19:0] address bits 51 to 32
0x0314      ERR_DROPS    RO     0x00000000 [31:0] records dropped, saturating
0x0380 + 4m CORRECTED[m] RO     0x00000000 [15:0] reads of media port m that returned
                                           a corrected error, saturating, the same
                                           counter as ``CE_COUNT[m]``
=========== ============ ====== ========== ==============================================

Each producer of records (host ports, decoders, home pipelines, home media
sides and the corrected-error thresholds of the media ports) has a one-record
register. The registers are drained into the FIFO round robin, one record per
cycle. A record is dropped, and ``ERR_DROPS`` incremented by one for it, when
it arrives while its producer's register is still full, when the drain finds
the FIFO full, or when it finds the record queue of its home's media side full.
That queue holds four records and takes up to two per cycle (one from R, one
from B). It passes one record on to its producer register in every cycle in
which it holds one, whatever that register does, so it always has room for one
new record. When it holds four and an R and a B record arrive together, the R
record is kept and the B record is dropped. A record that the queue passes on
can still be dropped at the producer register, so your scoreboard can demand
which record the queue keeps, but not that it reaches the FIFO. Every
drop is counted, also when several happen in one cycle, and ``ERR_DROPS``
reflects a drop within four cycles of it. Records of one producer enter the
FIFO in the order of the port events in the table below, and those of one
cycle in either order, with two exceptions. A home pipeline logs in the order
in which it takes requests and BIRSPs, which keeps the order of each host's
requests and of each host's BIRSPs and is free otherwise. A host port sends a
stray-BIRSP record after every duplicate-tag record that it sends while the
stray BIRSP or its record waits, also one of a later REQ (see
Back-invalidate). The order between producers is free. A
record reaches the FIFO two or more cycles after its event. When nothing else
is queued ahead of its cause (no other request in the host's ingress, decode or
request FIFO, no other BIRSP in the buffer), no other record is pending and the
FIFO has room, ``ERR_LEVEL`` counts it within 16 cycles of the port event that
shows its cause. Each further record that waits ahead of it can add one cycle.

============================================ ==============================================
Record                                       Port event
============================================ ==============================================
decode miss, opcode 3, denial, duplicate tag the REQ transfer of the request
media poison or media write error            the R or B handshake
a record caused by a BIRSP                   the cycle in which the BIRSP reaches the head
                                             of its host port's buffer (cycle t + 1 for a
                                             BIRSP sent in cycle t into an empty buffer)
``ERR_CORRECTED``                            the R handshake that makes the count reach its
                                             threshold
============================================ ==============================================

A host port sends its duplicate-tag and stray-BIRSP records to its one
producer register, one record per cycle (see Back-invalidate). When both arise
in one cycle, the duplicate-tag record goes first and the stray one follows in
the next cycle. A producer register that takes a record in cycle c is drained in cycle c + 1
when no other producer register holds a record in that cycle, so a record of
the same producer in cycle c + 1 is kept, and a producer alone loses nothing
at one record per cycle. While other registers hold records the round robin
may drain those first, and a record that arrives while its producer's
register is still full is dropped and counted in ``ERR_DROPS``, so whether the
second of two records of one producer in consecutive cycles is kept is then
free. A duplicate-tag record arrives at the producer register 2 cycles after
the REQ transfer, and a stray-BIRSP record 1 cycle after the BIRSP reaches the
head of its buffer when no duplicate-tag record arrives in that cycle.
A record that finds the FIFO full in the cycle of an ``ERR_POP`` is
dropped, so whether a record logged near a pop of a full FIFO is kept or
dropped is free.

RAS registers
~~~~~~~~~~~~~

The patrol scrub and the corrected-error thresholds are set up in the RAS
window. The scrub registers (0x0400 to 0x0410) exist only with
``FEATURE_SCRUB`` = 1, and they are unmapped otherwise. The ``CE_`` registers
and ``CORRECTED[m]`` exist in every build. The bits of ``CE_CLEAR`` and
``CE_CROSSED`` at or above ``NUM_MEDIA`` are ignored on a write and read 0, and
an access to either register completes without ``apb_pslverr``.

=========== ================ ====== ========== ============================================
Address     Name             Access Reset      Contents
=========== ================ ====== ========== ============================================
0x0400      SCRUB_CONTROL    RW     0x00000000 [0] ENABLE, [1] RESTART (write 1 to start
                                               the next pass at line 0, reads 0)
0x0404      SCRUB_INTERVAL   RW     0x00001000 [23:0] cycles from the reads of one line
                                               to the reads of the next, values below
                                               2 count as 2
0x0408      SCRUB_STATUS     RO     0x00000000 [0] BUSY, a scrub read is waiting for
                                               its home or in flight
0x040C      SCRUB_PROGRESS   RO     0x00000000 [31:0] port-local line index that the
                                               next scrub reads use
0x0410      SCRUB_PASSES     RO     0x00000000 [31:0] passes completed, saturating
0x0420      CE_CLEAR         WO     0x00000000 [m] write 1 to clear ``CE_COUNT[m]`` and
                                               ``CE_CROSSED[m]``
0x0424      CE_CROSSED       RO     0x00000000 [m] the count of port m reached its
                                               threshold since its last clear
0x0440 + 4m CE_THRESHOLD[m]  RW     0x00000000 [15:0] threshold of port m, 0 disables
0x0480 + 4m CE_COUNT[m]      RO     0x00000000 [15:0] reads of port m that returned a
                                               corrected error since the last clear,
                                               saturating at 0xFFFF
=========== ================ ====== ========== ============================================

Patrol scrub
^^^^^^^^^^^^

The scrub reads every line of every media port, pass after pass, while
``SCRUB_CONTROL.ENABLE`` is set. All ports read the same port-local line index
at the same time. A pass covers the line indices 0 to
``(MEDIA_EXTENTS << (EXTENT_SHIFT - 6)) - 1``, so every line of every extent is
read once per pass, whatever the extent's state or owner.

The first reads start ``SCRUB_INTERVAL`` cycles after the first access cycle
of the write that sets ``ENABLE``, and each later set of reads starts
``SCRUB_INTERVAL`` cycles after the one before. The interval counter runs
only while ``ENABLE`` is 1 and is cleared while it is 0. A write of 1 to
``ENABLE`` that is already 1 therefore changes nothing, and clearing and
setting it again waits a full ``SCRUB_INTERVAL`` before the next reads.
``RESTART`` changes only the line of the next reads, never their time. A set
of reads starts when the reads are offered to the homes. On an otherwise idle
device the AR of each scrub read is valid 5 cycles after its set starts, so
the first ARs come ``SCRUB_INTERVAL`` + 5 cycles after the first access cycle
of the write that sets ``ENABLE``, and the ARs of one port are
``SCRUB_INTERVAL`` cycles apart. With host traffic, zero writes or extent
hand-overs at its home, each AR is delayed by the home and the media
arbitration, and the spacing of the ARs is free. A home
takes a scrub read as a background op, after host requests and under the
background rule of section Weighted arbitration. A home that also has zero
writes to issue takes zero writes and scrub reads in turn.

The scrub counts the cycles since the last set started, up to
``SCRUB_INTERVAL``. The next set starts in the first cycle in which the count
has reached ``SCRUB_INTERVAL`` and every home has taken its read of the last
set. The sets therefore start ``SCRUB_INTERVAL`` cycles apart while the homes
take the reads at once, and when a home takes its read later, the next set
starts in the cycle after the last home takes it. A new ``SCRUB_INTERVAL`` is
compared with the count from the second cycle after the first access cycle of
its write, also in the interval under way. A lower value can therefore start
the next set at once, and a higher one lengthens the interval under way. While
the scrub waits for a home, the count stands at the value it has reached, and
it runs on from there when a higher value is written.

Clearing ``ENABLE`` stops the scrub after the reads already started, and
``SCRUB_STATUS.BUSY`` stays set until they have completed. A write that clears
``ENABLE``, carried out in cycle c, still lets a set of reads start in cycle c
if one is due then, and that set advances ``SCRUB_PROGRESS`` as seen by a read
carried out in cycle c + 1. No set starts after cycle c. Setting ``ENABLE``
again resumes at ``SCRUB_PROGRESS``. ``SCRUB_PROGRESS`` advances when the reads
of a line start, before the homes have taken them. ``RESTART`` sets
``SCRUB_PROGRESS`` to 0 at once and may be written together with ``ENABLE``.
Reads that have already started still complete, and the next set of reads uses
line 0. When the reads of the last line start, ``SCRUB_PROGRESS`` returns to 0
and ``SCRUB_PASSES`` is incremented, and ``IRQ_STATUS.SCRUB_WRAP`` is set one
cycle later, whatever the homes and media do with the reads. This holds also
when the first access cycle of a ``RESTART`` write is the cycle in which the
reads of the last line start. Those reads still read the last line, the pass
counts, and the next reads use line 0 as they would without the write. A reset
stops the scrub and clears its progress and pass count.

A scrub read is an ordinary read at its home. It is ordered with the host
requests to its line like a read of another host, it is never forwarded from
the write buffer, and it sends no response to any host. It takes no read-buffer
slot. Its data is dropped at its R beat, and its tracker entry is freed in the
same cycle. A scrub read that returns poison (``ruser[0]``, SLVERR or DECERR)
logs one ``ERR_SCRUB_POISON`` record (see Error records). The scrub does not
write the line, so its poison stays in media until a full-line write. A scrub
read of a line of a shared extent reads the media copy, sends no BIREQ and
leaves the snoop filter as it was, so a line that a host holds modified is
checked as media holds it.

Corrected-error thresholds
^^^^^^^^^^^^^^^^^^^^^^^^^^

Every read at a media port whose R beat has ``ruser[1]`` (corrected) set
increments ``CE_COUNT[m]``, whether the read came from a host or from the
scrub. The count saturates at 0xFFFF. When an increment makes the count equal
to a nonzero ``CE_THRESHOLD[m]``, the port logs one ``ERR_CORRECTED`` record
(see Error records), sets ``CE_CROSSED[m]`` and sets
``IRQ_STATUS.CE_THRESHOLD``. With an unchanged threshold it logs nothing more
until the count is cleared, because the count meets the threshold only once.

Writing a threshold at or below the current count logs nothing, and writing one
above it arms the port again, so the increment that meets the new threshold
logs another record. A threshold write never changes ``CE_CROSSED[m]``. Only a
crossing sets it and only ``CE_CLEAR`` clears it, so a threshold written equal
to the current count neither sets the bit nor logs a record, and a port armed
again keeps the bit set until ``CE_CLEAR``.

A read whose R handshake is in cycle t increments the count at the end of
cycle t + 2, so a read of ``CE_COUNT`` or ``CE_CROSSED`` carried out in cycle
t + 2 or earlier returns the old value and one carried out in cycle t + 3 or
later the new one. When that increment reaches the threshold, the
``ERR_CORRECTED`` record enters its producer register at the end of cycle
t + 3, and ``IRQ_STATUS.CE_THRESHOLD`` reads 1 from cycle t + 4. ``CE_CLEAR``
sets the count to 0 at the end of its first access cycle, or to 1 when that
cycle is the cycle t + 2 of a corrected read. In that case a threshold of 1 is
crossed at once, ``CE_CROSSED[m]`` is left set and the crossing logs its
record. An increment at the end of cycle c is compared with the threshold that
a read carried out in cycle c returns, so a ``CE_THRESHOLD`` write carried out
in the cycle t + 2 of a corrected read takes effect only for later increments.
Written equal to the new count it logs nothing, and written one above the new
count it is crossed by the next increment.

Decoders
~~~~~~~~

Decoder ``d`` of host ``h`` has 16 registers at ``0x1000 + 0x200 h + 0x40 d``.
The field registers are RW while the decoder is neither committed nor busy,
and read-only otherwise. ``BUSY`` belongs to the decoder, so the fields of an
uncommitted decoder can be written while another decoder of the same host
runs a command.

====== ============== ====== ========== ================================================
Offset Name           Access Reset      Contents
====== ============== ====== ========== ================================================
0x00   HPA_BASE_LO    RW     0x00000000 HPA base bits 31 to 0
0x04   HPA_BASE_HI    RW     0x00000000 [19:0] HPA base bits 51 to 32
0x08   HPA_SIZE_LO    RW     0x00000000 size bits 31 to 0
0x0C   HPA_SIZE_HI    RW     0x00000000 [19:0] size bits 51 to 32
0x10   DPA_BASE_LO    RW     0x00000000 DPA base bits 31 to 0
0x14   DPA_BASE_HI    RW     0x00000000 [5:0] DPA base bits 37 to 32
0x18   WAYS           RW     0x00000000 [3:0] way code (``ways_e``)
0x1C   GRAN           RW     0x00000000 [2:0] granularity code (``gran_e``)
0x20   TARGETS_LO     RW     0x00000000 [4 i + 3:4 i] media port of position i,
                                        i = 0 to 7
0x24   TARGETS_HI     RW     0x00000000 [4 i + 3:4 i] media port of position
                                        8 + i, i = 0 to 7
0x28   CONTROL        RW     0x00000000 [0] COMMIT, [1] LOCK, read as the committed
                                        and locked state
0x2C   DEC_STATUS     RO     0x00000000 [0] COMMITTED, [1] LOCKED, [2] BUSY,
                                        [11:8] status of the last command
                                        (``dec_status_e``)
====== ============== ====== ========== ================================================

Offsets 0x30 to 0x3C are unmapped. A write to ``CONTROL`` acts on bits 0 and 1
as the table below gives. ``BUSY`` is set from the write until the command has
finished, and a host runs one decoder command at a time. Every ``CONTROL``
write of a host while a command of that host runs completes with
``apb_pslverr`` and is ignored, whatever action it would take. An action done
at once never sets ``BUSY``. It writes the status in the first access cycle,
and an action of none changes neither ``BUSY`` nor the status.

====================== ====== ==== ===============================================
Decoder state          COMMIT LOCK Action
====================== ====== ==== ===============================================
uncommitted            1      any  commit command. On DEC_ST_OK the decoder is
                                   committed, and locked too if LOCK was 1
uncommitted            0      any  none
committed, unlocked    1      1    locked at once, status DEC_ST_OK
committed, unlocked    1      0    none
committed, unlocked    0      any  uncommit command, rejected with
                                   DEC_ST_SHARED_BUSY if the decoder's DPA range on
                                   any target port holds a shared extent that is
                                   not FREE, otherwise uncommitted with DEC_ST_OK
locked                 0      any  rejected at once, status DEC_ST_LOCKED
locked                 1      any  none
====================== ====== ==== ===============================================

The DPA range of a decoder on each of its ``ways`` target ports is
``[DPA base, DPA base + size / ways)``. The shared check refuses the uncommit
when any extent in that range has the shared bit and is not FREE, whichever
hosts its mask names. With ``FEATURE_DC`` = 1 and ``FEATURE_SF`` = 0 an
extent added with shared 1 for one host counts as well. With ``FEATURE_DC`` =
0 there is no check. A reset uncommits and unlocks every decoder.

Cycles are counted from the first access cycle a of the ``CONTROL`` write.
``BUSY`` reads 1 from cycle a + 1. A commit clears it in cycle a +
``NUM_DECODERS`` + 6, whether it is carried out or refused, because the scan of
the other decoders always runs to its end. An uncommit clears it in cycle a + 4
when ``FEATURE_DC`` = 0. With ``FEATURE_DC`` = 1 the shared check reads one
extent of the master table per cycle, X extents in all (the decoder's size
divided by the extent size), and while the table is idle ``BUSY`` clears in
cycle a + X + 8, or in cycle a + X + 5 when the check refuses, wherever the
extent that refuses it lies, because the check always reads all X extents.
``COMMITTED``, ``LOCKED`` and the status code change in the same cycle as
``BUSY`` falls, so no read returns the new committed state with ``BUSY`` 1. An
action done at once (a lock, or an uncommit rejected with ``DEC_ST_LOCKED``)
changes them from cycle a + 1.

The shared check waits while the master table serves a mailbox command or a
zeroing step. That wait has no bound in cycles while a mailbox command runs,
because a RELEASE_EXTENT can wait for a draining release (see Extents, firewall
and sanitize). While no mailbox command runs, the check waits only for the
zeroing steps that the homes ask for meanwhile. A home asks for one step when
an extent that it has drained after a release is queued and one when it
finishes an extent. Each step holds the table for at most 3 cycles, and the
step that marks an extent FREE also waits for the hand-over to its home. A
mailbox command in turn waits from the start of the check until the decoder is
uncommitted, so no extent of the range can become shared in between.

A request of the host whose response came before the ``CONTROL`` write was
decoded with the old state. The window in which a request may see either state
closes with the first read of the same decoder's ``DEC_STATUS`` that is carried
out after the ``CONTROL`` write and returns ``BUSY`` 0, and every request that
the host sends after that read is decoded with the new state (see Registers for
both boundaries). A read of ``CONTROL`` or ``DEC_STATUS`` that shows the new
committed state closes it as well. A read of another decoder's ``BUSY``, or one
carried out in cycle a or earlier, closes nothing. Every other request of the
host, including one sent while the command runs and one sent long before that
still waits in the ingress buffer, may be decoded with the old or the new
state, and which one is free. Either way a request is decoded with one whole
state, never with fields of both. The host's requests are decoded one at a time
in the order it sent them, and the decode changes once per command, so the
switch is monotonic. Once a request is decoded with the new state, every later
request of that host is too.

Only a commit or an uncommit that is carried out changes the decode. A lock
done at once changes ``LOCKED`` and nothing else, and a refused command or an
action of none changes nothing, so none of them opens a window, and every
request is decoded with the state that stands. A commit with ``LOCK`` 1 is a
commit and has the window of one. A lock changes which uncommit is refused from
the cycle in which ``LOCKED`` reads 1, so every later ``CONTROL`` write finds
the decoder locked.

``DEC_STATUS[11:8]`` holds a code of ``dec_status_e``. Codes 1 to 8 are the
refusals of a commit, listed in their check order under Address decode.

========================================== ====== ====================================
Status                                     Code   Returned by
========================================== ====== ====================================
``DEC_ST_OK``                              0      a command that was carried out
``DEC_ST_ALIGN`` to ``DEC_ST_OVERLAP_DPA`` 1 to 8 a refused commit (see Address
                                                  decode)
``DEC_ST_LOCKED``                          9      an uncommit of a locked decoder
``DEC_ST_SHARED_BUSY``                     10     an uncommit over a shared extent
                                                  that is not FREE
========================================== ====== ====================================
