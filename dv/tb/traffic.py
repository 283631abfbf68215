import array
import ipaddress
import random
import struct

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


# LINE-RATE IMIX

CLOCK_HZ = 400e6
WIRE_OVERHEAD = 24          # preamble and start delimiter 8, FCS 4, inter-frame gap 12
IMIX = ((6, 7), (540, 4), (1460, 1))    # TCP payload bytes and parts by frame count

ETH_IP = 14
IP_TCP = ETH_IP + 20
TCP_DATA = IP_TCP + 20
FLAG_BITS = {"F": 0x01, "S": 0x02, "R": 0x04, "P": 0x08, "A": 0x10}


def beats_of(frame):
    return (len(frame) + 63) // 64


def wire_cycles(frame, rate):
    """Cycles a frame takes on a line of the given bit rate, overhead included."""
    return (len(frame) + WIRE_OVERHEAD) * 8 * CLOCK_HZ / rate


def _folded(data):
    if len(data) & 1:
        data = bytes(data) + b"\x00"
    total = sum(array.array("H", bytes(data)))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def _checksum(data):
    # The sum runs over native-order words, so the result is stored in native order too.
    return struct.pack("=H", ~_folded(data) & 0xFFFF)


class FrameTemplate:
    """Untagged IPv4 TCP frames patched from one scapy build.

    Addresses, ports, sequence, acknowledgment, flags and payload are written
    into a copy of the template, and both checksums are computed again, which
    is far cheaper than a scapy build per frame.
    """

    def __init__(self, frame):
        frame = bytes(frame)
        if frame[12:14] != b"\x08\x00" or frame[ETH_IP] != 0x45:
            raise ValueError("template must be an untagged IPv4 frame without IP options")
        self.header = bytearray(frame[:IP_TCP + (frame[IP_TCP + 12] >> 4) * 4])

    def frame(self, src, dst, sport, dport, seq, ack, flags, payload=b""):
        frame = bytearray(self.header)
        tcp_length = len(frame) - IP_TCP + len(payload)
        frame[ETH_IP + 2:ETH_IP + 4] = (20 + tcp_length).to_bytes(2, "big")
        frame[ETH_IP + 10:ETH_IP + 12] = b"\x00\x00"
        frame[ETH_IP + 12:ETH_IP + 16] = src
        frame[ETH_IP + 16:ETH_IP + 20] = dst
        frame[ETH_IP + 10:ETH_IP + 12] = _checksum(frame[ETH_IP:IP_TCP])
        frame[IP_TCP:IP_TCP + 2] = sport.to_bytes(2, "big")
        frame[IP_TCP + 2:IP_TCP + 4] = dport.to_bytes(2, "big")
        frame[IP_TCP + 4:IP_TCP + 8] = seq.to_bytes(4, "big")
        frame[IP_TCP + 8:IP_TCP + 12] = ack.to_bytes(4, "big")
        frame[IP_TCP + 13] = flags
        frame[IP_TCP + 16:IP_TCP + 18] = b"\x00\x00"
        frame += payload
        pseudo = src + dst + b"\x00\x06" + tcp_length.to_bytes(2, "big")
        frame[IP_TCP + 16:IP_TCP + 18] = _checksum(pseudo + frame[IP_TCP:])
        return pad(bytes(frame))


class FastConnection(Connection):
    """A Connection whose frames come from shared templates instead of a scapy build each.

    Only untagged IPv4 connections on ingress ports 0 and 1 are served this way.
    """

    templates = {}

    @classmethod
    def template(cls, kind):
        if kind not in cls.templates:
            model = Connection("10.0.0.1", "10.0.0.2", 1, 2, isn=(0, 0))
            builders = {"syn": lambda: model.build(0, "S", options=[("MSS", 1460), ("WScale", 7)]),
                        "synack": lambda: model.build(1, "SA",
                                                      options=[("MSS", 1460), ("WScale", 7)]),
                        0: lambda: model.build(0, "A"), 1: lambda: model.build(1, "A")}
            cls.templates[kind] = FrameTemplate(builders[kind]())
        return cls.templates[kind]

    def __init__(self, client, server, client_port, server_port, rng=None):
        super().__init__(client, server, client_port, server_port, rng=rng)
        self.packed = tuple(ipaddress.IPv4Address(address).packed for address in self.addr)

    def fast(self, end, flags, payload=b"", seq=None, ack=None, kind=None):
        other = 1 - end
        if ack is None:
            ack = self.seq[other] if "A" in flags else 0
        bits = sum(FLAG_BITS[flag] for flag in flags)
        template = self.template(end if kind is None else kind)
        return template.frame(self.packed[end], self.packed[other], self.tcp_port[end],
                              self.tcp_port[other], self.seq[end] if seq is None else seq, ack,
                              bits, payload)

    def syn(self):
        frame = self.fast(0, "S", kind="syn")
        self._next(0, 1)
        return frame

    def synack(self):
        frame = self.fast(1, "SA", kind="synack")
        self._next(1, 1)
        return frame

    def ack(self, end=0, **kwargs):
        if kwargs:
            return super().ack(end, **kwargs)
        return self.fast(end, "A")

    def data(self, end, payload, flags="PA", ack=None, **kwargs):
        if kwargs:
            return super().data(end, payload, flags=flags, ack=ack, **kwargs)
        frame = self.fast(end, flags, payload, ack=ack)
        self._next(end, len(payload))
        return frame


def imix_sizes(rng):
    """Payload sizes in IMIX proportions, each group of twelve shuffled."""
    group = [size for size, parts in IMIX for _ in range(parts)]
    while True:
        rng.shuffle(group)
        yield from group


