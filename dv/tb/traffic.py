import ipaddress
import random

from scapy.layers.inet import IP, TCP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Ether, Dot1Q
from scapy.packet import Raw

ETH_MIN = 60


def pad(frame, size=ETH_MIN):
    return frame if len(frame) >= size else frame + bytes(size - len(frame))


def mac_of(port):
    return f"02:00:00:00:00:{port:02x}"


class Connection:
    """Both ends of one TCP connection; builds frames with scapy and tracks sequence numbers.

    End 0 is the client (sends the SYN), end 1 the server. Each end sits on
    its own ingress port of an inline pair.
    """

    def __init__(self, client, server, client_port, server_port, ingress=(0, 1), v6=False,
                 isn=None, wscale=(7, 7), window=65535, rng=None, vlan=None):
        rng = rng or random.Random(0)
        self.addr = (client, server)
        self.tcp_port = (client_port, server_port)
        self.ingress = ingress
        self.v6 = v6
        self.vlan = vlan
        self.seq = list(isn) if isn else [rng.getrandbits(32), rng.getrandbits(32)]
        self.wscale = wscale
        self.window = window
        self.acked = [0, 0]

    def _next(self, end, count):
        value = self.seq[end]
        self.seq[end] = (value + count) & 0xFFFFFFFF
        return value

    def build(self, end, flags, payload=b"", seq=None, ack=None, options=None, window=None,
              ttl=64, ip_extra=None, padding=0, chksum=None, ip_chksum=None):
        other = 1 - end
        if ack is None:
            ack = self.seq[other] if "A" in flags else 0
        tcp = TCP(sport=self.tcp_port[end], dport=self.tcp_port[other], flags=flags,
                  seq=self.seq[end] if seq is None else seq, ack=ack,
                  window=self.window if window is None else window, options=options or [])
        if chksum is not None:
            tcp.chksum = chksum
        if self.v6:
            ip = IPv6(src=self.addr[end], dst=self.addr[other], hlim=ttl)
        else:
            ip = IP(src=self.addr[end], dst=self.addr[other], ttl=ttl, id=random.getrandbits(16))
            if ip_chksum is not None:
                ip.chksum = ip_chksum
        if ip_extra:
            ip = ip_extra(ip)
        packet = Ether(src=mac_of(self.ingress[end]), dst=mac_of(self.ingress[other]))
        if self.vlan is not None:
            packet = packet / Dot1Q(vlan=self.vlan)
        packet = packet / ip / tcp
        if payload:
            packet = packet / Raw(payload)
        frame = bytes(packet)
        if padding:
            frame += bytes(range(padding)) if padding < 256 else bytes(padding)
        return pad(frame)

    def port_of(self, end):
        return self.ingress[end]

    # handshake and data, advancing the sequence numbers
    def syn(self):
        options = [("MSS", 1460), ("WScale", self.wscale[0])] if self.wscale[0] is not None else []
        frame = self.build(0, "S", options=options)
        self._next(0, 1)
        return frame

    def synack(self):
        options = [("MSS", 1460), ("WScale", self.wscale[1])] if self.wscale[1] is not None else []
        frame = self.build(1, "SA", options=options)
        self._next(1, 1)
        return frame

    def ack(self, end=0, **kwargs):
        return self.build(end, "A", **kwargs)

    def data(self, end, payload, flags="PA", **kwargs):
        frame = self.build(end, flags, payload=payload, **kwargs)
        self._next(end, len(payload))
        return frame

    def fin(self, end):
        frame = self.build(end, "FA")
        self._next(end, 1)
        return frame

    def rst(self, end, offset=0):
        return self.build(end, "RA", seq=(self.seq[end] + offset) & 0xFFFFFFFF)

    def handshake(self):
        return [(self.syn(), self.port_of(0)), (self.synack(), self.port_of(1)),
                (self.ack(0), self.port_of(0))]

    def close(self):
        return [(self.fin(0), self.port_of(0)), (self.fin(1), self.port_of(1)),
                (self.ack(0), self.port_of(0))]


def udp_frame(port=0, payload=b"udp"):
    return pad(bytes(Ether(src=mac_of(port), dst=mac_of(port ^ 1)) / IP(src="10.9.0.1", dst="10.9.0.2")
                     / UDP(sport=53, dport=53) / Raw(payload)))


def arp_like_frame(port=0):
    return pad(bytes(Ether(src=mac_of(port), dst="ff:ff:ff:ff:ff:ff", type=0x88B5) / Raw(b"\x00" * 46)))


def v4_address(index, base=(10, 0, 0, 0)):
    return f"{base[0]}.{base[1]}.{(index >> 8) & 0xFF}.{index & 0xFF}"


def v6_address(index):
    return f"2001:db8::{index >> 16 & 0xFFFF:x}:{index & 0xFFFF:x}"


# FLOWS AIMED AT A BUCKET OR CACHE SET

def key_of(connection):
    from model import frames
    return frames.decode(connection.build(0, "A")).segment.key


def bucket_of(model, connection):
    return model.bucket_of(key_of(connection))


def v4_key(client, server, client_port, server_port):
    """Canonical key of an IPv4 connection, as the parser builds it."""
    ends = sorted(((0xFFFF << 32 | int(ipaddress.IPv4Address(address)), port)
                   for address, port in ((client, client_port), (server, server_port))),
                  key=lambda end: end[0] << 16 | end[1])
    return (ends[0][0], ends[1][0], ends[0][1], ends[1][1])


def aimed(model, count, accept, rng, net=40, server_port=80, limit=200000):
    """count connections whose buckets accept(bucket, buckets chosen so far) takes.

    The Toeplitz hash of the model places them, so a test can fill one bucket
    or one cache set, or spread flows over distinct sets.
    """
    chosen, buckets = [], []
    server = f"10.{net + 8}.0.1"
    for _ in range(limit):
        if len(chosen) == count:
            return chosen
        index = rng.getrandbits(20)
        client = f"10.{net + (index >> 16 & 0x7)}.{index >> 8 & 0xFF}.{index & 0xFF}"
        client_port = rng.randrange(1024, 65535)
        bucket = model.bucket_of(v4_key(client, server, client_port, server_port))
        if accept(bucket, buckets):
            chosen.append(Connection(client, server, client_port, server_port, rng=rng))
            buckets.append(bucket)
    raise ValueError(f"only {len(chosen)} of {count} aimed flows found")


def one_set(sets, per_bucket=3, target=None):
    """Accept buckets of one cache set, at most per_bucket flows a bucket."""
    def accept(bucket, buckets):
        first = target if target is not None else (buckets[0] if buckets else bucket)
        return bucket % sets == first % sets and buckets.count(bucket) < per_bucket
    return accept


def one_bucket(target=None):
    def accept(bucket, buckets):
        return bucket == (target if target is not None else (buckets[0] if buckets else bucket))
    return accept


def distinct_sets(sets, avoid=()):
    def accept(bucket, buckets):
        return bucket % sets not in {other % sets for other in buckets} | set(avoid)
    return accept
