Frame parser (mly_parse)
========================

There is one parser per direction (``PORT`` 0 and 1). It takes the MAC's client stream one 512-bit
beat per cycle, writes every beat into its bank of the packet store while the frame streams in, and
produces one descriptor (``pdesc_t``) per stored frame. The descriptor carries the header fields, the
L4 and payload offsets, the timestamp, the packet-store cell of the first beat and the
highest-priority error class found. A malformed frame is stored and described like any other, so the
parser never holds the input for a bad frame.

The parser needs no more than the first 256 bytes (four beats) of a frame to find its headers, and we
call these bytes the window. Headers that run past the window are reported as ``PERR_CHAIN``. The
TCP and UDP checksum needs every byte of the datagram, so it is summed on the stream instead.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - port
     - width
     - use
   * - ``i_cfg``
     - ``cfg_t``
     - ``dp_enable``, ``csum_enforce`` and the modes copied into the descriptor's ``mode`` are read,
       all when a frame's first beat is offered
   * - ``i_rx_tvalid``, ``o_rx_tready``, ``i_rx_tdata``, ``i_rx_tkeep``, ``i_rx_tlast``
     - 1, 1, 512, 64, 1
     - MAC stream, with byte ``i`` of a beat in ``tdata[8i+7:8i]``
   * - ``i_rx_tuser``
     - 66
     - timestamp ``[65:2]`` from the first beat, truncation ``[1]`` and FCS error ``[0]`` from the last
   * - ``o_ps_valid``, ``i_ps_ready``, ``o_ps_wr``, ``i_ps_cell``
     - 1, 1, ``ps_wr_t``, 10
     - packet-store write, one beat per cycle
   * - ``o_desc_valid``, ``i_desc_ready``, ``o_desc``
     - 1, 1, ``pdesc_t``
     - descriptors to mly_key
   * - ``o_cnt_inc``
     - ``cnt_inc_t``
     - counter increments, registered

Operation
---------

A beat is accepted whenever the store has a cell for it and the descriptor queue has room. The store
write is the input beat itself (``o_ps_valid`` follows ``i_rx_tvalid`` and ``o_rx_tready`` follows
``i_ps_ready`` in the same cycle), so a beat goes to the store in the cycle it is accepted, and the
cell offered with the first beat goes into the descriptor. Only the first 32 beats of a frame are
written, and the 32nd carries ``eop`` when the frame is longer. Beats after it are accepted without
the store.

The descriptor queue holds 16 descriptors. We count every frame whose last beat has been taken but
whose descriptor is not yet in the queue, and hold the input off when that count and the queue
together reach 16. A queue that is drained at one descriptor per cycle therefore never holds the
input, and a full queue can never overflow. The queue is one ``mly_fifo`` of 16 descriptors of
665 bits. That is past the 4,096 bits that synthesis takes in flops, so the FIFO keeps it in a
register-file macro behind its RAM wrapper.

The store gets each beat as it came, but the window and the checksum see bytes outside
``i_rx_tkeep`` as zero. The first four beats are kept in the window, and the window is passed to the
header pipeline with the fourth beat or with the last beat of a shorter frame. Bytes of the window
after the end of the frame are zero, so the header pipeline reads zeros where a short frame has no
bytes.

Note that ``o_rx_tready`` depends on ``i_ps_ready``, ``i_rst_n`` and ``i_cfg.dp_enable`` in the same
cycle, and ``o_ps_valid`` and ``o_ps_wr`` on the input stream. There are no other paths from inputs
to outputs.

Header pipeline
~~~~~~~~~~~~~~~

The header pipeline (``mly_parse_hdr``) starts in the cycle after the window is complete and takes
seven cycles. Its results are held until the next frame's window has gone through, which is never
before the current frame's descriptor stage needs them.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - stage
     - work
   * - 1
     - VLAN tags and EtherType, IPv4 or IPv6 base header, first four IPv6 extension headers and
       any routing header among them that names the final destination, IPv4 header words into their
       sum tree
   * - 2
     - next four extension headers, L4 offset and protocol
   * - 3
     - TCP or UDP header taken from the window at the L4 offset, length checks, TCP option links,
       final destination taken from the window, pseudo-header words and the words in front of the
       L4 header into their sum trees
   * - 4, 5
     - TCP option walk over bytes 0 to 19 and 20 to 39, and the IPv4 header checksum verdict in
       stage 4
   * - 6
     - first option of each kind, checksum parts added and folded once
   * - 7
     - result held

