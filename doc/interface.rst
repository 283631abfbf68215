Nairn-DPI interface specification
=================================

Nairn-DPI sits inline between Ethernet MACs. Every frame taken on the
ingress stream is written to an on-chip packet buffer. TCP segments are
matched to a bidirectional flow whose context lives in DRAM behind an
on-chip write-back cache, are checked against the flow's TCP state, and have
their payload scanned by one signature DFA whose state is carried across the
segments of each flow direction. A frame leaves on the egress stream, to the
forward side or to the host, only after its verdict. Alerts leave on their own
stream. This document gives what is seen at the ports and registers, and the
rules a testbench needs to predict it.

Builds
------

Both builds have the same ports. The build is chosen at compile time (the
define ``NDP_SMALL`` selects the small build).

.. list-table::
   :header-rows: 1

   * - parameter
     - large
     - small
   * - line rate
     - 50 Gb/s
     - 10 Gb/s
   * - flows in DRAM (4 per bucket), largest ``BUCKET_LOG2``
     - 1M, 18
     - 256K, 16
   * - context cache entries (sets x 4 ways)
     - 4,096 (1,024 x 4)
     - 1,024 (256 x 4)
   * - misses in flight (MSHRs)
     - 32
     - 8
   * - parked miss descriptors
     - 128
     - 32
   * - scan engines / dual-port table copies
     - 20 / 10
     - 4 / 2
   * - packet buffer (256-byte cells)
     - 512 KB (2,048)
     - 128 KB (512)
   * - out-of-order pool cap (cells)
     - 512
     - 128
   * - out-of-order table (directions x segments)
     - 64 x 8
     - 16 x 8
   * - per-flow cap
     - 64 KB (256 cells)
     - 64 KB (256 cells)
   * - largest frame
     - 9,216 bytes
     - 9,216 bytes

Parameters of the formal proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The formal proofs run on the small build with some parameters reduced, so
that the solvers finish. Every parameter not named here keeps its small-build
value.

.. list-table::
   :header-rows: 1

   * - proof
     - parameters
   * - packet-buffer cells (``formal_pbuf_cells``)
     - 4 cells
   * - one engine per direction (``formal_disp_owner``)
     - 2 cells, 8 cache entries (16 tracked directions and 8
       pseudo-directions) of which jobs and fills name only entries 0 and 1,
       2 engines, 2 waiting directions per pseudo-direction, 32 flows,
       payload lengths below 4 bytes in a 3-bit length field, a quantum
       below 4 against a 5-bit byte count, and an idle stand-in for the
       out-of-order table
   * - arrival order per direction (``formal_disp_order``)
     - 4 cells, 8 cache entries (16 tracked directions and 8
       pseudo-directions), 2 engines, an out-of-order table of 2 directions
       x 2 segments, 2 waiting directions per pseudo-direction, payload
       lengths below 8 bytes and a quantum below 16
   * - release order of the out-of-order table (``formal_disp_ooo_order``)
     - none reduced: 16 directions of 8 segments
   * - pins of the context cache (``formal_flow_pins``)
     - none reduced: 256 sets of 4 ways, 8 MSHRs, 4 write-back slots
   * - miss bound (``formal_flow_miss_bound``)
     - none reduced: 8 MSHRs, 32 parked descriptors
   * - reach of the order bound (``formal_disp_reach``)
     - the same as ``formal_disp_order``
   * - reach of the owner bound (``formal_disp_owner_reach``)
     - the same as ``formal_disp_owner``

Clock, reset and enable
-----------------------

There is one clock, ``clk`` (400 MHz target), and one synchronous active-low
reset, ``rst_n``.

* ``rst_n`` is the ARESETn of every AXI interface of the block. While it is
  low no port accepts a transfer (every ready output is 0 while ``rst_n`` is
  low, and every valid output from the first rising edge of ``clk`` at which
  ``rst_n`` is low), and the far side
  of each interface (MACs, DRAM controller, control master) must
  reset its interface state with it, so no burst stays open across reset.
  One rising edge with ``rst_n`` low is a whole reset.
* Reset empties every queue, returns every buffer cell to the free list,
  invalidates the context cache without write-back and clears every
  register to its reset value. The generation and the loaded image are lost,
  so the image must be loaded again.
* DRAM contents survive reset. Software must run the table-clear command
  before enabling traffic again after a reset.
* The AXI4-Lite port accepts a transfer from the first cycle after reset.
* The ingress stream stays closed (``s_axis_rx_tready`` = 0) until
  ``CTRL.enable`` is set. Enable is sampled only between frames, so setting
  or clearing it never cuts a frame: a frame whose first beat was taken is
  always taken whole. Clearing enable stops ingress at the next frame
  boundary. Frames already inside the block go on to egress (the egress and
  alert streams drain while disabled).
* The hash key, the bucket count and the DRAM bases must only be changed
  while disabled and idle, followed by a table clear.
* The block is idle when ``FREE_CELLS`` reads the whole packet buffer
  (2,048 cells, small build 512). Held segments keep their cells while the
  block is disabled, because the aging sweep waits, so software sets
  ``TIMEOUT_HOLD`` to 0 once enable is clear. Every held direction then
  expires within one time tick and its segments are freed.

Ports
-----

.. list-table:: Ports of ``ndp_top`` (identical in both builds)
   :header-rows: 1

   * - port
     - width
     - description
   * - ``clk``, ``rst_n``
     - 1
     - clock, synchronous active-low reset
   * - ``s_axis_rx_*``
     - 512
     - ingress AXI4-Stream: tvalid, tready, tdata, tkeep, tlast, tuser[3:0]
   * - ``m_axis_tx_*``
     - 512
     - egress AXI4-Stream: tvalid, tready, tdata, tkeep, tlast, tdest[0:0], tuser[7:0]
   * - ``m_axis_alert_*``
     - 128
     - alert AXI4-Stream: tvalid, tready, tdata, tkeep (all ones), tlast
   * - ``s_axil_*``
     - 32
     - AXI4-Lite slave, 16-bit byte address (awprot and arprot are ignored)
   * - ``m_axi_*``
     - 512
     - AXI4 master, 40-bit address, 6-bit ID, INCR bursts of 64-byte beats
   * - ``irq``
     - 1
     - level, the OR of the bits set in both ``INT_STATUS`` and ``INT_MASK``
       (a 1 in ``INT_MASK`` enables its source)

Stream byte order follows AXI4-Stream: byte 0 of a beat is ``tdata[7:0]``.
``tkeep`` is all ones on every beat but the last, whose ones are contiguous
from byte 0.

.. list-table:: Stream sideband fields
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ingress ``tuser[0]``
     - 1
     - MAC error, valid with ``tlast``
   * - ingress ``tuser[3:1]``
     - 3
     - ingress port
   * - egress ``tdest``
     - 1
     - 0 forward, 1 host exception
   * - egress ``tuser[4:0]``
     - 5
     - reason code (0 on forwarded frames)
   * - egress ``tuser[7:5]``
     - 3
     - port: the egress port for forwarded frames (the ingress port XOR 1,
       so ports 0-1, 2-3, 4-5 and 6-7 are inline pairs), the ingress port for
       host frames

Frames leave exactly as they were received, padding included. The RSTs
that ndp_act builds for reset verdicts are the only frames of its own on the
egress stream (see RST generation).

The AXI4 master uses ID bit 5 to separate clients: 0 for the flow table
(bits 4:0 name the MSHR of a read or the write-back slot of a write), 1 for
the image loader (ID 6'h20 only, so its reads return in order). Reads and
writes to different addresses are not ordered by the block; it never keeps
a read and a write to the same bucket or record in flight at once. One beat
of the end table holds the ends of eight flows, so a read of one flow's
ends can be in flight together with writes of other flows' ends to the same
beat. Each such write strobes only its own flow's 8 bytes. The two
clients take turns on the read address channel, except while scanning is
paused for a table swap, when the loader's bursts go first and flow-table
reads are issued whenever the loader has none.

Reason codes
------------

Every frame that is not forwarded has one reason. Each reason has a drop
counter and a host counter. Where the action column offers drop or host,
``CLASS_HOST`` bit *r* chooses (1 host, 0 drop).

.. list-table::
   :header-rows: 1

   * - code
     - name
     - class
     - detected in
     - action
   * - 0
     - ``NONE``
     - forwarded
     - 
     - forward
   * - 1
     - ``MAC_ERROR``
     - MAC error, or frame over 9,216 bytes
     - ndp_parse
     - drop or host
   * - 2
     - ``SHORT``
     - short or malformed frame
     - ndp_parse
     - drop or host
   * - 3
     - ``IP_CSUM``
     - bad IPv4 header checksum
     - ndp_parse
     - drop or host
   * - 4
     - ``TCP_CSUM``
     - bad TCP checksum
     - ndp_parse
     - drop or host
   * - 5
     - ``TTL``
     - TTL or hop limit below ``TTL_FLOOR``
     - ndp_parse
     - drop or host
   * - 6
     - ``FRAGMENT``
     - IP fragment
     - ndp_parse
     - host (``CLASS_HOST`` bit should be set)
   * - 7
     - ``DEEP_HDR``
     - headers past 256 bytes, a fifth IPv6 extension header or a ninth
       Destination option
     - ndp_parse
     - host (``CLASS_HOST`` bit should be set)
   * - 8
     - ``NON_IP``
     - not IPv4 or IPv6
     - ndp_parse
     - forward unchanged (bypass)
   * - 9
     - ``NON_TCP``
     - IP but not TCP
     - ndp_parse
     - forward unchanged (bypass)
   * - 10
     - ``MIDSTREAM``
     - unknown flow without SYN (policy drop or host)
     - ndp_flow
     - drop or host
   * - 11
     - ``TABLE_FULL``
     - bucket full, fail closed
     - ndp_flow
     - drop or host
   * - 12
     - ``SYN_EST``
     - SYN on an established flow
     - ndp_tcp
     - drop or host
   * - 13
     - ``RST_INEXACT``
     - RST not at the next expected sequence
     - ndp_tcp
     - drop or host
   * - 14
     - ``OUT_WINDOW``
     - sequence beyond the window, or ACK beyond the peer's N
     - ndp_tcp
     - drop or host
   * - 15
     - ``OVERLAP``
     - unverifiable overlap, or overlap with a held segment
     - ndp_tcp, ndp_scan, ndp_disp
     - drop or host
   * - 16
     - ``CLOSED``
     - segment of a closed flow, or held segment freed by a close
     - ndp_tcp, ndp_disp
     - drop
   * - 17
     - ``FLOW_CAP``
     - per-flow cap
     - ndp_tcp
     - drop
   * - 18
     - ``OOO_TABLE``
     - out-of-order table full, or hold timeout
     - ndp_tcp, ndp_disp
     - drop
   * - 19
     - ``OOO_POOL``
     - out-of-order pool full
     - ndp_disp
     - drop
   * - 20
     - ``RULE``
     - rule action drop, block or reset on this packet
     - ndp_scan
     - drop
   * - 21
     - ``BLOCKED``
     - packet at or past its direction's block point
     - ndp_scan
     - drop
   * - 22
     - ``RESET_FLOW``
     - later packet of a flow reset by a rule
     - ndp_act
     - drop
   * - 23
     - ``NO_IMAGE``
     - segment with payload decided while scanning is halted
     - ndp_scan
     - drop

Reasons 16 to 23 are always dropped, whatever their ``CLASS_HOST`` bit.
``CLASS_HOST`` has no bit for reason 23.

Frame decoding
--------------

Each frame is decoded from its first 256 bytes. The checks below are made in
this order and the first that applies gives the frame's class.

#. ``MAC_ERROR``: ``tuser[0]`` set on the last beat, or the frame is longer
   than 9,216 bytes (beats past 9,216 bytes are discarded).
#. ``SHORT``: the frame ends before the end of the Ethernet header and its
   tags, of the IP header (IPv4 IHL x 4; IPv6 40 bytes and each extension
   header) or of the TCP header (data offset x 4); the IP end lies past the
   frame; IPv4 version not 4, IHL below 5 or total length below IHL x 4;
   IPv6 version not 6; TCP data offset below 5; the TCP header ends past
   the IP end; a Routing header that must name the final destination
   holds no whole address; or the options read from the walked Destination
   Options header are malformed (see Endpoint addresses).
#. ``NON_IP``: the ethertype after at most two VLAN tags (TPID 0x8100 or
   0x88A8) is neither 0x0800 nor 0x86DD. A third tag makes a frame non-IP.