def crowded_sets(sets, set_count, per_set, per_bucket=2):
    """Accept buckets of at most set_count cache sets, per_set flows a set, so those sets
    hold more flows than they have ways."""
    flows_in_set, flows_in_bucket = {}, {}

    def accept(bucket, buckets):
        cache_set = bucket % sets
        if cache_set not in flows_in_set and len(flows_in_set) == set_count:
            return False
        if flows_in_set.get(cache_set, 0) >= per_set or flows_in_bucket.get(bucket, 0) >= per_bucket:
            return False
        flows_in_set[cache_set] = flows_in_set.get(cache_set, 0) + 1
        flows_in_bucket[bucket] = flows_in_bucket.get(bucket, 0) + 1
        return True
    accept.sets = flows_in_set
    return accept


def spread(per_bucket=2):
    """Accept any bucket that holds fewer than per_bucket of the chosen flows."""
    flows_in_bucket = {}

    def accept(bucket, buckets):
        if flows_in_bucket.get(bucket, 0) >= per_bucket:
            return False
        flows_in_bucket[bucket] = flows_in_bucket.get(bucket, 0) + 1
        return True
    return accept


def aimed_fast(model, count, accept, rng, net, server_port=80, limit=2000000):
    """As aimed(), with FastConnection flows and a client address of their own each."""
    chosen, buckets = [], []
    server = f"10.{net + 8}.0.1"
    used = set()
    for _ in range(limit):
        if len(chosen) == count:
            return chosen
        index = rng.getrandbits(19)
        client_port = rng.randrange(1024, 65535)
        if (index, client_port) in used:
            continue
        client = f"10.{net + (index >> 16 & 0x7)}.{index >> 8 & 0xFF}.{index & 0xFF}"
        bucket = model.bucket_of(v4_key(client, server, client_port, server_port))
        if accept(bucket, buckets):
            used.add((index, client_port))
            buckets.append(bucket)
            chosen.append(FastConnection(client, server, client_port, server_port, rng=rng))
    raise ValueError(f"only {len(chosen)} of {count} aimed flows found")


SYN_SERVER = "10.250.0.1"


class Imix:
    """Established flows sending a line-rate IMIX, as (frame, port, start cycle) entries.

    Backlogged flows are greedy. They send every 594 and 1,514-byte frame of the
    mix, in trains of consecutive segments from one flow, taking turns. The
    60-byte frames are short segments of the light flows, each acknowledging
    the other end, and the ACKs of the backlogged flows' receivers. A share of
    the frames can be replaced by SYNs of random tuples, drawn only among the
    tuples that syn_bucket accepts when it is given.
    """

    def __init__(self, rng, backlogged, light, rate, syn_share=0.0, train=4, syn_net=128,
                 syn_bucket=None):
        self.rng = rng
        self.syn_bucket = syn_bucket    # accept(client, client port) of a SYN's tuple
        self.backlogged = backlogged
        self.light = light
        self.rate = rate
        self.syn_share = syn_share
        self.train = train
        self.syn_net = syn_net
        self.sizes = imix_sizes(rng)
        self.turn = 0
        self.left_in_train = train
        self.unacked = []
        self.payloads = {size: [bytes(rng.choice(b"0123456789") for _ in range(size))
                                for _ in range(8)] for size, _ in IMIX}
        self.syn_frames = []            # indices of the random SYNs in the last schedule
        self.counts = {"backlogged": 0, "light": 0, "ack": 0, "syn": 0}

    def payload(self, size):
        return self.rng.choice(self.payloads[size])

    def random_syn(self):
        rng = self.rng
        while True:
            client = (f"10.{self.syn_net + rng.randrange(64)}.{rng.randrange(256)}."
                      f"{rng.randrange(1, 255)}")
            client_port = rng.randrange(1024, 65535)
            if self.syn_bucket is None or self.syn_bucket(client, client_port):
                break
        connection = FastConnection(client, SYN_SERVER, client_port, 443, rng=rng)
        return connection.syn(), connection.port_of(0)

    def next_frame(self, size):
        rng = self.rng
        if self.syn_share and rng.random() < self.syn_share:
            self.counts["syn"] += 1
            return self.random_syn(), "syn"
        if size != IMIX[0][0]:
            connection = self.backlogged[self.turn]
            self.left_in_train -= 1
            if not self.left_in_train:
                self.left_in_train = self.train
                self.turn = (self.turn + 1) % len(self.backlogged)
                self.unacked.append(connection)
            self.counts["backlogged"] += 1
            return (connection.data(0, self.payload(size)), connection.port_of(0)), "backlogged"
        if self.unacked and rng.random() < 0.5:
            connection = self.unacked.pop(0)
            self.counts["ack"] += 1
            return (connection.ack(1), connection.port_of(1)), "ack"
        connection = rng.choice(self.light)
        end = rng.randrange(2)
        self.counts["light"] += 1
        return (connection.data(end, self.payload(size)), connection.port_of(end)), "light"

    def schedule(self, cycles, start=0):
        """Frames whose wire time fills the given cycles at the line rate, with the cycle at
        which each may start."""
        out = []
        clock = 0.0
        self.syn_frames = []
        while clock < cycles:
            (frame, port), kind = self.next_frame(next(self.sizes))
            if kind == "syn":
                self.syn_frames.append(len(out))
            out.append((frame, port, start + int(clock)))
            clock += wire_cycles(frame, self.rate)
        return out