An extension header is found four bytes at a time, because every header after the IPv6 base header
starts at an offset of the form 4u+2 (14 + 40 is 54, and headers are multiples of 8 bytes long). For
each such offset in the window, stage 1 computes the offset of the following header, and the walk
then needs one table lookup per header. Eight lookups in one cycle did not meet the clock in
synthesis, so the walk is split over two stages.

TCP options are walked from per-byte links. Stage 3 gives every option byte the position of the next
option (a NOP steps by one, an EOL or an error ends the walk). Stages 4 and 5 then pass a one-hot
pointer to the next option start along the bytes, 20 bytes per stage. A byte that the pointer marks
is an option start, and its link replaces the pointer, so each byte adds one row of multiplexers to
the path rather than a table lookup. For example, the bytes ``01 01 08 0a ...`` start options at 0,
1 and 2, and the pointer jumps from 2 to 12. Stage 6 picks the first option of each kind from the
marked starts.

Checksums
~~~~~~~~~

The TCP or UDP checksum is the one's-complement sum of the pseudo-header and of the frame bytes from
the L4 header to the end of the IP datagram (``ip_end``, from the IPv4 total length or the IPv6
payload length). ``ip_end`` is computed from the first beat as it is accepted. ``mly_parse_csum``
then sums every beat over the bytes before ``ip_end``, so padding after the datagram is left out, in a
three-stage tree of 32 words, and keeps the running sums before beats 1, 2 and 3. We sum in binary
and fold only at the end, because binary sums stay equal to the checksum modulo 0xFFFF.

At the frame's last beat the L4 offset may not be known yet, so the parser prepares one value for
each beat the L4 header can start in: the frame total less the running sum before that beat, plus
96 times 0xFFFF to keep it positive, folded to 16 bits. The header pipeline adds the pseudo-header
and the inverted words of the L4 offset's beat that lie in front of the L4 header (inverting a word
subtracts it in one's-complement arithmetic). The descriptor stage adds the value for the L4 beat to
this, and the checksum is good when the result is a multiple of 0xFFFF. The IPv4 header checksum uses
its own 30-word tree over ``IHL * 4`` bytes.

For example, an IPv4 TCP frame with two VLAN tags and 12 bytes of IP options has its L4 header at
byte 66, in beat 1. The sum over bytes 66 to ``ip_end`` is the frame total, less the sum of beat 0,
less the sum of bytes 64 and 65, plus the pseudo-header.

Final destination
~~~~~~~~~~~~~~~~~

The IPv6 pseudo-header carries the final destination of the packet (RFC 8200, section 8.1). While a
routing header still has segments left, the IPv6 header holds the next hop, and the final destination
is found in the routing header itself:

- types 0 and 2, the last whole address, which is address number ``Hdr Ext Len / 2`` (rounded down,
  counting from 1) at byte ``16 * (Hdr Ext Len / 2) - 8`` of the header. A type 2 header holds one
  address, the home address.
- type 4 (segment routing header), Segment List[0] at byte 8 of the header.

A routing header counts only when its Segments Left is nonzero, its type is 0, 2 or 4 and its
``Hdr Ext Len`` is at least 2, so that it holds an address. In every other case, including a routing
header of another type, the IPv6 destination is used. When the chain holds more than one routing
header that counts, the last one wins. The descriptor's ``dst_addr`` holds the final destination, so
mly_key forms the flow key from it and both directions of a routed connection meet in one flow.

Stage 1 decodes a routing header at every 4-byte unit ``u`` of the window, in parallel with the
next-header offsets, and computes the unit where its final address starts: ``u + 2`` for type 4, and
``u - 2 + 4 * (Hdr Ext Len / 2)`` for types 0 and 2. Every address starts at an offset of the form
4u+2 like the headers, so the address is named by its unit. The walk keeps the address unit of each
routing header that counts as it steps past it, and stage 3 selects the 16 bytes at that unit from the
window (one of 45 units, 15 to 59) as the descriptor's ``dst_addr``, which the pseudo-header sum then
reads. Neither adds a cycle.