#. ``IP_CSUM``: the IPv4 header checksum is wrong.
#. ``DEEP_HDR``: the TCP header with its options does not end within the
   first 256 bytes, an IPv6 packet has a fifth extension header before
   its upper-layer header, or the walked Destination Options header has a
   ninth option (see Endpoint addresses).
#. ``FRAGMENT``: IPv4 with MF set or a non-zero fragment offset, or IPv6 with
   a Fragment header (44).
#. ``NON_TCP``: the upper-layer protocol is not 6. IPv6 walks Hop-by-hop
   (0), Routing (43) and Destination options (60) headers of
   (length + 1) x 8 bytes and AH (51) of (length + 2) x 4 bytes. ESP (50),
   No-next-header (59) and every other value end the walk as non-TCP.
#. ``TTL``: IPv4 TTL or IPv6 hop limit below ``TTL_FLOOR``.
#. ``TCP_CSUM``: the TCP checksum over the pseudo-header and the segment up
   to the IP end is wrong. The IPv6 pseudo-header uses the upper-layer length
   (IP end minus the TCP header offset) and the two endpoint addresses in
   place of the Source and Destination fields (RFC 8200, section 8.1).
#. Otherwise the frame is a TCP segment and goes to the flow lookup.

The IP total length (IPv4 total length, IPv6 payload length + 40) sets the
end of the packet. Bytes between it and the end of the frame are padding:
they are neither summed nor scanned but are forwarded as received. The
payload is the bytes from the end of the TCP header to the IP end.

TCP options are walked in the first 40 option bytes: MSS (kind 2, length 4),
window scale (3, 3), SACK-permitted (4, 2) and timestamps (8, 10). Kind 0
ends the list, kind 1 is one byte of padding, other kinds are skipped by
their length. A malformed option (length below 2 or past the header) ends the
walk without error. A window scale above 14 is taken as 14.

Some cases in detail:

* A frame with a third VLAN tag is non-IP. Its L2 header counts as 22 bytes
  for the short check.
* An IPv6 extension header that reaches past byte 256 is ``DEEP_HDR``, and so
  is a Fragment header in fifth place (deep comes before fragment).
* The TCP header checks of ``SHORT`` and ``DEEP_HDR``, and the checks of the
  Destination options, apply only to TCP packets that are not fragments.
* When a TCP option appears twice, the last copy counts.
* A frame longer than 9,216 bytes keeps only its first 9,216 bytes, which
  are dropped or sent to the host as ``MAC_ERROR``.

Endpoint addresses
~~~~~~~~~~~~~~~~~~

A TCP segment is sent from its source endpoint address to its destination
endpoint address. These two take the place of the Source and Destination
fields in the IPv6 pseudo-header and in the canonical key. For IPv4 they are
the Source and Destination fields.

The destination endpoint of an IPv6 segment is its final destination. That
is the Destination field, unless the first Routing header of the walk has
Segments Left above 0 and one of these types:

* type 0: the last address of the list, address *n* of a header with Hdr
  Ext Len 2\ *n*
* type 2: its one address
* type 4 (segment routing header, RFC 8754): Segment List[0]

Later Routing headers and other types are not read. A header of type 0, 2
or 4 with Segments Left above 0 that holds no whole address (Hdr Ext Len
below 2, odd for type 0, other than 2 for type 2) makes the frame
``SHORT``. A Routing header is read only when it ends within the first 256
bytes, so one that reaches past byte 256 is ``DEEP_HDR`` whatever its
fields.

The source endpoint of an IPv6 segment is its Source field, unless the
walked Destination Options header holds a Home Address option (type 201,
RFC 6275, section 6.3). Then it is the option's address. The walked header
is the last Destination Options header of the walk that no Routing header
follows, so a Home Address option before a Routing header is not used.
Earlier Destination Options headers are not read.

The options of the walked header are read in order from its third byte, at
most eight of them. Pad1 (type 0) is one byte and every other option is
type, length and data. In a TCP segment that is not a fragment:

* a Home Address option whose Opt Data Len is not 16, a second Home Address
  option, or an option that runs past the end of the header makes the frame
  ``SHORT``;
* a ninth option, one that starts before the end of the header, makes the
  frame ``DEEP_HDR``.

Only the eight options read count for ``SHORT``. The options change the class
of no other frame.

Canonical key
~~~~~~~~~~~~~

The canonical key is the pair of endpoints (endpoint address, port). IPv4
addresses use the IPv4-mapped form (bits [47:32] = 16'hffff). The lower
endpoint, comparing the 144-bit value {address, port} unsigned, comes first:

.. list-table:: Canonical key (288 bits)
   :header-rows: 1

   * - bits
     - field
   * - [287:160]
     - ``addr_lo``, first address byte in [287:280]
   * - [159:32]
     - ``addr_hi``
   * - [31:16]
     - ``port_lo``
   * - [15:0]
     - ``port_hi``

The direction bit of a segment is 0 when it was sent by the lower endpoint
and 1 otherwise. A flow direction is (flow, direction bit).

Flow table
----------

Hash and buckets
~~~~~~~~~~~~~~~~

The bucket of a flow is the low ``BUCKET_LOG2`` bits of a 32-bit Toeplitz
hash of its canonical key. The key is hashed as 36 bytes in the order
``addr_lo`` (first byte first), ``addr_hi``, ``port_lo`` and ``port_hi``
(big-endian). The 320-bit hash key comes from ``HASH_KEY[0..9]``, key byte 0
being ``HASH_KEY[0][31:24]``. For input bit *i* (bit 0 is the most
significant bit of byte 0) that is set, the hash is XORed with hash key bits
*i* to *i* + 31 counted from the most significant bit. The hash is symmetric
because the key is canonical. The flow id of way *w* of bucket *b* is
4 *b* + *w*, and the cache set of a bucket is its low bits
(``b mod sets``), so all cached ways of one bucket share one set.

DRAM layout
~~~~~~~~~~~

Bucket *b* is 128 bytes at ``BUCKET_BASE`` + 128 *b* and holds four 32-byte
tags. Tag *w* is at byte 32 *w* of the bucket, that is bits
[256 (*w* mod 2) + 255 : 256 (*w* mod 2)] of beat *w* / 2. A tag of all
zeros is a free way.

.. list-table:: Bucket tag (256 bits)
   :header-rows: 1

   * - bits
     - field
   * - [1:0]
     - state: 0 free, 1 SYN-only, 2 established, 3 closed
   * - [2]
     - age mark (see Aging sweep)
   * - [18:3]
     - last seen (time ticks)
   * - [255:19]
     - key[236:0]

Record *f* is 128 bytes at ``RECORD_BASE`` + 128 *f*, beat 0 holding
record bits [511:0] and beat 1 bits [1023:512]. A flow matches a DRAM way
when the tag state is not free, the tag key equals key[236:0] and the
record's key rest equals key[287:237]. For IPv4 flows the key rest is zero.

.. list-table:: Flow record (1,024 bits). TCP part of direction *d* at 261 *d*, scan part of direction *d* at 522 + 213 *d*
   :header-rows: 1

   * - bits (relative)
     - field
     - owner
   * - TCP +[31:0]
     - ``nxt``: next expected sequence N
     - ndp_tcp
   * - TCP +[63:32]
     - ``wre``: window right edge W for this direction's data
     - ndp_tcp
   * - TCP +[67:64]
     - ``wscale``: shift this direction advertised
     - ndp_tcp
   * - TCP +[68]
     - ``wscale_ok``: scaling negotiated (or option seen on the SYN)
     - ndp_tcp
   * - TCP +[69]
     - ``ack_seen``: this direction's SYN was acknowledged, W is valid
     - ndp_tcp
   * - TCP +[70]
     - ``syn_seen``: direction synchronized, N is valid
     - ndp_tcp
   * - TCP +[71]
     - ``fin_seen``
     - ndp_tcp
   * - TCP +[74:72]
     - ingress port of this direction
     - ndp_tcp
   * - TCP +[106:75] + 32 *r*
     - record *r* start sequence (*r* = 0..3)
     - ndp_tcp
   * - TCP +[216:203] + 14 *r*
     - record *r* length, 0 = free slot
     - ndp_tcp
   * - TCP +[259]
     - ``fin_acked``
     - ndp_tcp
   * - TCP +[260]
     - ``scan_reset``: the next job resets the scan part
     - ndp_tcp
   * - scan +[0]
     - blocked
     - engine
   * - scan +[32:1]
     - point: while not blocked {restarted [20], generation [19:12], DFA
       state [11:0]}, while blocked the block point sequence
     - engine
   * - scan +[33] + 45 *r*
     - record *r* current-generation bit
     - engine
   * - scan +[45:34] + 45 *r*
     - record *r* DFA state at its start
     - engine
   * - scan +[77:46] + 45 *r*
     - record *r* CRC-32C
     - engine
   * - [998:948]
     - key rest, key[287:237]
     - ndp_flow
   * - [1000:999]
     - end code of direction 0 (see below)
     - ndp_flow
   * - [1002:1001]
     - end code of direction 1
     - ndp_flow
   * - [1023:1003]
     - reserved, zero
     - 

Records start at absolute sequence numbers, so a record stays valid until an
ACK retires it however far N moves on. This replaces the plan's 16-bit
offsets below N and is why the bucket tags are 32 bytes (see the design
review).

The end codes say where a fill finds each direction's segment end (see
Reset state of a flow). The end table entry of flow *f* is 8 bytes at
``END_BASE`` + 8 *f*, bits [31:0] holding the end of direction 0 and
[63:32] that of direction 1. It is read as the 64-byte beat that holds it,
and written as that beat with byte strobes on bytes 8 (*f* mod 8) to
8 (*f* mod 8) + 7 alone. Software reserves 32 x 2^\ ``BUCKET_LOG2`` bytes
for the table. Nothing clears it, and an entry is read only for a record
with a code 2, by a miss of its flow whose record read matched.

