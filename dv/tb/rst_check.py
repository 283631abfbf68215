import subprocess

from model import frames, rst

FIELDS = ["frame.len", "eth.dst", "eth.src", "eth.type", "vlan.id", "ieee8021ad.id", "vlan.etype",
          "ip.hdr_len", "ip.dsfield", "ip.len", "ip.id", "ip.flags", "ip.frag_offset", "ip.ttl",
          "ip.proto", "ip.checksum.status", "ip.src", "ip.dst", "ipv6.tclass", "ipv6.flow",
          "ipv6.plen", "ipv6.nxt", "ipv6.hlim", "ipv6.src", "ipv6.dst", "tcp.srcport", "tcp.dstport",
          "tcp.seq_raw", "tcp.ack_raw", "tcp.hdr_len", "tcp.flags", "tcp.window_size_value",
          "tcp.urgent_pointer", "tcp.len", "tcp.checksum.status"]

# values tshark must show, by IP version
IPV4_FIELDS = {"ip.hdr_len": 20, "ip.dsfield": 0, "ip.len": 40, "ip.id": 0, "ip.flags": 0x02,
               "ip.frag_offset": 0, "ip.ttl": rst.RST_HOP_LIMIT, "ip.proto": 6,
               "ip.checksum.status": 1}
IPV6_FIELDS = {"ipv6.tclass": 0, "ipv6.flow": 0, "ipv6.plen": 20, "ipv6.nxt": 6,
               "ipv6.hlim": rst.RST_HOP_LIMIT}
TCP_FIELDS = {"tcp.hdr_len": 20, "tcp.flags": rst.RST_FLAGS, "tcp.window_size_value": 0,
              "tcp.urgent_pointer": 0, "tcp.len": 0, "tcp.checksum.status": 1}


def _first(value):
    return value.split(",")[0] if value else ""


def _address(text):
    import ipaddress
    return int(ipaddress.ip_address(text))


class RstChecker:
    """Generated RSTs on egress, matched to the model's reset requests and dissected by tshark."""

    def __init__(self):
        self.expected = []            # ExpectedRst, in verdict order
        self.seen = []                # (ExpectedRst, frame, tdest, tuser)
        self.errors = []
        self.before = {}              # id of an ExpectedRst -> racing outcomes forwarded ahead of it
        self.scoreboard = None

    def expect(self, outcome):
        self.expected += getattr(outcome, "rsts", None) or []

    def claims(self, frame, tdest, tuser, scoreboard):
        """True when an egress frame is a generated RST that the model predicts."""
        if scoreboard.pending.get(frame):
            return False
        decoded = frames.decode(frame)
        segment = decoded.segment
        if segment is None or not segment.has(frames.TCP_RST):
            return False
        for index, expected in enumerate(self.expected):
            if (expected.src, expected.dst, expected.sport, expected.dport) == \
                    (segment.src, segment.dst, segment.sport, segment.dport):
                del self.expected[index]
                self.seen.append((expected, bytes(frame), tdest, tuser))
                self.scoreboard = scoreboard
                if expected.race is not None:
                    self.before[id(expected)] = {id(outcome) for outcome in expected.race.racing
                                                 if self.left_forwarded(outcome)}
                return True
        return False

    def left_forwarded(self, outcome):
        item = self.scoreboard.items.get(id(outcome)) if self.scoreboard else None
        return (getattr(outcome, "left", False) and item is not None and item.chosen is not None
                and item.chosen[0] == "forward")

    def allowed(self, expected):
        """(sequence, acknowledgment) pairs the specification allows for the choices seen.

        A racing reverse packet counts in the RST exactly when it was decided
        before the reset verdict, that is when it left forwarded, and then it
        left ahead of the RSTs.
        """
        race = expected.race
        if race is None:
            return [(expected.seq, expected.ack)]
        before = self.before.get(id(expected), set())
        final = {id(outcome) for outcome in race.racing if self.left_forwarded(outcome)}
        pairs = []
        for count in range(len(race.racing) + 1):
            prefix = {id(outcome) for outcome in race.racing[:count]}
            if prefix <= before and prefix == final:
                pairs.append(expected.fields(race.ends(count)))
        return pairs

    def final(self, path):
        for expected in self.expected:
            self.errors.append(f"{expected.describe()} never left")
        if self.seen:
            self.dissect(path)
        return self.errors

    def dissect(self, path):
        from scapy.layers.l2 import Ether
        from scapy.utils import wrpcap
        wrpcap(path, [Ether(frame) for _, frame, _, _ in self.seen])
        command = ["tshark", "-r", path, "-o", "tcp.check_checksum:TRUE", "-o",
                   "ip.check_checksum:TRUE", "-o", "tcp.relative_sequence_numbers:FALSE",
                   "-T", "fields", "-E", "separator=|"]
        for name in FIELDS:
            command += ["-e", name]
        try:
            result = subprocess.run(command, capture_output=True, text=True, check=True)
        except (OSError, subprocess.CalledProcessError) as error:
            self.errors.append(f"tshark could not dissect the RSTs: {error}")
            return
        rows = [dict(zip(FIELDS, line.split("|"))) for line in result.stdout.splitlines() if line]
        if len(rows) != len(self.seen):
            self.errors.append(f"tshark gave {len(rows)} rows for {len(self.seen)} RSTs")
        for (expected, frame, tdest, tuser), row in zip(self.seen, rows):
            for problem in compare(expected, frame, tdest, tuser, row, self.allowed(expected)):
                self.errors.append(f"{expected.describe()}: {problem}")

    def summary(self):
        return [f"{expected.describe()}: {len(frame)} bytes" for expected, frame, _, _ in self.seen]