For example, an untagged frame with a type 0 header of three addresses right after the IPv6 header
has that header at byte 54, unit 13. Its ``Hdr Ext Len`` is 6, so the last address starts at unit
13 - 2 + 12 = 23, which is byte 94, and it ends with the header at byte 110.

The walk uses a routing header only after it has stepped past it, so the header ends inside the
window and so does its final address. A routing header that runs past byte 256 ends the walk with
``PERR_CHAIN`` like any other extension header, and since no L4 header is found, the checksum of
such a frame is not checked.

Descriptor stage
~~~~~~~~~~~~~~~~

The frame status from the last beat (TKEEP, FCS and truncation bits, timestamp, cell, modes) goes
down a seven-stage delay line alongside the stream sum, and the frame length is counted from TKEEP
in the second stage. In the seventh cycle after the last beat it meets the held header results and
the four folded stream values. The frame-length checks are made, the checksum is decided, the error
bits are reduced to the lowest class and the descriptor is written into the queue, all in that
cycle.

Latency
-------

The descriptor is offered (``o_desc_valid`` high) in the eighth cycle after the cycle in which the last
beat was accepted, when the queue is empty. Counting in clock edges, the last beat's handshake edge
and the descriptor's handshake edge are 8 apart when ``i_desc_ready`` is high. This holds for every
frame length, because the window of a long frame is complete before its last beat.

Fields
------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - field
     - content
   * - ``port``, ``ts``, ``store_cell``
     - ``PORT``, timestamp of the first beat, cell of the first beat
   * - ``mode``
     - ``DEFAULT_ACTION``, ``DEFAULT_BYTE_LIMIT``, ``OVERLAP_LAST_WINS``, ``PICKUP_EN``,
       ``EXC_MALFORMED_EN`` and ``EXC_OTHER_EN`` as they were when the first beat was offered
   * - ``arrival``
     - the parser's 16-bit cycle count when the descriptor is made, a fixed number of cycles after
       the last beat
   * - ``frame_len``
     - frame length, at most 2,048 (the stored bytes)
   * - ``vlan_count``, ``vid``
     - tags found and the outer tag's VLAN ID (0 untagged), always filled
   * - ``ipv6``, ``src_addr``, ``dst_addr``, ``proto``
     - filled when the EtherType and IP version agree. An IPv4 address is in bits 31:0, and
       ``proto`` is the last next-header value reached by the extension walk
   * - ``l4_offset``
     - where the walk stopped (the upper-layer header or a fragment header), 0 for ``PERR_CHAIN``
   * - ``sport``, ``dport``, ``pl_offset``, ``pl_len``
     - TCP or UDP only, when the L4 header lies in the window and the frame is no fragment.
       ``pl_len`` is ``ip_end - pl_offset``, or 0 when that is negative
   * - ``seq``, ``ack``, ``flags``, ``window``, ``opts``
     - TCP only, and ``opts`` is zero when the options are malformed

Fields that are filled keep their values whatever error class the frame has. A TCP header with a data
offset below 5 is taken as 20 bytes long. Only options with their exact length are reported (MSS 4,
window scale 3, SACK-permitted 2, timestamps 10), the first of each kind wins, other options are
skipped by their length, and a window scale over 14 is reported as 14.

Error classes
-------------