.. list-table:: End codes
   :header-rows: 1

   * - code
     - end loaded by a fill
     - written when the direction's end is
   * - 0
     - N, valid while ``syn_seen`` is set
     - valid and equal to N with ``syn_seen`` set, or not valid with
       ``syn_seen`` clear
   * - 1
     - none (not valid)
     - not valid with ``syn_seen`` set
   * - 2
     - the end table entry's end, valid
     - valid in any other case
   * - 3
     - none, as code 1
     - never written

Context cache
~~~~~~~~~~~~~

The cache is 4-way set associative. On-chip tags hold the full key, so a hit
needs no DRAM access. A cache entry is (set, way). Each entry has a pin
count (packets between their lookup and their last use of the context) and a
cell count (cells of accepted packets whose verdict has not been taken). A
frame's cells leave the count at its verdict, not at its egress.

* A packet whose flow is cached (a hit) waits on no miss, except during a
  walk of the overflow list (below).
* A miss takes the bucket's MSHR (one per bucket). Later packets of uncached
  flows of that bucket park behind it (join it) in arrival order, whether or
  not the overflow list holds packets. When the parked descriptor store is
  full the lookup stalls.
* A miss whose bucket has no MSHR parks on the overflow list while the list
  holds packets or when no MSHR is free, and opens a free MSHR only while
  the list is empty. Once an MSHR is free, no MSHR replays its packets and
  no install is in the set pipeline, the list is walked in arrival order (an
  MSHR that waits for a pin release does not hold the walk back). New
  lookups are retried during the walk, and no install starts while a walk
  is due or running. Each packet of the walk is a hit, joins its bucket's
  MSHR, opens a free MSHR or is parked again for the next walk, which keeps
  their order. Once a walk has parked a packet again, no later packet of
  that walk opens an MSHR.
* Outside a walk no bucket therefore has both an MSHR and a packet on the
  overflow list. A packet that joins an MSHR has no older packet of its
  flow on the list, and a flow with a packet on the list is not cached: only
  its bucket's MSHR can install it, and only a walk, visiting the list in
  order, can open that MSHR. A new lookup that is already in the set
  pipeline when a walk starts is decided before the walk's first packet, and
  if it parks on the list it is visited by that walk.
* A retried new lookup (during a walk, while its bucket's MSHR replays, or
  while the parked descriptor store is full) goes round the set pipeline
  again and keeps its order against the new lookups behind it. Only its
  final pass takes a pin, counts a hit or a miss, and changes the LRU, the
  last-seen time or the age mark.
* The MSHR reads the bucket once every write-back of that bucket, queued or
  in flight, has its responses, overlays the cached ways (the on-chip copy
  is authoritative), reads the record of a tag match, then the flow's end
  table beat when the record has a code 2, and installs the flow in an
  unpinned way of the set (invalid first, then SYN-only, then the way that
  the set's tree pseudo-LRU names). The tree is followed over the ways that
  may be chosen, so where the older half or way is blocked the choice goes
  to its sibling. The waiting packets of that flow then replay in arrival
  order ahead of any newer packet of the flow.
* An install that evicts a valid way asks ndp_act for the victim's segment
  ends and sends the fill notice of the new flow only after the answer is
  in. The answer holds both ends with their valid bits and whether an end
  update changed them since the entry's fill. The victim is written back
  when it is dirty or its ends changed, with the end codes that its ends
  and its record give, and the end table entry of the flow is written too
  when a code is 2. An entry is dirty after a TCP write of its TCP part or
  state, a scan-part store, or an install of a new flow, a pickup or a
  merge. A victim that is neither leaves the cache without a write.
* Miss bound. When the last read beat of a miss is taken in cycle *t* (the
  end table beat when its record has a code 2, else the last beat of its
  matching record read) and *N* packets are parked on its MSHR, the MSHR
  asks for its
  install in cycle *t* + 3, the *N* packets enter the set pipeline one a
  cycle in cycles *t* + 6 to *t* + 5 + *N*, and the MSHR is free in cycle
  *t* + 8 + *N*. This holds while the set pipeline serves the MSHR file
  whenever it asks and the table has no error. Every cycle in which the set
  pipeline serves a TCP write, a pin release, a new lookup that has waited
  three cycles (see Access budget), another MSHR or the overflow list, or the
  record store has no room, adds one cycle. An install that
  finds every way of its set pinned waits for a pin release in that set and
  asks again, and its three cycles in the set pipeline and the wait are
  added. An install that evicts a valid way holds its fill notice, and the
  lookups queued behind it in the record store, until ndp_act's answer is
  in. When ndp_act takes the query at once and answers *L* cycles later,
  that is *L* + 1 cycles longer than a fill into a free way, and the
  cycles in which the record store then has no room count as above.
* A miss that opens the MSHR of its bucket while its flow's record waits in
  the write-back buffer takes the record from there (a merge). It reads
  nothing from DRAM, installs the flow at its old way with the buffered
  state, last-seen time, age mark and segment ends (decoded as a fill from
  DRAM would decode them), and marks the entry dirty. The buffered write, if
  any, still goes out, and a dirty entry whose way still has a write in the
  buffer is not chosen as a victim until that write has its responses. A
  victim stays in the buffer until every response of its writes is in, or,
  when it is not written, until its record has been read out of the
  cache.
  Packets of other flows parked behind a merge are resolved afterwards from
  a new bucket read.
* A SYN (SYN set, ACK clear) of an unknown flow takes a free way of its
  bucket, else the oldest SYN-only way held in DRAM alone (not cached and
  not being written back), whose flow is lost. Only SYN-only ways held in
  DRAM alone count towards a bucket's limit of two, and a cached SYN-only
  way does not. With two already, the SYN takes the older. Among SYN-only
  ways with the same last-seen time the highest-numbered is the oldest. A
  cached SYN-only flow is never taken over; it is the cache's first victim
  instead. A
  bucket with no free and no SYN-only way is full: with ``POLICY.fail_closed``
  = 0 the packet is untracked (scanned from the start state on one of
  eight pseudo-directions chosen by the bucket's low bits,
  and forwarded on its verdict), else it takes reason ``TABLE_FULL``.
* A non-SYN segment of an unknown flow follows ``POLICY.midstream``: pick
  up (the flow takes a way as a SYN does and is installed as established
  with a flagged restart, and its direction is synchronized from this
  segment), or reason ``MIDSTREAM``.
* A new flow's record starts with a zero TCP part and both scan parts at
  the start state of the current generation.
* The table-clear command writes every bucket of the current
  ``BUCKET_LOG2`` with zeros and invalidates the cache without write-back. It
  must only be issued while disabled and idle.
* An error response (SLVERR or DECERR) on any flow-table read or write is a
  table error. Each read burst with an error beat and each write response
  with an error counts once. A table error sets ``STATUS.table_error`` and
  ``INT_STATUS.table_error``, and from then on until the next table clear
  the block treats every lookup that misses the cache as a full table
  (``POLICY.fail_closed`` decides between untracked and ``TABLE_FULL``).
  This covers every packet parked on the failed read and every packet whose
  miss took its last read beat (the end table beat when its record has a
  code 2) less than two cycles before the error beat, while a miss that
  took it two or more cycles before installs as usual. During an error a
  miss still joins its bucket's MSHR and takes the outcome that MSHR gives
  its flow (a replay after its install, else the full-table outcome), and a
  miss of a bucket without an MSHR still parks on the list while it holds
  packets and takes the full-table outcome when a walk visits it.
  Cached flows go on, and no DRAM way is
  read again, so a way whose write-back failed never resumes without a
  flagged restart. The error ends when the table clear has finished (when
  ``STATUS.clear_busy`` falls), so misses during the clear take the full
  table outcome too. An error on one of the clear's own writes keeps it set.
* Packets of a flow keep their order when it moves from untracked to
  tracked. A flow can have untracked packets only while it has no cache
  entry, so only a freshly installed entry is held back. While an entry is
  fresh, a tracked packet of it that finds no other packet of its flow
  direction waiting for an engine is not given to an engine until every
  untracked packet queued before it on its bucket's pseudo-direction (bucket
  bits [2:0]) has its verdict. A packet of an entry that is not fresh never
  waits for untracked packets. A tracked packet queued behind another packet
  of its direction follows that packet, and untracked packets queued after a
  tracked packet never delay it.