def _number(value):
    try:
        return int(_first(value), 0)
    except ValueError:
        return None


def _mac(text):
    return bytes(int(part, 16) for part in text.split(":")) if text else b""


def compare(expected, frame, tdest, tuser, row, allowed):
    problems = []
    if tdest != rst.RST_TDEST:
        problems.append(f"tdest {tdest}")
    if tuser >> 5 != expected.port:
        problems.append(f"egress port {tuser >> 5}, expected {expected.port}")
    if tuser & 0x1F != rst.RST_REASON:
        problems.append(f"reason {tuser & 0x1F}")
    length = len(rst.frame_bytes(expected, 0, 0))
    if len(frame) != length or _number(row["frame.len"]) != length:
        problems.append(f"frame of {len(frame)} bytes, expected {length}")

    # Ethernet and tags
    if _mac(_first(row["eth.dst"])) + _mac(_first(row["eth.src"])) != expected.macs:
        problems.append(f"MAC addresses {row['eth.dst']} <- {row['eth.src']}")
    tags = rst.vlan_tags(frame)
    if tags != expected.tags:
        problems.append(f"VLAN tags {tags}, expected {expected.tags}")
    # tshark names an 802.1ad service tag apart from an 802.1Q tag
    ids = [int(value) for value in row["vlan.id"].split(",") if value]
    service_ids = [int(value) for value in row["ieee8021ad.id"].split(",") if value]
    if ids != [tci & 0xFFF for tpid, tci in expected.tags if tpid == 0x8100]:
        problems.append(f"tshark VLAN ids {ids}")
    if service_ids != [tci & 0xFFF for tpid, tci in expected.tags if tpid == 0x88A8]:
        problems.append(f"tshark 802.1ad ids {service_ids}")

    # IP header
    if expected.is_v6:
        source, destination, fixed = row["ipv6.src"], row["ipv6.dst"], IPV6_FIELDS
    else:
        source, destination, fixed = row["ip.src"], row["ip.dst"], IPV4_FIELDS
    if not source or _address(_first(source)) != expected.src & (
            (1 << 128) - 1 if expected.is_v6 else 0xFFFFFFFF) \
            or _address(_first(destination)) != expected.dst & (
            (1 << 128) - 1 if expected.is_v6 else 0xFFFFFFFF):
        problems.append(f"addresses {source} -> {destination}")

    # TCP header
    for name, value in list(fixed.items()) + list(TCP_FIELDS.items()):
        if _number(row[name]) != value:
            problems.append(f"{name} {row[name]!r}, expected {value:#x}")
    if (_number(row["tcp.srcport"]), _number(row["tcp.dstport"])) != (expected.sport, expected.dport):
        problems.append(f"ports {row['tcp.srcport']} -> {row['tcp.dstport']}")

    # sequence and acknowledgment, one pair per choice of the racing reverse packets
    seq, ack = _number(row["tcp.seq_raw"]), _number(row["tcp.ack_raw"])
    if not allowed:
        racing = ", ".join(f"{pair[0]:#010x}/{pair[1]:#010x}"
                           for pair in map(expected.fields, expected.race.all_ends()))
        problems.append(f"the racing reverse packets that left forwarded are no prefix of their "
                        f"direction, or left after the RSTs (sequence/acknowledgment {racing})")
    elif (seq, ack) not in allowed:
        problems.append(f"sequence/acknowledgment {seq or 0:#010x}/{ack or 0:#010x}, expected "
                        + " or ".join(f"{one:#010x}/{other:#010x}" for one, other in allowed))

    # every other byte, padding included
    if not problems and bytes(frame) not in [rst.frame_bytes(expected, one, other)
                                             for one, other in allowed]:
        wanted = rst.frame_bytes(expected, seq, ack)
        offsets = [index for index in range(min(len(frame), len(wanted)))
                   if frame[index] != wanted[index]]
        problems.append(f"bytes at offsets {offsets[:8]} differ from the specified RST")
    return problems
