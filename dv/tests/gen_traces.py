#!/usr/bin/env python3
"""Writes the model's test traces to dv/tests/cases/ (pcap, description and expected stream bytes)."""

import os
import random
import socket
import sys

from scapy.all import (ARP, ICMP, IP, IPv6, TCP, UDP, Dot1Q, Ether, IPv6ExtHdrDestOpt, IPv6ExtHdrHopByHop,
                       IPv6ExtHdrRouting, IPv6ExtHdrSegmentRouting, PadN, Raw, in6_chksum, inet_pton, wrpcap)

OUT = sys.argv[1] if len(sys.argv) > 1 else os.path.join(os.path.dirname(os.path.abspath(__file__)), "cases")
CLIENT_MAC = "02:00:00:00:00:01"
SERVER_MAC = "02:00:00:00:00:02"


class Trace:
    def __init__(self, name):
        self.name = name
        self.frames = []
        self.lines = []
        self.config = {"PICKUP_EN": 0, "CSUM_ENFORCE": 1, "EXC_MALFORMED_EN": 0, "EXC_OTHER_EN": 0}
        self.streams = {}
        self.order = []
        self.count = 0

    def add(self, frame, status=0):
        frame = frame.copy()
        # Ten microseconds apart, so that pcap's truncation to microseconds keeps every stamp distinct
        self.count += 1
        frame.time = 1 + self.count / 100000
        if status:
            self.lines.append("status %d %d" % (len(self.frames), status))
        self.frames.append(frame)

    def expect(self, flow, direction, data):
        if flow not in self.order:
            self.order.append(flow)
        self.streams[(flow, direction)] = data

    def write(self):
        wrpcap(os.path.join(OUT, self.name + ".pcap"), self.frames)
        with open(os.path.join(OUT, self.name + ".txt"), "w") as desc:
            for key, value in self.config.items():
                desc.write("config %s %d\n" % (key, value))
            for line in self.lines:
                desc.write(line + "\n")
            for (flow, direction), data in sorted(self.streams.items()):
                ordinal = self.order.index(flow)
                fname = "%s.s%d.d%d.bin" % (self.name, ordinal, direction)
                with open(os.path.join(OUT, fname), "wb") as out:
                    out.write(data)
                desc.write("stream %d %d %s\n" % (ordinal, direction, fname))