* The dispatcher keeps one fresh bit per cache entry. Every install sets it:
  a new flow, a pickup, a refill from DRAM and a merge from the write-back
  buffer. The install is reported by entry index whether or not the
  installing packet becomes a job (a SYN-ACK that picks up a flow and is
  dropped as ``SYN_EST`` still sets the bit), and the report reaches the
  dispatcher before the entry's first job. The bit clears when a waiting
  packet of either direction of the entry is released, or when a packet of
  the entry arrives while no untracked packet of its pseudo-direction is
  undecided. A packet's place in the wait is taken at its own arrival and
  held only while it waits.

Aging sweep
~~~~~~~~~~~

The aging sweep visits the buckets in order, 0 to 2^\ ``BUCKET_LOG2`` - 1,
then wraps to 0. The next visit is requested ``SWEEP_INTERVAL`` cycles after
the previous one took its MSHR. With ``SWEEP_INTERVAL`` = 0 the sweep stops,
and it also waits while ``CTRL.enable`` is 0, during a table clear and while
a table error is set. The sweep keeps its position while it waits and
starts from bucket 0 after reset. A pass is the visits from bucket 0 to the
last bucket, and it ends in the cycle in which its last visit takes its
MSHR.

* A visit takes the bucket's MSHR as a miss does. While the bucket already
  has an MSHR, no MSHR is free or misses wait for one, the visit asks again
  later, so it is ordered against the misses and write-backs of its bucket.
* The visit reads the bucket once no write-back of it is queued or in
  flight. A way is idle when (``now`` - last seen) mod 2^16 is greater than
  the timeout of its state (``TIMEOUT_SYN`` for SYN-only, ``TIMEOUT_EST``
  for established and ``TIMEOUT_CLOSED`` for closed ways), or when the visit
  belongs to a marking pass and the way carries the age mark. Free ways are
  skipped.
* A way held in DRAM alone is judged by its DRAM tag. A cached way is
  judged by its on-chip state, last-seen time and age mark, pinned or not.
  An idle cached way is retired only while no packet pins it, in which case
  its cache entry is invalidated without write-back. A way that was cached
  when the bucket was read and has been evicted since is skipped.
* An idle cached way that is pinned is not retired. The visit sends a
  hold-free request naming its cache entry to the out-of-order table
  instead (see Held segments), one request for each such way and at most
  one a cycle. A later visit retires the way by the usual rule once nothing
  pins it.
* The last-seen time of a cached way is the DRAM tag's on a fill from DRAM,
  the buffered tag's on a merge, ``now`` for a new flow, and ``now`` again at
  every hit.
* Retiring a way writes its tag as zero (free), one 64-byte write whose
  byte strobes cover that tag alone, and leaves its record as it was. Each
  retired way pulses ``aged_evt`` (counter 58).
* Misses to the bucket that arrive during a visit park behind its MSHR.
  When the visit ends they replay and are resolved from a new bucket read,
  which waits for the visit's tag writes.

The modulo rule alone misses a dead flow whose idle time wraps past 2^16
between two visits, and it never retires one at a timeout of 16'hFFFF. The
age mark closes that gap, so that every idle way is retired whatever the
values of the timeouts, ``SWEEP_INTERVAL`` (other than 0),
``TIME_PRESCALE`` and ``BUCKET_LOG2``.

* The first pass after reset is a marking pass. The sweep counts time ticks
  from the end of the pass that follows a marking pass, and the first pass
  that starts with at least 2^16 ticks counted is the next marking pass.
  Marking passes therefore start at least 2^16 ticks and two passes apart,
  and at most 2^16 ticks and three passes apart. Between them the sweep
  judges by the modulo rule alone and marks nothing.
* A marking pass sets the age mark of every way that it judges and does
  not find idle. A cached way is marked on chip, pinned or not. A way held
  in DRAM alone is marked by one 64-byte write whose byte strobes cover
  byte 0 of its tag alone (state, age mark and last seen [4:0], as read,
  with the mark set).
  A way that already carries the mark is not written.
* The age mark is cleared wherever the last-seen time is set to ``now`` (a
  new flow, every hit and the replay of a packet after its fill or merge),
  and it goes with the last-seen time on a fill from DRAM, a merge and a
  write-back. A new flow's tag and a table clear leave it clear. A table
  clear writes its first bucket only once every write-back and sweep tag
  write already issued has its response, so none of them can land after
  the clear's own write of its bucket (review row D51).
* A mark found by a later marking pass was set at least 2^16 ticks before,
  by a pass that judged the way after its last packet, so the way has been
  idle longer than any timeout. A way that sees no packet after time *t* is
  therefore retired at the latest by the second marking pass that judges it
  after *t*, and earlier by the modulo rule where its timeout plus the time
  between two visits stays under 2^16 ticks.
* A way that sees no packet after time *t* and whose only pins are held
  segments has them freed at the first visit that finds it idle. It is
  retired at the first visit that finds it idle after they have all left.
  Where its timeout plus two visit intervals of its bucket stays under 2^16
  ticks, every visit after *t* plus the timeout finds it idle. By the mark
  alone it is retired by the third marking pass that judges it after *t*
  (marked by the first, freed by the second, retired by the third), at most
  three times (2^16 ticks + 3 passes) after *t*.
* The tag writes of a visit, retirements and marks, go out one way at a
  time, each waiting for a free write-back slot. A mark write is not
  counted.

TCP classes
-----------

ndp_tcp reads and writes the TCP part of the cached record once per segment.
Below, *d* is the segment's direction and *o* the other; N, W, and the flags
are per direction; comparisons are modulo 2^32. The payload starts at
sequence seq + SYN. A segment that is dropped or sent to the host changes no
flow state. The rules apply in this order.

#. Closed flow. A SYN without ACK is a new connection when its packet holds
   the entry's only pin: both TCP parts are cleared, both directions'
   ``scan_reset`` set, the state becomes SYN-only, and rule 3 applies. Any
   other segment: ``CLOSED``.
#. RST. Honoured when *d* is synchronized and seq = N[d], or when *d* is not
   synchronized, ACK is set and ack = N[o]. An honoured RST closes the flow
   when it is classed, and its ACK, window and FIN are not processed. An RST
   with N[d] < seq <= W[d] (or W[d] not valid) is out of order (held). Any
   other RST:
   ``RST_INEXACT``.

   An honoured RST without data is forwarded unscanned. The payload of an
   honoured RST is in-order data: its job is scanned before its verdict,
   from its direction's DFA state as for any in-order segment of the
   direction (a new connection's reset scan part or a flagged restart
   included), and the verdict decides the packet as follows.

   * No match, or alert matches only: the RST is forwarded and raises its
     match alerts.
   * A drop match: the RST is dropped with ``RULE`` and two RSTs are sent
     (see RST generation).
   * A block match: the RST is dropped with ``RULE``, its direction is
     blocked at the block point and two RSTs are sent.
   * A reset match: the RST is dropped with ``RULE`` and the flow is reset
     as by any reset verdict (the reset-flow command and two RSTs).
   * A blocked direction: ``BLOCKED``, as for any job with payload (see
     Engines and verdicts), and two RSTs are sent.
   * Scanning halted: ``NO_IMAGE``, which resets the flow as a reset match
     does.

   A forwarded honoured RST, with or without data, is followed by two RSTs
   when its direction's end is valid and differs from its sequence number,
   because its receiver then still expects the end and may not take it.

   The flow closes in every case. ndp_tcp writes the flow state when it
   classes the RST, ahead of the scan, in the same way as it moves N for an
   in-order segment that a rule then drops. Later segments of the flow take
   ``CLOSED`` (or ``RESET_FLOW`` after a reset verdict), and the held
   segments of both directions are freed with ``CLOSED``. The data of an
   RST takes no record slot and does not move N[d], and neither W[d] nor
   the per-flow cap is checked against it.
#. SYN.

   * The first SYN of a flow synchronizes *d*: N[d] = seq + 1 + len (+1 with
     FIN), its port and window scale are kept, and W[d] is not yet valid.
   * A SYN-ACK from the unsynchronized direction must acknowledge N[o], else
     ``OUT_WINDOW``. It synchronizes *d* the same way and gives W[o] = ack +
     window (unscaled). Window scaling is on for the flow only when both
     SYNs carried the option; otherwise both shifts are 0.
   * A SYN of a synchronized direction with seq + 1 = N[d], no data and no
     FIN is a retransmitted SYN and is forwarded with no state change.
   * Data on a SYN or SYN-ACK is in order: it is scanned and takes a record
     slot like any in-order data.
   * Every other SYN: ``SYN_EST``.

#. A direction that is not synchronized in an established (picked-up) flow
   is synchronized from its first segment (N[d] = seq). In a SYN-only flow a
   non-SYN segment of an unsynchronized direction is ``OUT_WINDOW``.
#. ACK check. With ACK set and *o* synchronized, ack must not be beyond N[o],
   else ``OUT_WINDOW``.
#. Sequence, with end = seq + len.

   * seq = N[d]: in order. When W[d] is valid, end must not pass W[d], else
     ``OUT_WINDOW``. When the segment carries data or FIN, the entry's cell
     count plus the frame's cells must not exceed 256, else ``FLOW_CAP``. N[d]
     advances to end (+1 with FIN). A data segment takes the lowest free
     record slot, if any, with its start and length.
   * A pure ACK (no data, no FIN) with seq != N[d]: forwarded with no
     sequence change when seq is not beyond W[d] (or W[d] is not valid), else
     ``OUT_WINDOW``. Pure ACKs are never held.
   * N[d] < seq with data or FIN, and end within W[d] (or W[d] not valid):
     out of order, held until the gap fills (see Held segments).
   * seq < N[d] with data: a verifiable retransmission when it starts at a
     record's start, covers back-to-back records and ends at a record's end
     no later than N[d]. It is rescanned (see Scanning) and changes no TCP
     state, its ACK and FIN included. Any other segment with data below N,
     or with data below and past N, is ``OVERLAP``.
   * A FIN without data at seq + 1 = N[d] after this direction's FIN is a
     retransmitted FIN, forwarded with no state change.
   * Otherwise ``OUT_WINDOW``.

   The cell count checked against the per-flow cap is the count ndp_flow read
   at the segment's lookup plus the cells of every TCP write of the entry
   that ndp_tcp made ahead of the segment and that read did not see, each
   counted once. ndp_flow returns with each lookup the number of TCP writes
   it had applied (modulo 16), and ndp_tcp numbers its own writes in the
   same order. At most ten writes fall between the read and the check, and
   ndp_tcp keeps its last ten writes for this. Verdicts taken in between are
   not subtracted, so the count can only be high by their cells.