The descriptor carries the lowest class found. A counter is incremented once for every descriptor
of its class, in the cycle after the descriptor enters the queue.

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - class
     - condition
     - counter
   * - ``PERR_FCS``
     - TUSER bit 0 on the last beat
     - ``CNT_RX_FCS``
   * - ``PERR_TRUNC``
     - TUSER bit 1 on the last beat
     - ``CNT_RX_TRUNC``
   * - ``PERR_OVERSIZE``
     - frame longer than 2,048 bytes
     - ``CNT_RX_OVERSIZE``
   * - ``PERR_RUNT``
     - frame shorter than the end of the last header announced (see below)
     - ``CNT_RX_RUNT``
   * - ``PERR_ETHERTYPE``
     - EtherType after the tags is neither 0x0800 nor 0x86DD
     - ``CNT_RX_ETHERTYPE``
   * - ``PERR_IP_VERSION``
     - version field does not match the EtherType
     - ``CNT_RX_IP_VERSION``
   * - ``PERR_IHL``
     - IPv4 IHL below 5
     - ``CNT_RX_IHL``
   * - ``PERR_IP_LEN``
     - IPv4 total length below the header length, ``ip_end`` past the frame, or IPv6 extension
       headers ending past ``ip_end``
     - ``CNT_RX_IP_LEN``
   * - ``PERR_IP_CSUM``
     - IPv4 header checksum wrong (always checked)
     - ``CNT_RX_IP_CSUM``
   * - ``PERR_FRAGMENT``
     - IPv4 MF set or fragment offset nonzero, or an IPv6 fragment header in the chain
     - ``CNT_RX_FRAGMENT``
   * - ``PERR_CHAIN``
     - more than eight IPv6 extension headers, an extension header ending past byte 256, or a TCP
       or UDP header ending past byte 256
     - ``CNT_RX_CHAIN``
   * - ``PERR_TCP_DOFF``
     - data offset below 5, or the TCP header ending past ``ip_end``
     - ``CNT_RX_TCP_DOFF``
   * - ``PERR_TCP_OPT``
     - an option's length byte outside the header, a length of 0 or 1, or an option running past
       the header
     - ``CNT_RX_TCP_OPT``
   * - ``PERR_UDP_LEN``
     - UDP length differs from ``ip_end - l4_offset``
     - ``CNT_RX_UDP_LEN``
   * - ``PERR_L4_CSUM``
     - TCP or UDP checksum wrong while ``csum_enforce`` is set (a zero UDP checksum over IPv4 is not
       checked)
     - ``CNT_RX_L4_CSUM``
   * - ``PERR_PROTO``
     - upper-layer protocol other than TCP or UDP (no fragment, no chain error)
     - ``CNT_RX_PROTO``

The last header announced ends at byte 14 plus 4 per tag for an unknown EtherType, and 20 or 40
bytes later for an IP EtherType with the wrong version. Otherwise it is the IP header (IHL times 4,
at least 20) or the IPv6 chain as far as the walk went, and then the TCP header (data offset times
4, at least 20) or the 8-byte UDP header. A fragment announces nothing after its IPv4 header, and
the IPv6 walk stops at a fragment header, whose start ends the chain. When the walk stopped at a
ninth extension header, the chain ends at that header's start, and when an extension header runs
past the window, at that header's end.

Every frame whose last beat is accepted counts in ``CNT_RX0_FRAMES`` or ``CNT_RX1_FRAMES``, so that
counter includes disabled frames.

Special cases
-------------

While ``dp_enable`` is low when a frame's first beat is offered, that frame is accepted and counted
in ``CNT_RX_DISABLED``, nothing is written to the store and no descriptor is made. A first beat that
is held off keeps the modes it was first offered with, so the decision cannot change while the store
is waiting for a cell.

During reset ``o_rx_tready`` and ``o_ps_valid`` are low. Reset clears the frame in progress, the
descriptors in the pipeline and the queue. The next beat after reset is taken as the start of a frame,
so the source must restart at a frame boundary (the rest of a cut frame would be parsed as a frame of
its own and would most likely be tagged as malformed).

The pseudo-header source is always the IPv6 source. A Home Address option in a destination options
header (Mobile IPv6) is not read, so a frame whose checksum was taken over the home address is
reported with ``PERR_L4_CSUM`` while enforcement is on.

Verification
------------

The testbench (``dv/unit/parse``) reads frames and their expected fields from
``dv/tests/cases/parse_frames.txt``. The file is written by ``dv/tests/gen_parse_cases.py``, which
builds frames with scapy and computes every expected field and both error classes (with and without
checksum enforcement) with its own reference parser written from this document. Directed frames are
also checked there against the class they were built for. There are 271 directed frames covering
0, 1 and 2 tags, IPv4 with and without options, IPv6 with each extension header and chains of them,
TCP with every option kind, UDP and every error class, and 700 random frames from a fixed seed with
truncation, bit flips, padding and TUSER errors. The random IPv6 frames carry routing headers of
types 0, 2 and 4 with and without segments left, and in 58 of them the final destination decides the
checksum verdict.

