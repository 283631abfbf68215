import subprocess

from model import frames, rst

FIELDS = ["frame.len", "eth.type", "vlan.id", "ieee8021ad.id", "vlan.etype", "ip.src", "ip.dst", "ipv6.src",
          "ipv6.dst", "ip.ttl", "ipv6.hlim", "ip.checksum.status", "tcp.srcport", "tcp.dstport",
          "tcp.seq_raw", "tcp.ack_raw", "tcp.flags", "tcp.len", "tcp.checksum.status"]
ETH_MIN = 60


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


def compare(expected, frame, tdest, tuser, row, allowed):
    problems = []
    if tdest != rst.RST_TDEST:
        problems.append(f"tdest {tdest}")
    if tuser >> 5 != expected.port:
        problems.append(f"egress port {tuser >> 5}, expected {expected.port}")
    if tuser & 0x1F != rst.RST_REASON:
        problems.append(f"reason {tuser & 0x1F}")
    if int(row["frame.len"] or 0) < ETH_MIN:
        problems.append(f"frame of {row['frame.len']} bytes")

    # tags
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

    # addresses and ports
    if expected.is_v6:
        source, destination, ttl = row["ipv6.src"], row["ipv6.dst"], row["ipv6.hlim"]
    else:
        source, destination, ttl = row["ip.src"], row["ip.dst"], row["ip.ttl"]
        if row["ip.checksum.status"] != "1":
            problems.append(f"IPv4 header checksum status {row['ip.checksum.status']!r}")
    if not source or _address(source) != expected.src or _address(destination) != expected.dst:
        problems.append(f"addresses {source} -> {destination}")
    if not ttl or int(_first(ttl)) < rst.RST_TTL_MIN:
        problems.append(f"TTL {ttl!r}")
    if (int(row["tcp.srcport"] or -1), int(row["tcp.dstport"] or -1)) != (expected.sport,
                                                                         expected.dport):
        problems.append(f"ports {row['tcp.srcport']} -> {row['tcp.dstport']}")

    # TCP header
    if row["tcp.checksum.status"] != "1":
        problems.append(f"TCP checksum status {row['tcp.checksum.status']!r}")
    flags = int(row["tcp.flags"], 16) if row["tcp.flags"] else -1
    if flags not in rst.RST_FLAGS:
        problems.append(f"flags {flags:#x}")
    # sequence and acknowledgment, one pair per choice of the racing reverse packets
    seq, ack = int(row["tcp.seq_raw"] or -1), int(row["tcp.ack_raw"] or -1)
    if not allowed:
        racing = ", ".join(f"{pair[0]:#010x}/{pair[1]:#010x}"
                           for pair in map(expected.fields, expected.race.all_ends()))
        problems.append(f"the racing reverse packets that left forwarded are no prefix of their "
                        f"direction, or left after the RSTs (sequence/acknowledgment {racing})")
    elif flags >= 0 and (seq, ack) not in [(one, rst.rst_ack(flags, other)) for one, other in allowed]:
        if seq not in [one for one, other in allowed]:
            problems.append(f"sequence {max(seq, 0):#010x}, expected "
                            + " or ".join(f"{one:#010x}" for one, other in allowed))
        else:
            problems.append(f"acknowledgment {max(ack, 0):#010x}, expected "
                            + " or ".join(f"{rst.rst_ack(flags, other):#010x}"
                                          for one, other in allowed if one == seq))
    if row["tcp.len"] != "0":
        problems.append(f"TCP payload of {row['tcp.len']} bytes")
    return problems