#. ACK processing, for accepted segments only (never for a retransmission)
   and only when *o* is synchronized: W[o] = ack + (window << shift of *d*),
   *o*'s SYN becomes acknowledged, every record of *o* that ends at or before
   ack is retired, and *o*'s FIN is acknowledged when ack = N[o] after a
   FIN. Otherwise the ACK is not processed and W[o] stays not valid.
#. State. SYN-only becomes established when both SYNs are acknowledged. A
   flow closes when both FINs are acknowledged, or when an honoured RST is
   classed, whatever the RST's verdict.

Zero-payload segments that are forwarded still pass through their
direction's queue, so they keep their order with the data.

Held segments
-------------

A segment that rule 2 or rule 6 finds out of order is held in the
out-of-order table of ndp_disp until the gap before it fills. These are data
and FIN segments with N[d] < seq whose end is within W[d], zero-length FIN
segments included, and RSTs with N[d] < seq <= W[d] (or W[d] not valid).
Pure ACKs are never
held. A held segment changes no flow state: its ACK, window, FIN and RST take
effect only when it is accepted after its release. It keeps the pin it took
at its lookup through the hold, its re-entry and its verdict. Its cells are
not in the entry's cell count while it is held, so the per-flow cap is
checked when it is accepted after its release, and its cells then join the
count and leave it together with the pin.

The table holds up to 64 flow directions (small build: 16) with up to 8
segments each, in registers. A direction is named by its cache entry and
direction bit, which identify one flow while its held segments pin the
entry. Each direction's segments are kept sorted by sequence. The span of a
held segment is [seq, seq + len + FIN), or [seq, seq + 1) for an RST
without data.

Taking a segment in
~~~~~~~~~~~~~~~~~~~

A segment to be held is checked in this order, and the first condition that
applies drops it:

.. list-table::
   :header-rows: 1

   * - condition
     - reason
   * - its direction is being freed (by a close or a timeout)
     - ``OOO_TABLE``
   * - its span overlaps the span of a segment held for its direction
     - ``OVERLAP``
   * - its direction holds nothing and all directions of the table are in use
     - ``OOO_TABLE``
   * - neither direction of its cache entry holds anything, and held
       segments already pin three ways of its cache set (review case P2)
     - ``OOO_TABLE``
   * - its direction holds 8 segments
     - ``OOO_TABLE``
   * - the cells held for both directions of its cache entry plus its own
       would pass 220 (the per-flow cap of 256 less the 36 cells of a largest
       frame)
     - ``OOO_TABLE``
   * - the cells of all held segments plus its own would pass the pool cap
       (512 cells, small build 128)
     - ``OOO_POOL``

The conditions are judged against the table as it stands in the cycle in
which the segment is decided. A direction whose last held segment has left
by then, released or freed, holds nothing and no longer takes a place in the
table or a way of its set. The outcome of a decision is written to the table
in the next cycle, and a job decided after it sees it.

Otherwise it is taken in and counted by counter 57. A dropped segment
releases its pin with no cells. ``OVERLAP`` follows ``CLASS_HOST`` bit 15,
the other two are always dropped. The overlap rule keeps one version of
every byte for the receiver: the first one held.

The entry cap keeps a gap filler and every segment it releases under the
per-flow cap, because held cells join the entry's cell count only as each
released segment is accepted. A sender with a 9,000-byte MSS (36 cells a
segment) therefore gets six segments held behind a gap, and the seventh is
dropped and sent again later in order.

Release
~~~~~~~

A job of a direction that moved N (an accepted in-order segment with data or
FIN, a released one included) is compared with that direction's list, using
the job's end (seq + len + FIN):

* Every held segment whose seq is before the job's end is covered by the
  job and freed with ``OVERLAP``, or ``RST_INEXACT`` for an RST, the reason
  its class would give it below N. These are exactly the held segments
  whose spans overlap the job, since every held segment starts at or after
  N. They were never forwarded, so the receiver gets one version of those
  bytes: the in-order one. A sender that coalesces its retransmission of a
  lost segment with the held segments behind it (review row D7) is served
  this way.
* The held segment whose seq equals the job's end, if any, is released.

Covered segments leave one a cycle like freed ones (see Close and timeout),
ahead of the release, and are counted as drops of their reason, which
follows ``CLASS_HOST``. At most one segment is released per job. The
released segment re-enters ndp_tcp through ndp_flow, by cache entry and
without a new pin, and is classed again by the TCP classes against
the context as written by every segment accepted before it:

* In order: accepted like any in-order segment, queued behind the segment
  that released it, and it releases the next head in turn. An RST at the
  end of the gap is honoured here and closes the flow, and its data, if
  any, is scanned and decides its packet as rule 2 of the TCP classes
  gives.
* Still beyond N: dropped with ``OOO_TABLE``. A segment is never held
  twice.
* Below N, because a later copy of the data was accepted first: a verifiable
  retransmission or ``OVERLAP``, by the usual rules.
* A flow closed meanwhile: ``CLOSED``, or ``RESET_FLOW`` when a rule reset
  the flow and the released segment was accepted before the reset-flow
  command reached ndp_tcp.

A released segment that is dropped releases nothing, so the segments behind
it stay held until a later job of the direction reaches the new head. A job
only marks its direction for release. Marked heads leave the table one at a
time, each once the previous released segment has been read back from the
packet table and taken by ndp_flow. An in-order job of the direction that
arrives while a marked head is still in the table covers that head, which is
then freed as covered, and the mark moves to the segment at the new
job's end, or is cleared when there is none. No head is released while a
job waits for its decision, so that wait adds to the release latency.

Close and timeout
~~~~~~~~~~~~~~~~~

* A segment whose acceptance closes the flow (an honoured RST, or the ACK of
  the second FIN) frees the held segments of both directions of its flow
  with reason ``CLOSED`` (review case C4), whatever its own verdict. A
  reset rule does the same when its reset-flow command reaches ndp_tcp, so
  every segment held before that is freed.
* Each direction keeps the time tick at which its first segment was taken
  in, renewed at every release from it. When the current tick minus that
  tick, modulo 2^16, is greater than ``TIMEOUT_HOLD``, every segment of the
  direction is freed with ``OOO_TABLE``. The reset value 16'hFFFF never
  expires. An expired direction is freed only while no job of its cache
  entry is being decided or written to the table, so a segment decided just
  before the expiry is freed with the others.
* The aging sweep sends a hold-free request for a cached way that it finds
  idle and pinned (see Aging sweep). The request names the cache entry,
  and the table treats it as an expiry of both directions of that entry:
  every segment they hold is freed with ``OOO_TABLE``, with the same wait
  while a job of the entry is being decided or written. A direction whose
  head is marked for release is freed once that head has left. A request
  for an entry that holds nothing does nothing.
* A request concerns the segments held for its entry in the cycle after its
  pulse. A job of the entry that is in the decision stage in that cycle or
  later cancels it for both directions, because the job's lookup hit the
  way. Segments already freed stay freed and the rest stay held. A job that
  meets a free started by the request waits one cycle, in which the free
  stops and no segment is freed, and is then decided against the table as
  it stands, so it is not dropped as a segment of a direction being freed.
  A closing job cancels nothing.

Freed segments leave one a cycle, release their pins with no cells and
return their buffer cells. They are counted as drops of their reason.

Scanning
--------

Image format
~~~~~~~~~~~~

The loader reads the image from ``IMAGE_BASE`` in 64-byte beats.

.. list-table::
   :header-rows: 1

   * - beats
     - content
   * - 0
     - header: [31:0] magic 32'h4E445046, [47:32] states (1..4,096), [55:48]
       classes (1..32), [71:56] rules (0..1,024), [83:72] start state, other
       bits zero
   * - 1..4
     - class map: byte *j* of beat *i* is the class of byte value 64 *i* + *j*
       (low 5 bits)
   * - 5..132
     - accept table: 16-bit entry of state *s* at bits [16 (*s* mod 32) + 15 :
       16 (*s* mod 32)] of beat 5 + *s* / 32; [9:0] first match-list index,
       [14:10] number of rules
   * - 133..164
     - match list: 16-bit entry *e* at bits [16 (*e* mod 32) + 15 : ...] of
       beat 133 + *e* / 32; [9:0] rule id, [11:10] action (0 alert, 1 drop,
       2 block, 3 reset)
   * - 165 + *s*
     - transition row of state *s*: the 16-bit entry of class *c* at bits
       [16 *c* + 15 : 16 *c*]; [11:0] next state, [15] next state accepting

The DFA is unanchored: the image builder makes it so. Each loaded image
advances the generation by one. A bad magic, a state count of 0 or above
4,096, or an AXI error response sets ``STATUS.load_error`` and stops the load.
Only the magic and the state count are checked. An image with a class count
of 0 or above 32, a rule count above 1,024, or a start state not below its
state count is forbidden.

Table swap
~~~~~~~~~~

An image may be loaded while traffic flows. Software writes ``IMAGE_BASE``
and then ``CMD`` bit 1. ``STATUS.load_busy`` stays set until the load ends,
which sets ``INT_STATUS.load_done`` (or ``load_error``). The load runs as
follows.

#. The loader reads the image in bursts of up to 64 beats that do not cross
   a 4 KB page, with several bursts outstanding.
#. The class map, accept table and match list are double-buffered. The
   loader writes them into the bank that is not in use while the engines
   go on scanning with the other bank and the old rows.
#. Transition rows are staged on chip. Once at least 640 rows are staged,
   or the whole image has arrived if it holds fewer, the loader pauses the
   engines. The staged rows cover the read beats that misses take during
   the pause, four for each miss.
#. During the pause the loader writes one row a cycle into every table
   copy. It then switches the class map, accept table and match list to
   the new bank, ``GENERATION`` advances by one and ``START_STATE`` takes
   the header's start state. Both registers change at the same clock edge
   at which the pause request falls, so no job is decided with the new
   tables and the old generation.