Of the directed frames, 87 carry routing headers: type 0 with one and three addresses and Segments
Left 0, 1 and all, with no address, type 2, type 4 with one and three segments, routing headers
behind hop-by-hop and destination options headers and as the fifth and eighth header, two routing
headers in one chain, long headers whose final address lies near the end of the window, headers
past the window, an odd ``Hdr Ext Len`` and a type 3 header. The short chains are each built with
TCP and with UDP, over 0, 1 or 2 tags. Their checksums are computed by scapy, whose pseudo-header
follows RFC 8200, and scapy's verdict on the dissected frame sets the expected class. Each one with
segments left is repeated with the checksum taken over the IPv6 header's destination, which must
fail while enforcement is on. The type 3 and odd-length frames are the two exceptions. Scapy takes
the last address of a routing header of any type but 4 as the final destination, and it misreads a
routing header of odd length, so the expected class of these two comes from the reference parser
alone. The generator also stops if its reference
parser and scapy disagree on the checksum of a random IPv6 frame without injected faults.

The expected ``dst_addr`` of the case file is the IPv6 destination. The testbench replaces it with
the final destination from its own walk of the frame's extension headers, written from the rules
above, before it compares.

The testbench checks every descriptor field, the latency when the output is never stalled, every
stored byte with ``sop`` and ``eop``, and the counter increments (exactly, or within the descriptors
lost to reset in the reset run), and it has a cycle watchdog. The runs below are listed in
``dv/unit/parse/runs`` and all passed.

.. list-table::
   :header-rows: 1
   :widths: 16 54 15 15

   * - run
     - stimulus
     - frames in
     - descriptors
   * - ``directed``
     - all frames twice (enforcement on, then off), back to back, no idle cycles and no back-pressure,
       fails if the input is ever held off
     - 1,942
     - 1,938
   * - ``minimum``
     - the one-beat frames four times, back to back, one frame per cycle
     - 388
     - 384
   * - ``backpressure``
     - idle cycles, ``i_ps_ready`` low 40 % and ``i_desc_ready`` low 60 % of cycles
     - 971
     - 969
   * - ``descstall``
     - one-beat frames with ``i_desc_ready`` high 5 % of cycles, so the queue fills
     - 97
     - 96
   * - ``reset``
     - 40 resets at random points, 34 frames cut, 34 frames taken in the first cycle after reset
     - 1,908
     - 1,862
   * - ``disable``
     - ``dp_enable`` random per frame, with both modes and the descriptor's ``mode`` fields changing
       on every other beat and while a first beat is held off
     - 971
     - 501

With Verilator line coverage, these six runs reach every line of the parser's RTL. The
``directed``, ``backpressure`` and ``reset`` runs were also repeated on 4,271 frames from the
generator with seed 99 and 4,000 random frames, and eight further seeds of each random run were
tried, all passing.

Synthesis
---------

One instance was synthesized with the OpenROAD flow (ASAP7, slow corner, 360 MHz), before the
changes below. It had 181,061 cells and 24,218 square micrometres. Static timing of the synthesized netlist, without placement or
wire parasitics, gives these worst setup slacks.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - paths
     - worst path
     - slack
   * - input to output
     - ``i_cfg`` (``dp_enable``) to ``o_rx_tready``, within the 20 % of the period that the port
       delays leave
     - +242 ps
   * - input to register
     - ``i_rx_tkeep`` through the datagram-end computation
     - +600 ps
   * - register to register
     - second half of the extension walk to the header end
     - +751 ps
   * - final destination
     - walk to the address unit of the routing header
     - +769 ps
   * - final destination
     - address selection into the pseudo-header sum
     - +1,104 ps

Most of the area sits in three places: the TCP option walk, whose link tables are composed over
every option position, the 256-byte header window, which is held for three stages and shifted to
the L4 header, and the descriptor queue. Since that run the option links cover only the 42 states
the walk can reach, the L4 shift moves whole 4-byte units (every L4 offset is 2 modulo 4, which
an assertion checks), and the descriptor queue is one FIFO that is kept in a register-file macro
rather than in flops. The instance has not been synthesized again since.

Layout has not been run.