def endpoints(index, ipv6, vlan):
    if ipv6:
        a, b = "2001:db8::%x" % (index * 2 + 1), "2001:db8:1::%x" % (index * 2 + 2)
        lower = IPv6
    else:
        a, b = "10.0.%d.%d" % (index // 200, index % 200 + 1), "10.1.%d.%d" % (index // 200, index % 200 + 1)
        lower = IP
    return a, b, lower, vlan


def l2(src_mac, dst_mac, vlan):
    eth = Ether(src=src_mac, dst=dst_mac)
    return eth / Dot1Q(vlan=vlan) if vlan else eth


class TcpFlow:
    """One connection: both streams are cut into segments by the caller."""

    def __init__(self, rng, index, ipv6=False, vlan=0, isn=None, sizes=(3000, 2000), hop_by_hop=False):
        self.a, self.b, self.ip, self.vlan = endpoints(index, ipv6, vlan)
        self.ports = (40000 + index, 80 + index % 7)
        self.isn = [isn if isn is not None else rng.getrandbits(32), rng.getrandbits(32)]
        self.data = [bytes(rng.getrandbits(8) for _ in range(n)) for n in sizes]
        self.hop_by_hop = hop_by_hop
        self.index = index

    def packet(self, direction, seq, ack, flags, payload=b"", window=1024, options=None):
        src, dst = (self.a, self.b) if direction == 0 else (self.b, self.a)
        sport, dport = self.ports if direction == 0 else self.ports[::-1]
        macs = (CLIENT_MAC, SERVER_MAC) if direction == 0 else (SERVER_MAC, CLIENT_MAC)
        ip = self.ip(src=src, dst=dst)
        if self.hop_by_hop and self.ip is IPv6:
            ip = ip / IPv6ExtHdrHopByHop(options=[PadN(optdata=b"\x00" * 4)])
        tcp = TCP(sport=sport, dport=dport, seq=seq & 0xffffffff, ack=ack & 0xffffffff, flags=flags, window=window,
                  options=options or [])
        frame = l2(macs[0], macs[1], self.vlan) / ip / tcp
        return frame / Raw(payload) if payload else frame

    def handshake(self, trace):
        trace.add(self.packet(0, self.isn[0], 0, "S", options=[("MSS", 1460), ("WScale", 7)], window=65535))
        trace.add(self.packet(1, self.isn[1], self.isn[0] + 1, "SA", options=[("MSS", 1460), ("WScale", 7)],
                              window=65535))
        trace.add(self.packet(0, self.isn[0] + 1, self.isn[1] + 1, "A"))

    def segment(self, direction, start, stop, flags="PA"):
        seq = self.isn[direction] + 1 + start
        ack = self.isn[1 - direction] + 1
        return self.packet(direction, seq, ack, flags, self.data[direction][start:stop])


def cut(rng, length, largest=1400):
    pieces, pos = [], 0
    while pos < length:
        size = min(length - pos, rng.randint(1, largest))
        pieces.append((pos, pos + size))
        pos += size
    return pieces


def inorder(name, rng, count, ipv6=False, vlan=0, retransmit=0.0, reorder=0.0, hop_by_hop=False, wrap=False):
    trace = Trace(name)
    flows = []
    for i in range(count):
        isn = (0xffffffff - rng.randint(100, 400)) if wrap and i == 0 else None
        flows.append(TcpFlow(rng, i, ipv6, vlan, isn, (rng.randint(500, 4000), rng.randint(0, 3000)),
                             hop_by_hop))
    for flow in flows:
        flow.handshake(trace)
    queues = []
    for flow in flows:
        for direction in (0, 1):
            pieces = cut(rng, len(flow.data[direction]))
            if reorder:
                # The first piece stays first, so every flow's first record is at offset 0
                for k in range(1, len(pieces) - 1):
                    if rng.random() < reorder:
                        pieces[k], pieces[k + 1] = pieces[k + 1], pieces[k]
            queues.append([flow, direction, pieces, []])
            if flow.data[direction]:
                trace.expect(flow.index, direction, flow.data[direction])
    # The first segment of each flow leaves in flow order, so flow ordinals match the trace order
    for item in queues:
        if item[2] and item[1] == 0:
            start, stop = item[2].pop(0)
            trace.add(item[0].segment(0, start, stop))
            item[3].append((start, stop))
    while any(item[2] for item in queues):
        item = rng.choice([q for q in queues if q[2]])
        flow, direction, pieces, sent = item
        start, stop = pieces.pop(0)
        trace.add(flow.segment(direction, start, stop))
        sent.append((start, stop))
        if retransmit and rng.random() < retransmit:
            old_start, old_stop = rng.choice(sent)
            if rng.random() < 0.5:
                # Overlapping resend of the same bytes
                old_stop = min(len(flow.data[direction]), old_stop + rng.randint(1, 200))
            trace.add(flow.segment(direction, old_start, old_stop))
    for flow in flows:
        trace.add(flow.packet(0, flow.isn[0] + 1 + len(flow.data[0]), flow.isn[1] + 1 + len(flow.data[1]), "FA"))
        trace.add(flow.packet(1, flow.isn[1] + 1 + len(flow.data[1]), flow.isn[0] + 2 + len(flow.data[0]), "FA"))
    trace.lines.append("counter FLOW_END 0")
    return trace


def udp_trace(rng):
    trace = Trace("udp")
    for i in range(6):
        a, b, ip, vlan = endpoints(i, i % 2 == 1, 0)
        streams = [b"", b""]
        for k in range(rng.randint(3, 10)):
            direction = 0 if k == 0 else rng.randint(0, 1)
            payload = bytes(rng.getrandbits(8) for _ in range(rng.randint(1, 1200)))
            src, dst = (a, b) if direction == 0 else (b, a)
            ports = (5000 + i, 53) if direction == 0 else (53, 5000 + i)
            trace.add(Ether(src=CLIENT_MAC, dst=SERVER_MAC) / ip(src=src, dst=dst) /
                      UDP(sport=ports[0], dport=ports[1]) / Raw(payload))
            streams[direction] += payload
        for direction in (0, 1):
            if streams[direction]:
                trace.expect(i, direction, streams[direction])
    return trace


def pickup_trace(rng):
    trace = Trace("pickup")
    trace.config["PICKUP_EN"] = 1
    for i in range(4):
        flow = TcpFlow(rng, i, sizes=(rng.randint(2000, 5000), rng.randint(1000, 3000)))
        skip = [rng.randint(0, 1000), rng.randint(0, 500)]
        # The first segment seen makes its sender the initiator, and its acknowledgment starts the reverse side
        first_stop = skip[0] + 300
        trace.add(flow.packet(0, flow.isn[0] + 1 + skip[0], flow.isn[1] + 1 + skip[1], "PA",
                              flow.data[0][skip[0]:first_stop]))
        for direction, pos in ((0, first_stop), (1, skip[1])):
            for start, stop in cut(rng, len(flow.data[direction]) - pos):
                trace.add(flow.segment(direction, start + pos, stop + pos))
        trace.expect(i, 0, flow.data[0][skip[0]:])
        trace.expect(i, 1, flow.data[1][skip[1]:])
    return trace


def rst_trace(rng):
    trace = Trace("rst")
    for index, window in ((0, 8), (1, 0)):
        flow = TcpFlow(rng, index, sizes=(1000, 0))
        flow.handshake(trace)
        trace.add(flow.segment(0, 0, 1000))
        trace.expect(index, 0, flow.data[0])
        # The responder advertises the window, scaled by 2**7
        rcv = flow.isn[0] + 1 + 1000
        trace.add(flow.packet(1, flow.isn[1] + 1, rcv, "A", window=window))
        if window:
            # Exactly at the right edge is outside, one byte before it is inside
            trace.add(flow.packet(0, rcv + window * 128, 0, "R"))
            trace.add(flow.packet(0, rcv + window * 128 - 1, 0, "R"))
        else:
            # A closed window accepts only rcv_nxt itself
            trace.add(flow.packet(0, rcv + 1, 0, "R"))
            trace.add(flow.packet(0, rcv, 0, "R"))
    trace.lines += ["counter OOW_RST 2", "counter FLOW_END 2"]
    return trace


def reuse_trace(rng):
    """A second handshake on the same ports with new sequence numbers replaces the first connection."""
    trace = Trace("reuse")
    first = TcpFlow(rng, 0, sizes=(800, 300))
    second = TcpFlow(rng, 0, sizes=(600, 200))
    for index, flow in enumerate((first, second)):
        flow.handshake(trace)
        for direction in (0, 1):
            for start, stop in cut(rng, len(flow.data[direction]), 500):
                trace.add(flow.segment(direction, start, stop))
            trace.expect(index, direction, flow.data[direction])
    trace.lines += ["counter REUSED_PORTS 1", "counter FLOW_END 1"]
    return trace


def malformed_trace():
    trace = Trace("malformed")
    trace.config.update(EXC_MALFORMED_EN=1, EXC_OTHER_EN=1)
    eth = Ether(src=CLIENT_MAC, dst=SERVER_MAC)
    tcp = TCP(sport=1234, dport=80, flags="A", seq=1000, ack=2000)
    good = eth / IP(src="10.9.0.1", dst="10.9.0.2") / tcp / Raw(b"x" * 20)
    cases = []

    def case(frame, err, status=0):
        cases.append((frame, err, status))

    case(good, "FCS", 1)
    case(good, "TRUNC", 2)
    case(good, "FCS", 3)
    case(eth / IP(src="10.9.0.1", dst="10.9.0.2") / tcp / Raw(b"y" * 2100), "OVERSIZE")
    case(Ether(bytes(eth / IP(src="10.9.0.1", dst="10.9.0.2") / tcp)[:30]), "RUNT")
    case(eth / ARP(), "ETHERTYPE")
    case(Ether(bytes(eth / Dot1Q(vlan=5) / Dot1Q(vlan=6) / Dot1Q(vlan=7) / IP() / tcp)), "ETHERTYPE")
    case(eth / IP(src="10.9.0.1", dst="10.9.0.2", version=5) / tcp, "IP_VERSION")
    case(eth / IP(src="10.9.0.1", dst="10.9.0.2", ihl=4) / tcp, "IHL")
    case(eth / IP(src="10.9.0.1", dst="10.9.0.2", len=400) / tcp, "IP_LEN")
    case(eth / IP(src="10.9.0.1", dst="10.9.0.2", chksum=0x1234) / tcp, "IP_CSUM")
    case(eth / IP(src="10.9.0.1", dst="10.9.0.2", flags="MF") / tcp, "FRAGMENT")
    case(eth / IP(src="10.9.0.1", dst="10.9.0.2", frag=10) / tcp, "FRAGMENT")
    dest = IPv6ExtHdrDestOpt(options=[PadN(optdata=b"\x00" * 90)])
    case(eth / IPv6(src="2001:db8::9", dst="2001:db8::a") / IPv6ExtHdrHopByHop(options=[PadN(optdata=b"\x00" * 90)]) /
         dest / dest / tcp, "CHAIN")
    case(eth / IP(src="10.9.0.1", dst="10.9.0.2") / TCP(sport=1, dport=2, dataofs=4), "TCP_DOFF")
    # Option length runs past the header
    case(eth / IP(src="10.9.0.1", dst="10.9.0.2") / TCP(sport=1, dport=2, dataofs=6) / Raw(b"\x08\x28\x00\x00zzzz"),
         "TCP_OPT")
    case(eth / IP(src="10.9.0.1", dst="10.9.0.2") / UDP(sport=1, dport=2, len=4) / Raw(b"u" * 8), "UDP_LEN")
    case(eth / IP(src="10.9.0.1", dst="10.9.0.2") / TCP(sport=1, dport=2, chksum=0x4321) / Raw(b"c" * 8), "L4_CSUM")
    case(eth / IP(src="10.9.0.1", dst="10.9.0.2") / UDP(sport=1, dport=2, chksum=0x4321) / Raw(b"c" * 8), "L4_CSUM")
    case(eth / IP(src="10.9.0.1", dst="10.9.0.2") / ICMP(), "PROTO")
    case(eth / IPv6(src="2001:db8::9", dst="2001:db8::a", nh=58) / Raw(b"\x80\x00" + b"\x00" * 6), "PROTO")
    # Two errors: the earlier class in the table is reported
    case(eth / IP(src="10.9.0.1", dst="10.9.0.2", chksum=0x1234, flags="MF") / tcp, "IP_CSUM")
    for index, (frame, err, status) in enumerate(cases):
        trace.add(frame, status)
        trace.lines.append("exception %d %s" % (index, err))
    return trace


def ones_complement(data):
    if len(data) % 2:
        data += b"\x00"
    total = sum(int.from_bytes(data[i:i + 2], "big") for i in range(0, len(data), 2))
    while total >> 16:
        total = (total & 0xffff) + (total >> 16)
    return ~total & 0xffff


ROUTING_HOP = "2001:db8:1ff::1"


def routed(frame, header, right=True):
    """Puts a routing header after the IPv6 header and sets the TCP or UDP checksum over a pseudo-header
    whose destination is the final one (or, with right=False, the IPv6 destination). With segments left,
    the frame's own destination becomes the routing header's final address and the IPv6 header names a
    hop, so both directions of a connection keep their endpoints."""
    ip = frame[IPv6]
    upper = ip.payload.copy()
    upper.chksum = 0
    hop = ip.dst
    if header.segleft:
        addresses = list(header.addresses)
        last = len(addresses) - 1 if header.type == 0 else 0
        hop = addresses[1] if len(addresses) > 1 and last == 0 else (addresses[0] if last else ROUTING_HOP)
        addresses[last] = ip.dst
        header.addresses = addresses
    packet = Ether(src=frame[Ether].src, dst=frame[Ether].dst) / IPv6(src=ip.src, dst=hop) / header / upper
    packet = Ether(bytes(packet))
    rh = packet[IPv6].payload
    final = ip.dst
    layer = rh.payload
    data = bytes(layer)
    pseudo = (inet_pton(socket.AF_INET6, ip.src) + inet_pton(socket.AF_INET6, final if right else hop) +
              len(data).to_bytes(4, "big") + bytes(3) + bytes([rh.nh]))
    check = ones_complement(pseudo + data) or 0xffff
    if right:
        # Scapy takes the same final destination for these routing types
        assert check == in6_chksum(rh.nh, layer, data)
    elif final != hop:
        # The two destinations must not give the same sum, or the frame would not be malformed
        assert check != in6_chksum(rh.nh, layer, data)
    layer.chksum = check
    return Ether(bytes(packet))


def routing_trace(rng):
    """IPv6 routing headers with segments left: TCP and UDP checksums are taken over the final destination."""
    trace = Trace("tcp_v6_routing")
    trace.config["EXC_MALFORMED_EN"] = 1
    hops = ["2001:db8:%x::%x" % (0x100 + n, 0x50 + 7 * n) for n in range(1, 4)]
    headers = [
        lambda: IPv6ExtHdrRouting(type=0, segleft=1, addresses=[hops[0], hops[1]]),
        lambda: IPv6ExtHdrRouting(type=2, segleft=1, addresses=[hops[2]]),
        lambda: IPv6ExtHdrSegmentRouting(segleft=1, lastentry=1, addresses=[hops[1], hops[0]]),
        lambda: IPv6ExtHdrRouting(type=0, segleft=0, addresses=[hops[0]]),
    ]
    flow = TcpFlow(rng, 0, ipv6=True, sizes=(rng.randint(1500, 3000), rng.randint(500, 1500)))
    flow.handshake(trace)
    count = 0
    for direction in (0, 1):
        for start, stop in cut(rng, len(flow.data[direction]), 600):
            trace.add(routed(flow.segment(direction, start, stop), headers[count % len(headers)]()))
            count += 1
        trace.expect(0, direction, flow.data[direction])

    # A datagram whose checksum was taken over the IPv6 destination is malformed
    a, b, _, _ = endpoints(1, True, 0)
    stream = b""
    for index, right in enumerate((True, False, True)):
        payload = bytes(rng.getrandbits(8) for _ in range(rng.randint(20, 400)))
        frame = Ether(src=CLIENT_MAC, dst=SERVER_MAC) / IPv6(src=a, dst=b) / UDP(sport=6000, dport=53) / Raw(payload)
        trace.add(routed(frame, headers[index % 3](), right))
        if right:
            stream += payload
        else:
            trace.lines.append("exception %d L4_CSUM" % (len(trace.frames) - 1))
    trace.expect(1, 0, stream)
    trace.lines += ["counter RX_L4_CSUM 1", "counter FLOW_END 0"]
    return trace


def routing_handshake_trace(rng):
    """Connections whose handshake carries routing headers too: one with them both ways, one with them
    from the client only. Each must still be one flow from its SYN on."""
    trace = Trace("tcp_v6_routing_hs")
    hops = ["2001:db8:%x::%x" % (0x200 + n, 0x60 + 5 * n) for n in range(1, 4)]
    headers = [
        lambda: IPv6ExtHdrSegmentRouting(segleft=1, lastentry=1, addresses=[hops[0], hops[1]]),
        lambda: IPv6ExtHdrRouting(type=0, segleft=1, addresses=[hops[1], hops[2]]),
        lambda: IPv6ExtHdrRouting(type=2, segleft=1, addresses=[hops[2]]),
    ]
    count = [0]

    def add(flow, direction, packet):
        if direction == 0 or flow.index == 2:
            packet = routed(packet, headers[count[0] % len(headers)]())
            count[0] += 1
        trace.add(packet)

    for index in (2, 3):
        flow = TcpFlow(rng, index, ipv6=True, sizes=(rng.randint(1000, 2500), rng.randint(300, 1200)))
        add(flow, 0, flow.packet(0, flow.isn[0], 0, "S", options=[("MSS", 1460), ("WScale", 7)], window=65535))
        add(flow, 1, flow.packet(1, flow.isn[1], flow.isn[0] + 1, "SA", options=[("MSS", 1460), ("WScale", 7)],
                                 window=65535))
        add(flow, 0, flow.packet(0, flow.isn[0] + 1, flow.isn[1] + 1, "A"))
        pieces = [(direction, start, stop) for direction in (0, 1)
                  for start, stop in cut(rng, len(flow.data[direction]), 500)]
        pieces.sort(key=lambda piece: (piece[1], piece[0]))
        for direction, start, stop in pieces:
            add(flow, direction, flow.segment(direction, start, stop))
        add(flow, 0, flow.packet(0, flow.isn[0] + 1 + len(flow.data[0]), flow.isn[1] + 1 + len(flow.data[1]), "FA"))
        add(flow, 1, flow.packet(1, flow.isn[1] + 1 + len(flow.data[1]), flow.isn[0] + 2 + len(flow.data[0]), "FA"))
        for direction in (0, 1):
            trace.expect(index, direction, flow.data[direction])
    trace.lines.append("counter FLOW_END 0")
    return trace


def overlap_order(rng, pieces, length):
    """Send order of one direction, as (start, stop) segments. After the first piece, every group of four
    pieces arrives out of order with resends over the buffered bytes. Either the second and fourth come
    first and one resend spans both and the hole between, or the group is shuffled and each piece may
    be followed by a resend reaching from an earlier piece of the group past its own end. Every resend
    carries the stream's own bytes, so no overlap conflicts."""
    order = [pieces[0]]
    for first in range(1, len(pieces), 4):
        group = pieces[first:first + 4]
        if len(group) == 4 and rng.random() < 0.5:
            order += [group[1], group[3], (group[1][0], group[3][1]), group[2], group[0]]
            continue
        rng.shuffle(group)
        sent = []
        for piece in group:
            order.append(piece)
            sent.append(piece)
            if rng.random() < 0.6:
                start = rng.choice(sent)[0]
                order.append((start, min(length, max(start + 1, piece[1] + rng.randint(-100, 300)))))
    return order


def overlap_trace(rng):
    """Reordered streams with resends that overlap buffered ranges and the holes between them, all with
    equal bytes, so that tshark's stream following can check the reassembled bytes."""
    trace = Trace("tcp_overlap")
    flows = [TcpFlow(rng, i, sizes=(rng.randint(3000, 6000), rng.randint(1000, 3000))) for i in range(3)]
    for flow in flows:
        flow.handshake(trace)
    queues = []
    for flow in flows:
        for direction in (0, 1):
            length = len(flow.data[direction])
            queues.append([flow, direction, overlap_order(rng, cut(rng, length, 400), length)])
            trace.expect(flow.index, direction, flow.data[direction])
    # The first segment of each flow leaves in flow order, so flow ordinals match the trace order
    for flow, direction, order in queues:
        if direction == 0:
            trace.add(flow.segment(0, *order.pop(0)))
    while any(item[2] for item in queues):
        flow, direction, order = rng.choice([q for q in queues if q[2]])
        trace.add(flow.segment(direction, *order.pop(0)))
    for flow in flows:
        trace.add(flow.packet(0, flow.isn[0] + 1 + len(flow.data[0]), flow.isn[1] + 1 + len(flow.data[1]), "FA"))
        trace.add(flow.packet(1, flow.isn[1] + 1 + len(flow.data[1]), flow.isn[0] + 2 + len(flow.data[0]), "FA"))
    trace.lines += ["counter CONFLICT 0", "counter RANGE_DROP 0", "counter FLOW_END 0"]
    return trace


def main():
    os.makedirs(OUT, exist_ok=True)
    rng = random.Random(20261220)
    traces = [
        inorder("tcp_inorder", rng, 6),
        inorder("tcp_retrans", rng, 4, retransmit=0.3, wrap=True),
        inorder("tcp_v6_vlan", rng, 3, ipv6=True, vlan=100, hop_by_hop=True),
        inorder("tcp_reorder", rng, 3, reorder=0.3),
        inorder("tcp_reorder_wrap", rng, 1, reorder=0.5, wrap=True),
        reuse_trace(rng),
        udp_trace(rng),
        pickup_trace(rng),
        rst_trace(rng),
        malformed_trace(),
        routing_trace(rng),
        routing_handshake_trace(rng),
        overlap_trace(rng),
    ]
    for trace in traces:
        trace.write()


if __name__ == "__main__":
    main()