The pause lasts from the cycle the loader raises its pause request to the
cycle it drops it (``tab.pause_req`` of ``ndp_top``). For an image of 4,096
states it must not exceed 4,300 cycles with traffic at line rate. The pause
depends on DRAM returning the loader's beats at close to one a cycle, which
its priority on the read address channel provides. No frame is dropped
because of a load: ingress and the flow pipeline keep running, and jobs
wait in their queues.

Every engine stops at the next byte boundary, two cycles after the pause
request, and the tables pass to the loader once the packet-buffer reads
already issued by the engines have returned. A packet whose scan has begun
but not ended is abandoned: its matches, CRC and DFA state are discarded
and it raises no alert. After the pause it is decided again and rescanned
from its first payload byte, so its verdict and record are those of the
new image. A packet whose scan ended before the pause keeps its verdict.

A verdict carries the generation that was current when its job was
decided, and alerts report that generation. In each flow direction the
verdicts of the old generation come before those of the new one. The first
job of a direction decided after the swap that is not a retransmission, an
abandoned packet included, restarts at the new start state with a restart
alert as given under Engines and verdicts. A retransmission decided after
the swap is rescanned from the start state as a flagged restart with only
its CRCs compared.

A bad header, or an error response seen by the loader in or before the
cycle in which its pause would rise, stops the load with no pause: the
tables in use, the generation and the start state stay as they were. An
error response on a row read during the pause ends the pause as any pause
ends, with the rows partly written and the generation and start state
unchanged. No read is retried.

``STATUS.load_busy`` falls once every beat of the loader's outstanding
bursts has returned and been discarded and no staged row is left.
``STATUS.load_error`` and ``INT_STATUS.load_done`` (or ``load_error``) are
set in the cycle ``load_busy`` falls, so an interrupt handler may start the
next load at once.

Scan halted
~~~~~~~~~~~

``STATUS.scan_halted`` is set by reset and at the edge at which the pause
of a load with an error during its pause falls. It clears only at the edge
at which the pause of a load that wrote every row of its image falls, the
edge at which ``GENERATION`` advances. A load that stops before its pause
leaves it as it was. ``STATUS.image_valid`` reads as its inverse.

While scanning is halted no engine reads the DFA tables, and a later load's
pause stops the engines as any pause does. A job with payload that reaches
an engine is decided without a scan, as if a rule with action reset had
matched at its first payload byte: the segment is dropped with
``NO_IMAGE`` and its direction blocked at that byte, and a tracked flow is
reset as by a reset rule (the reset-flow command, two RSTs, and
``RESET_FLOW`` or ``CLOSED`` for its later packets). An untracked job takes
``NO_IMAGE`` and sends no RST. ``BLOCKED``, ``RESET_FLOW`` and ``CLOSED``
are applied before ``NO_IMAGE``, and a job that takes one of them raises no
alert. A job without payload reads no table and is decided as when
scanning runs. A flow that sent data while scanning was halted is thus
closed at both ends and reconnects once a good image is loaded, and no
flow record keeps state from segments that were not scanned.

Each ``NO_IMAGE`` verdict raises one halt alert and no other alert: no
restart alert, and counter 5 does not count it. Counter 31 (frames dropped
with ``NO_IMAGE``) equals the halt alerts sent plus those lost.

The 4,300-cycle bound of the pause and the rule that no frame is dropped
because of a load hold for loads that see no error response. While
scanning is halted each minimum-size data frame yields two RSTs, so egress
can need about twice the line rate and ingress is back-pressured; this is
accepted in the fault state.

Engines and verdicts
~~~~~~~~~~~~~~~~~~~~

An engine scans the payload bytes of a segment one a cycle. For each byte it
takes the transition of the current state and the byte's class. When the new
state is accepting, every rule of its match-list range matches at that byte,
whose payload offset (from 0) is the match offset. Per packet the engine
keeps the first four matches in byte order (match-list order within a
byte), an overflow flag if there were more, the strongest action (reset,
then block, then drop, then alert) and the first block or reset point (the
sequence number of the byte that completed the match).

* Alert: the packet is forwarded.
* Drop: the packet is dropped with ``RULE``. The DFA state still advances
  over it.
* Block and reset: the packet is dropped with ``RULE`` and its direction is
  blocked at the block point. Every later packet of the direction with
  payload or a FIN is dropped with ``BLOCKED``, wherever its bytes lie, and
  is not scanned.
* Reset also sends the flow to closed and drops every later packet of both
  directions, with ``RESET_FLOW`` when it was classed before the reset-flow
  command reached ndp_tcp and with ``CLOSED`` after, until a new connection
  starts. Two RSTs are sent (see RST generation). A job of the other
  direction decided after the reset verdict is scanned and raises its match
  alerts; a later job of the reset direction is blocked and raises none.

The data of an honoured RST is scanned and decided in the same way, and
its flow closes whatever the verdict (TCP classes, rule 2).

The blocked rule is applied before any other: a job of a blocked direction
that carries payload or a FIN is dropped with ``BLOCKED`` and not scanned; a
job without either is forwarded unscanned. A direction whose ``scan_reset``
is set (a new connection on the tuple, TCP rule 1) has its whole scan part
reset by its next job, blocked state and block point included, before the
blocked rule is applied.

A packet with a block or reset match is scanned to its end and all its
matches count; its block point is that of the first block or reset match.
Verdicts of a blocked direction carry the stored block point.

The DFA state of a direction carries across its segments. A direction whose
stored generation is older than the current one restarts at the start
state, clears its records' current-generation bits, and raises a restart
alert with its next packet. A midstream pickup starts both directions as
flagged restarts, each raising a restart alert with its first job. Untracked
packets each scan from the start
state and raise none.

Each in-order data segment that took a record slot has the CRC-32C
(Castagnoli, reflected, initial value and final XOR 0xFFFFFFFF) of its
payload and its start state stored in the record.

A verifiable retransmission is rescanned from its first record's start
state, or from the start state as a flagged restart when that record's
current-generation bit is clear or the direction's stored generation is
older than the current one (its records then hold states of an older
image); such a rescan compares only the CRCs. The CRC restarts at every
record boundary.
At the end of each covered record its CRC must equal the record's CRC, and
the DFA state must equal the start state of the next record (the next
covered one, else the recorded segment that starts where the last one
ends), or the direction's current state when the last record ends at N. A
next record that is not current, by the same test, is not compared, and
where there is neither a next record nor N only the CRC is compared. Any
mismatch makes the segment ``OVERLAP``, and a retransmission that fails a
compare raises no match alert. When all compares match, the verdict
follows the matches of the rescan. A rescan stores nothing: the direction's
state and records are left as they were.

Alerts
------

Every match raises one match alert (up to four a packet, each with the
overflow bit set when the packet had more than four matches). A verdict with a
flagged restart raises one restart alert. A ``NO_IMAGE`` verdict raises one
halt alert and nothing else (see Scan halted). Alert beats are 128 bits; the
fields are numeric values in ``tdata``.

.. list-table:: Match alert
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - [3:0]
     - type = 1
   * - 0
     - [4], [5], [8:6]
     - IPv6, direction bit, ingress port
   * - 0
     - [10:9], [11], [13:12]
     - rule action, overflow, index of the match in the packet
   * - 0
     - [23:16], [33:24], [47:34]
     - generation, rule id, payload offset of the match
   * - 0
     - [127:64]
     - timestamp (cycles since reset)
   * - 1
     - [31:0], [47:32], [63:48]
     - sequence of the packet's first payload byte, source port, destination port
   * - 1
     - [95:64]
     - flow id, 32'hFFFF_FFFF for an untracked packet
   * - 2 (IPv4, last)
     - [31:0], [63:32]
     - source endpoint address, destination endpoint address
   * - 2 (IPv6)
     - [127:0]
     - source endpoint address
   * - 3 (IPv6, last)
     - [127:0]
     - destination endpoint address

.. list-table:: Restart alert (one beat)
   :header-rows: 1

   * - bits
     - field
   * - [3:0]
     - type = 2
   * - [5], [8:6]
     - direction bit, ingress port
   * - [23:16]
     - generation
   * - [63:32]
     - flow id
   * - [127:64]
     - timestamp

.. list-table:: Halt alert (one beat)
   :header-rows: 1

   * - bits
     - field
   * - [3:0]
     - type = 3
   * - [5], [8:6]
     - direction bit, ingress port
   * - [23:16]
     - generation
   * - [63:32]
     - flow id, 32'hFFFF_FFFF for an untracked packet
   * - [127:64]
     - timestamp

Unused bits are zero. The addresses are the packet's source and destination
endpoint addresses (see Canonical key), with the first address byte in the
most significant byte. A verdict's restart alert leaves before its match
alerts. Alerts never stall the data path. ndp_act queues the alerts of four
verdicts and 16 alert beats, and an alert that finds no room is dropped and
counted. Alerts can therefore be lost while
``m_axis_alert_tready`` is high, when verdicts with alerts come faster than
their beats leave (the alerts of one verdict take up to 17 beats).

Reset state of a flow
---------------------

ndp_act keeps, per cache entry, a reset bit, an open mark and, per
direction, the end of the last forwarded segment (sequence of its last
byte + 1, SYN and FIN included) with a valid bit. Only verdicts of tracked
jobs read or write them. Frame commands of ndp_parse, ndp_tcp and the
dispatcher (drops, freed or covered held segments, host frames) are counted
and release their pins, and touch no reset state. A fill of the entry clears
the reset bit and the open mark and loads each end as the record's end code
says (see DRAM layout), and a merge loads the ends kept with the record in
the write-back buffer. An entry installed for a new flow or a pickup starts
with no end. Reset clears every open mark.

After ndp_tcp classes a SYN as a new connection (TCP classes, rule 1), the
first verdict of a tracked job of the flow, of either direction, clears the
reset bit and both valid bits before it is decided. No other verdict clears
them. The clear therefore comes once, ahead of the connection's first
verdict, whichever direction is decided first, and no later verdict of the
connection undoes what an earlier one set. ndp_tcp marks the new connection
with an open notice, a registered entry index that ndp_act always takes. The
notice is raised in the cycle in which the reopened segment leaves ndp_tcp,
whether it becomes a job or a frame command, and sets the entry's open mark
at the next clock edge. The verdict that finds the mark set is the
connection's first. Its commit clears the mark, and it is decided against the
cleared state like any other verdict. A query for the ends of a marked entry
(below) is answered with both ends not valid. The two orders of a client C
and a server S give these outcomes:

* The SYN is decided first. It clears, and when forwarded sets C's end to
  its initial sequence number + 1 plus its data and FIN. Later verdicts of
  either direction, the SYN-ACK's included, are decided against the state
  that earlier ones left. A SYN-ACK decided after C's data leaves C's end
  where C's verdicts put it. A SYN-ACK that ndp_tcp classed before the
  reset-flow command of a reset verdict reached it, and that is decided
  after that verdict, takes ``RESET_FLOW``, and the reset bit stays set (one
  classed after the command takes ``CLOSED`` in ndp_tcp).
* A verdict of S is decided first (the SYN-ACK, or an honoured RST of S). It
  clears, and when forwarded with data, SYN or FIN sets S's end. The SYN's
  verdict, decided later, clears nothing. It sets C's end when forwarded and
  takes ``RESET_FLOW`` if a reset verdict of the connection came before it.
* When the tuple's old connection ended with a reset verdict, the new
  connection's first verdict clears that reset bit, whichever direction it
  belongs to.

Every job carries the N of its direction as ndp_tcp found it before the
segment, when the direction was synchronized by then. The SYN that opens a
new connection (TCP classes, rule 1) carries none. A picked-up direction, or
a direction of an established flow seen for the first time, is synchronized
by its first segment with N equal to that segment's sequence number. When a
verdict of a tracked job finds its direction's end not valid and the job
carries N, the end is loaded with that N and set valid first, whatever the
verdict. A forwarded segment that carries data, SYN or FIN then sets its
direction's end to the segment's end if the end is still not valid, and
otherwise moves it forward only (modulo 2^32). A forwarded
RST, and a forwarded segment without data, SYN or FIN (a pure ACK), leave
the end as it is, and so do other verdicts. After a pickup, a segment
dropped by a rule therefore leaves the end at its own sequence number, which
the receiver still expects, although N has moved past it.

A reset verdict on a flow whose reset bit is already set is dropped as
``RESET_FLOW`` and sends neither a second reset-flow command nor RSTs.

Before ndp_flow fills an entry that holds a flow, it asks ndp_act for that
flow's ends, which its write-back takes (see Context cache). The answer
gives both ends with their valid bits and a changed bit, which is set when
an end update has changed an end or a valid bit since the fill. It includes
the end update of every verdict of the flow, because an entry is evicted
only while no packet pins it and ndp_act queues each verdict's end update
before the verdict's pin release leaves. For an entry whose open mark is
set, the answer gives both ends not valid, with the changed bit set when
either was valid, because the clear is due. A mark is still set at a query
only when the segment that reopened the flow became no job. ndp_flow sends
the fill notice of the new flow only after the answer.

RST generation
--------------

A reset verdict that sends the reset-flow command (the verdict of a tracked
flow whose reset bit is clear) also sends two RSTs on the egress stream, one
to each end. The RST to the receiver leaves on the egress port of the
offending frame, as if the sender had sent it. The RST to the sender leaves
on the offending frame's ingress port, as if the receiver had answered. An
untracked packet with a reset match is dropped with ``RULE`` and sends no
RST, because there is no flow state to close.

An honoured RST (TCP classes, rule 2) sends the same two RSTs when its
verdict drops it with ``RULE`` for a drop or block match or with
``BLOCKED``, and when it is forwarded while its direction's end is valid and
differs from its sequence number. The flow has been closed since the RST was
classed, so no reset-flow command is sent and the reset bit is left as it
is. An honoured RST that takes ``RESET_FLOW`` sends nothing, because the
reset verdict before it sent its RSTs. Later verdicts of the flow are
decided as usual, and a later reset verdict of the other direction sends its
own reset-flow command and RSTs.

When the verdict is decided, ndp_act copies into the reset request both
directions' ends with their valid bits, after the offending direction's
load (see Reset state of a flow), the
offending segment's sequence and ACK numbers and its headers, so a later
refill of the entry cannot change them. The two RSTs carry two numbers:

* *Sr*, the offending direction's end when it is valid, else the sequence
  number of the offending segment's first payload byte (its sequence
  number, plus one when it carries SYN). The end is not valid only when
  the direction had no N before the offending segment, as for the SYN that
  opens a connection.
* *Ss*, the reverse direction's end when it is valid, else the offending
  segment's ACK field, taken whether or not its ACK flag is set.

.. list-table:: Fields that differ between the two RSTs
   :header-rows: 1

   * - field
     - RST to the receiver
     - RST to the sender
   * - egress port (``tuser[7:5]``)
     - ingress port XOR 1
     - ingress port
   * - destination and source MAC addresses
     - as in the offending frame
     - swapped
   * - IP source and destination addresses
     - the offending segment's source and destination endpoint addresses
       (see Canonical key)
     - swapped
   * - TCP source and destination ports
     - as in the offending frame
     - swapped
   * - sequence number
     - *Sr*
     - *Ss*
   * - acknowledgment number
     - *Ss*
     - *Sr*

.. list-table:: Fields common to both RSTs
   :header-rows: 1

   * - field
     - value
   * - VLAN tags
     - zero, one or two, copied as received (TPID and TCI)
   * - ethertype
     - 0x0800 or 0x86DD, as the offending frame
   * - IPv4 header
     - version 4, IHL 5 (options are dropped), TOS 0, total length 40,
       identification 0, flags DF (0x4000), fragment offset 0, TTL 64,
       protocol 6, correct header checksum
   * - IPv6 header
     - version 6, traffic class 0, flow label 0, payload length 20, next
       header 6 (extension headers are dropped), hop limit 64
   * - TCP header
     - data offset 5 (no options), flags RST and ACK (0x14), window 0,
       urgent pointer 0, checksum over the IPv4 or IPv6 pseudo-header
   * - frame length
     - the headers, padded with zero bytes to 60. IPv4 gives 60, 60 and 62
       bytes with zero, one and two tags, IPv6 gives 74, 78 and 82 bytes
   * - ``tdest``, ``tuser[4:0]``
     - 0, 0

The two RSTs of one verdict leave back to back, the RST to the receiver
first. They take the place in the egress order that the offending frame
would have taken had it been forwarded, and a forwarded RST leaves right
ahead of its two RSTs. Every frame of the flow whose verdict was decided
before (of either direction, forwarded or sent to the host) therefore leaves
before them. After a reset verdict every later frame of the flow is dropped.
Frames of other flows have no order against the RSTs.

ndp_act holds up to four reset requests (eight RSTs) waiting for the egress
stream. Every forwarded honoured RST queues a request, which sends nothing
when its direction's end is not valid or is at the RST's sequence number. A
verdict that needs a request and finds the queue full waits in the verdict
path until the oldest request has left. RSTs leave at the rate the egress
stream takes them, so the wait is bounded by ``m_axis_tx_tready``, and no
verdict or RST is lost. Counter 59 counts each RST when its last beat is
taken. RSTs are not counted as frames forwarded (counter 1).

Registers
---------

Registers are 32 bits at byte offsets. Reserved bits read 0. Unmapped and
unaligned addresses read 0 and ignore writes, and every access gets an OKAY
response. AW and W may arrive in either order, and write strobes are
honoured byte by byte. The low six bits of ``IMAGE_BASE`` and ``END_BASE``
read back as written and are not used (both are beat aligned). ``STATUS.image_valid``
reads as the inverse of ``STATUS.scan_halted`` (see Scan halted).

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields (reset value 0 unless given)
   * - 0x000
     - ``ID``
     - RO
     - 32'h4E445031
   * - 0x004
     - ``BUILD``
     - RO
     - [7:0] engines, [15:8] MSHRs, [16] small build
   * - 0x008
     - ``CTRL``
     - RW
     - [0] enable
   * - 0x00C
     - ``CMD``
     - WO
     - write 1 to start: [0] table clear, [1] image load, [2] counter snapshot
   * - 0x010
     - ``STATUS``
     - RO
     - [0] clear busy, [1] load busy, [2] image valid, [3] load error
       (cleared when a load starts), [4]
       table error (until a table clear has finished), [5] scan halted
       (reset value 1)
   * - 0x014
     - ``FREE_CELLS``
     - RO
     - [11:0] free buffer cells
   * - 0x018
     - ``INT_STATUS``
     - W1C
     - [0] load done, [1] clear done, [2] alert lost, [3] load error, [4]
       table error
   * - 0x01C
     - ``INT_MASK``
     - RW
     - as ``INT_STATUS``
   * - 0x020
     - ``TTL_FLOOR``
     - RW
     - [7:0]
   * - 0x024
     - ``POLICY``
     - RW
     - [0] fail closed, [2:1] midstream (0 pick up, any other value reason
       ``MIDSTREAM``, which ``CLASS_HOST`` bit 10 drops or sends to the host)
   * - 0x028
     - ``BUCKET_LOG2``
     - RW
     - [4:0] log2 of the buckets in use (2 to the build's largest), reset 8
   * - 0x02C
     - ``QUANTUM``
     - RW
     - [15:0] payload bytes an engine serves a direction before it yields,
       reset 2,048
   * - 0x030, 0x034
     - ``BUCKET_BASE``
     - RW
     - byte address [31:0], [39:32]
   * - 0x038, 0x03C
     - ``RECORD_BASE``
     - RW
     - byte address [31:0], [39:32]
   * - 0x040, 0x044
     - ``IMAGE_BASE``
     - RW
     - byte address [31:0], [39:32]
   * - 0x048
     - ``GENERATION``
     - RO
     - [7:0] advanced by each completed load
   * - 0x04C
     - ``START_STATE``
     - RO
     - [11:0] from the image header
   * - 0x050
     - ``TIME_PRESCALE``
     - RW
     - [15:0] cycles per time tick minus one, reset 16'hFFFF
   * - 0x054
     - ``TIMEOUT_EST``
     - RW
     - [15:0] ticks, reset 16'hFFFF, every value allowed (see Aging sweep)
   * - 0x058
     - ``TIMEOUT_SYN``
     - RW
     - [15:0] ticks, reset 16'hFFFF, every value allowed (see Aging sweep)
   * - 0x05C
     - ``TIMEOUT_CLOSED``
     - RW
     - [15:0] ticks, reset 16'hFFFF, every value allowed (see Aging sweep)
   * - 0x060
     - ``CLASS_HOST``
     - RW
     - [22:0] one bit per reason code, 1 host, 0 drop
   * - 0x064
     - ``TIMEOUT_HOLD``
     - RW
     - [15:0] ticks a held direction may wait for a release (see Held
       segments), reset 16'hFFFF
   * - 0x068
     - ``SWEEP_INTERVAL``
     - RW
     - [15:0] cycles between two bucket visits of the aging sweep, 0 stops
       the sweep (reset). Every other value retires every idle way.
   * - 0x06C, 0x070
     - ``END_BASE``
     - RW
     - byte address [31:0], [39:32] of the end table (see DRAM layout)
   * - 0x080 + 4 *i*
     - ``HASH_KEY[i]``, *i* = 0..9
     - RW
     - hash key bytes 4 *i* .. 4 *i* + 3, the first in [31:24]
   * - 0x100 + 8 *k*
     - ``COUNTER[k]`` low
     - RO
     - snapshot bits [31:0]
   * - 0x104 + 8 *k*
     - ``COUNTER[k]`` high
     - RO
     - snapshot bits [63:32]

Counters are 64 bits and count from reset. A snapshot command copies all of
them at once; reads return the last snapshot. Counter *k*: 0 frames taken, 1
frames forwarded, 2 frames sent to the host, 3 alerts sent, 4 alerts lost,
5 directions restarted by a generation change (the flagged restarts of
pickups and of retransmissions raise restart alerts but are not counted),
6 cache hits, 7 misses, 8 + *r* frames dropped with reason *r*,
32 + *r* frames sent to the host with reason *r*, 56 flow-table error
responses, 57 segments taken into the out-of-order table, 58 ways retired
by the aging sweep, 59 RSTs generated. Each TCP segment counts once, at its
lookup, as a hit (6) when its flow is cached and otherwise as a miss (7). A
released segment's re-entry does not count.

The three timeouts are used by the aging sweep (section Flow table). No
value of them, of ``SWEEP_INTERVAL``, ``TIME_PRESCALE`` or ``BUCKET_LOG2``
keeps an idle way from being retired while the sweep runs.

Ordering and collisions
-----------------------

* Per flow direction, forwarded frames leave in the order in which ndp_tcp
  accepted them. Frames of different flows, host frames and bypass frames
  have no order against each other. A held segment is accepted after its
  release, so it leaves behind the segment that released it and held
  segments leave in sequence order.
* A segment and the gap filler of its direction: the gap filler's TCP write
  reaches ndp_tcp's context before the released segment is classed, because
  the release follows the gap filler's job and the re-entry goes through the
  same lookup and TCP pipeline.
* A released segment and segments of its flow that reach ndp_tcp after its
  gap filler: their order in ndp_tcp is free, and each is classed against
  the context as it stands at that point. A later segment beyond N is held
  behind it, but a later one at N (a copy of the released data, or an exact
  RST) may be classed first, and the released segment is then a
  retransmission, ``OVERLAP`` or ``CLOSED``. The model classes the released
  segment first, so tests that depend on this order leave the block idle
  after a gap filler.
* Packets of one flow keep their order through a miss: packets of an
  uncached flow wait behind its bucket's miss and replay in arrival order
  ahead of any newer packet of the flow.
* Two packets of one flow in the lookup and TCP pipeline: the later one sees
  every context write of the earlier one.
* Two misses to one bucket: the second waits for the first's MSHR and is then
  resolved from the MSHR's copy of the bucket, so two new flows never take
  the same way.
* The end table entry of flow *f* is written only by a write-back of *f*
  and read only by a miss of *f*. A miss of a flow in the write-back buffer
  merges and reads nothing, and the buffer keeps the flow until every
  response of its writes is in, so a miss never reads ends older than those
  last written back.
* A miss that opens an MSHR for a flow in the write-back buffer takes the
  record from the buffer. A bucket read waits until no write-back of its
  bucket is queued or in flight, and a write-back of a bucket waits while a
  read of that bucket is in flight. A tag update is one 64-byte write beat
  whose byte strobes cover only the 32-byte tag.
* A cache entry is filled or written back only while no packet pins it. A
  reset-flow command holds a pin from its lookup until ndp_tcp's write for
  it lands, so that write cannot reach a refilled entry. Two
  operations on one entry in one cycle (a TCP write, a scan-part store, a
  pin release) touch different fields and all take effect.
* At most one engine holds a flow direction. The engine stores the scan part,
  then puts its last verdict into the verdict FIFO, then releases the
  direction, so the next engine loads the stored state and its verdicts
  follow in the same FIFO.
* A buffer cell is either free or in exactly one frame's chain; a frame's
  cells return to the free list after its last egress beat or at its drop.
* A reset verdict and later verdicts of the reverse direction: every verdict
  of either direction decided after the reset verdict is dropped; verdicts
  decided before it stand.
* A reset verdict's pin and its reset-flow command: ndp_act commits the
  verdict, and releases its pin, only after ndp_flow has taken the command,
  and ndp_flow takes the command into the set pipeline, where it takes its
  own pin, when it accepts it. The release enters the set pipeline behind
  the command, so the entry holds a pin from the reset verdict until
  ndp_tcp's write for the command lands.
* A new connection's open notice against the verdicts of its entry. Rule 1
  takes the SYN only when its own lookup found no other pin on the entry.
  Every pin is released by ndp_act at the commit of its packet's verdict or
  frame command, so every verdict of the old connection has been committed
  before the notice is raised, and every later verdict of the entry belongs
  to the new connection. The entry stays pinned by the SYN until the SYN's
  verdict, so no fill comes between the notice and the connection's first
  verdict. A fill notice is taken by ndp_act without a queue in the cycle
  in which the record store writes the entry, and the SYN's replay reads
  the entry after that write, so the fill is applied before the notice.
* The open notice against the first verdict of its connection: the notice
  sets the mark at the clock edge after it is raised, and a job leaving
  ndp_tcp in that cycle reaches ndp_act's look-up no sooner than 24 cycles
  later (a job without payload of a direction that no engine holds, through
  the dispatcher's queues, its packet table read, an engine and the verdict
  FIFO).
* Verdicts of one entry in ndp_act: a verdict reads the reset bit and the
  open mark in the cycle in which it moves into the commit stage, which is
  the cycle in which the verdict ahead of it commits, and the values that
  commit writes are forwarded. A verdict waiting in the commit stage (for an
  RST request slot, the reset command's handshake or egress room) therefore
  leaves no stale read behind it.
* The RSTs of a reset verdict against the frames of its flow: see RST
  generation.
* Two table-clear or image-load commands: a command written while the same
  command is busy is ignored.

Access budget
-------------

Minimum-size frames arrive every 5.4 cycles in the large build. The accesses
per packet to each per-entry array are:

.. list-table::
   :header-rows: 1

   * - array
     - accesses per packet
     - kind
   * - on-chip keys
     - 1 read (lookup), written only at an install
     - one-read-one-write
   * - set state (valid, state, LRU, last seen, pin and cell counts)
     - 3 read-modify-writes (lookup with pin increment, TCP write with cell
       add, verdict with pin decrement and cell subtract), one a cycle,
       about 56% of the set pipeline at one packet per 5.4 cycles
     - one-read-one-write with forwarding
   * - record store
     - 1 TCP read (lookup), 1 TCP write, 1 scan load, 1 scan store (the last
       two once per service period of a direction)
     - single-port banks per field group
   * - queue head and tail
     - 1 enqueue, 1 dequeue, head and tail in separate arrays
     - one-read-one-write each
   * - queue count and service flags
     - 1 enqueue, 1 dequeue, one operation a cycle through a bypassed
       pipeline
     - one-read-one-write, eight directions a word
   * - out-of-order table
     - 1 look-up of every job. A job that is held, marks a release or
       closes its flow is decided in the next cycle and written to the table
       in the cycle after, in which the next job can be looked up, so such
       jobs take at most one every two cycles. One head is removed a cycle:
       a release only when no job is being decided and never from a
       direction being written, a free or covered head in every cycle but
       the decision of a segment to be held. Covered heads leave from the
       cycle after the write.
     - registers
   * - packet table, held segments
     - 1 job write when held, 1 job read at release
     - through the dispatcher's packet-table port

A packet that misses adds two set-pipeline operations, its install and its
replay, so with every packet a miss the set pipeline is busy in about 93% of
the cycles at one packet every 5.4 cycles. A miss reads two bursts of two
beats from DRAM, and a third burst of one beat from the end table when its
record has a code 2, so with every packet such a miss the read channel
carries five beats in 5.4 cycles (93%). A victim that is written back
writes a record burst of two beats and a tag burst of one, and an end table
burst of one beat when a code is 2. The write-back engine sends each
address together with a data beat, so an eviction takes three cycles of the
write channel, or four with an end table beat. Each install that evicts a
valid way also sends one ends query to ndp_act.

The set pipeline takes one operation a cycle in this order: TCP write, pin
release, replay, install, aging visit, reset command, re-entry, new lookup.
A new lookup that has waited three cycles goes ahead of the MSHR file's
replays and installs, but not ahead of an overflow replay, and a retry
starts its wait again. A run of installs and replays therefore delays a new
lookup by at most three of the cycles that TCP writes and pin releases
leave, and cannot hold new lookups back and then release them in a burst
that takes every MSHR.


Limits
------

* Where a retransmission covers a record with no following record and does
  not end at N, only its CRC can be compared.
* Every segment with payload or a FIN of a blocked direction is dropped,
  retransmissions of clean bytes before the block point included, so a
  clean segment lost downstream before the block point is not delivered
  again.
* After a block rule alone the flow stays established: a new SYN on its
  tuple takes ``SYN_EST`` and the tuple stays blocked until the flow closes
  or ages out. Only a new connection, which follows a close (an honoured
  RST, both FINs, a reset rule or ``NO_IMAGE``), clears the blocked state.
* Software must not load more images than the generation counter counts
  (256) within one flow idle timeout.
* A TCP segment whose walked Destination Options header holds more than
  eight options goes to the host path as ``DEEP_HDR``, although RFC 8200
  sets no such bound.
