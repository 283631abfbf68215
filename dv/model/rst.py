import struct
from dataclasses import dataclass, field

from .frames import (ETH_VLAN, RSN_BLOCKED, RSN_RESET_FLOW, RSN_RULE, TCP_ACK, TCP_FIN, TCP_RST,
                     TCP_SYN, ones_sum)

MASK32 = 0xFFFFFFFF
CNT_RST = 59
RSTS_PER_RESET = 2

# FIELDS OF A GENERATED RST
RST_FLAGS = TCP_RST | TCP_ACK
RST_TDEST = 0
RST_REASON = 0
RST_HOP_LIMIT = 64
RST_MIN_FRAME = 60


def seq_lt(a, b):
    return ((a - b) & MASK32) >> 31 == 1


# PER-ENTRY STATE OF NDP_ACT

@dataclass
class ActState:
    end: list = field(default_factory=lambda: [0, 0])
    valid: list = field(default_factory=lambda: [False, False])
    late: list = field(default_factory=list)      # forwarded verdicts held past the next reset
    late_loads: list = field(default_factory=list)  # (direction, N) of verdicts held the same way
    race: object = None                           # RstRace of an open reset race


def state(flow):
    if getattr(flow, "act", None) is None:
        flow.act = ActState()
    return flow.act


def fill(flow):
    """A cache fill clears the reset bit and keeps both ends as the write-back left them.

    The record's end codes and the end table give back every end and valid bit, so the
    model leaves them as they are. A new flow starts with neither end valid.
    """
    state(flow)
    flow.reset_bit = False


def new_connection(flow):
    """The first verdict of a new connection, of either direction, clears the reset bit and
    both valid bits, and no later one clears anything.

    The model clears at the SYN's classing. Every verdict of the old connection comes
    before it and every verdict of the new one after it, so the result is the same in
    whichever order the two directions are decided.
    """
    act = state(flow)
    flow.reset_bit = False
    act.valid = [False, False]


def first_byte(seg):
    return (seg.seq + (1 if seg.has(TCP_SYN) else 0)) & MASK32


def segment_end(seg):
    return (first_byte(seg) + seg.pay_len + (1 if seg.has(TCP_FIN) else 0)) & MASK32


def occupies(seg):
    # an RST leaves N as it is, its data and FIN included
    if seg.has(TCP_RST):
        return False
    return bool(seg.pay_len) or seg.has(TCP_SYN) or seg.has(TCP_FIN)


def forwarded(flow, seg, outcome=None):
    act = state(flow)
    end = segment_end(seg) if occupies(seg) else None
    if outcome is not None:
        outcome.rst_end = end
        outcome.rst_before = (act.end[seg.dir], act.valid[seg.dir])
    if end is None:
        return
    if not act.valid[seg.dir] or seq_lt(act.end[seg.dir], end):
        act.end[seg.dir] = end
    act.valid[seg.dir] = True


# RESET REQUEST AND THE TWO RSTS

@dataclass
class ExpectedRst:
    towards: str              # "receiver" or "sender"
    is_v6: bool
    src: int
    dst: int
    sport: int
    dport: int
    seq: int
    ack: int                  # with the ACK flag
    tags: tuple               # (TPID, TCI) of each VLAN tag of the offending frame
    port: int                 # egress tuser port
    macs: bytes = b""         # destination and source MAC addresses of the RST
    flow_key: tuple = None
    race: object = None       # RstRace when the reverse verdicts race this reset verdict

    def fields(self, ends):
        """Sequence and acknowledgment for the ends (Sr, Ss) of one choice of the race."""
        offending, reverse = ends
        return (offending, reverse) if self.towards == "receiver" else (reverse, offending)

    def describe(self):
        return (f"RST to the {self.towards} {self.sport}->{self.dport} seq {self.seq:#010x} "
                f"ack {self.ack:#010x} port {self.port}")


def vlan_tags(frame):
    tags = []
    offset = 12
    while len(tags) < 2 and int.from_bytes(frame[offset:offset + 2], "big") in ETH_VLAN:
        tags.append((int.from_bytes(frame[offset:offset + 2], "big"),
                     int.from_bytes(frame[offset + 2:offset + 4], "big")))
        offset += 4
    return tuple(tags)


def request(flow, seg, frame):
    """The two RSTs of a reset verdict, from the values copied when it is decided."""
    act = state(flow)
    d, o = seg.dir, 1 - seg.dir
    offending = act.end[d] if act.valid[d] else first_byte(seg)
    reverse = act.end[o] if act.valid[o] else seg.ack
    tags = vlan_tags(frame)
    macs = bytes(frame[0:12])
    # a routed or mobile sender's RSTs use the flow's addresses, not the frame's
    source, destination = seg.flow_src, seg.flow_dst
    to_receiver = ExpectedRst("receiver", seg.is_v6, source, destination, seg.sport, seg.dport,
                              offending, reverse, tags, seg.port ^ 1, macs, flow.key)
    to_sender = ExpectedRst("sender", seg.is_v6, destination, source, seg.dport, seg.sport,
                            reverse, offending, tags, seg.port,
                            macs[6:12] + macs[0:6], flow.key)
    return [to_receiver, to_sender]


def frame_bytes(expected, seq, ack):
    """The RST frame, byte for byte, for one pair of sequence and acknowledgment numbers."""
    ethernet = bytearray(expected.macs)
    for tpid, tci in expected.tags:
        ethernet += struct.pack(">HH", tpid, tci)
    if expected.is_v6:
        source, destination = expected.src.to_bytes(16, "big"), expected.dst.to_bytes(16, "big")
        ethernet += struct.pack(">H", 0x86DD)
        ip = struct.pack(">IHBB", 6 << 28, 20, 6, RST_HOP_LIMIT) + source + destination
        pseudo = source + destination + struct.pack(">IxxxB", 20, 6)
    else:
        source = (expected.src & MASK32).to_bytes(4, "big")
        destination = (expected.dst & MASK32).to_bytes(4, "big")
        ethernet += struct.pack(">H", 0x0800)
        header = struct.pack(">BBHHHBBH", 0x45, 0, 40, 0, 0x4000, RST_HOP_LIMIT, 6, 0)
        header += source + destination
        ip = header[:10] + struct.pack(">H", 0xFFFF - ones_sum(header)) + header[12:]
        pseudo = source + destination + struct.pack(">xBH", 6, 20)
    tcp = struct.pack(">HHIIBBHHH", expected.sport, expected.dport, seq, ack, 5 << 4, RST_FLAGS,
                      0, 0, 0)
    tcp = tcp[:16] + struct.pack(">H", 0xFFFF - ones_sum(pseudo + tcp)) + tcp[18:]
    frame = bytes(ethernet) + ip + tcp
    return frame + bytes(max(0, RST_MIN_FRAME - len(frame)))


# RESET VERDICTS RACING THE REVERSE DIRECTION

class RstRace:
    """The ends a reset verdict may copy while reverse verdicts race it.

    Reverse packets that had not left when the offending packet arrived, and
    reverse packets after it, may each be decided before the reset verdict
    (forwarded, their end copied) or after it (dropped). Verdicts of one
    direction are decided in order, so the forwarded ones are a prefix of
    them. The offending direction's later packets are decided after it.
    """

    def __init__(self, seg, base, offending_fallback, reverse_fallback, racing):
        self.dir = seg.dir
        self.base = base                    # (end, valid) per direction before the racing packets
        self.fallback = (offending_fallback, reverse_fallback)
        self.racing = list(racing)          # reverse outcomes that may count, in decision order
        self.open = True

    def ends(self, count):
        """(Sr, Ss) when the first count racing packets were decided before the reset verdict."""
        d, o = self.dir, 1 - self.dir
        end, valid = self.base[o]
        for outcome in self.racing[:count]:
            if outcome.rst_end is None:
                continue
            if not valid or seq_lt(end, outcome.rst_end):
                end = outcome.rst_end
            valid = True
        offending = self.base[d][0] if self.base[d][1] else self.fallback[0]
        return offending, end if valid else self.fallback[1]

    def all_ends(self):
        return [self.ends(count) for count in range(len(self.racing) + 1)]


def open_race(flow, seg, outcome):
    """A reset verdict in race mode: its RSTs take the set of ends the earlier reverse
    packets and the later ones allow."""
    act = state(flow)
    o = 1 - seg.dir
    earlier = [item for item in outcome.loosened
               if item.direction == (flow.key, o) and hasattr(item, "rst_end")
               and any(action == "forward" for action, reason in item.options)]
    base = [(act.end[0], act.valid[0]), (act.end[1], act.valid[1])]
    if earlier:
        base[o] = earlier[0].rst_before
    race = RstRace(seg, base, first_byte(seg), seg.ack, earlier)
    act.race = race
    for expected in outcome.rsts:
        expected.race = race


def race_verdict(flow, seg, outcome):
    """A verdict decided while the reset verdict of its flow races it."""
    race = state(flow).race
    if race is None or not race.open or seg.dir == race.dir:
        return
    if any(action == "forward" for action, reason in outcome.options or ()):
        outcome.rst_end = segment_end(seg) if occupies(seg) else None
        race.racing.append(outcome)


def close_race(flow):
    act = getattr(flow, "act", None)
    if act is not None and act.race is not None:
        act.race.open = False
        act.race = None


# HOOK FROM THE FLOW MODEL

def verdict(model, flow, seg, outcome, frame):
    """ndp_act's view of one tracked verdict, in verdict order."""
    act = state(flow)
    outcome.rsts = []
    deferred = (flow.key, seg.dir) in getattr(model, "late_directions", ())

    # An end not valid is loaded from the job's N first, whatever the verdict. A verdict
    # decided after the next reset verdict loads it only then, so the RSTs never see it.
    carried = getattr(seg, "carried_n", None)
    if deferred:
        act.late_loads.append((seg.dir, carried))
    else:
        load_end(act, seg.dir, carried)

    if outcome.action == "forward":
        if deferred:
            act.late.append(outcome)
        else:
            forwarded(flow, seg, outcome)
    if outcome.reset and outcome.action != "forward":
        outcome.rsts = request(flow, seg, frame)
        model.counters[CNT_RST] += RSTS_PER_RESET
        for direction, carried in act.late_loads:
            load_end(act, direction, carried)
        for late in act.late:
            late.action, late.reason, late.port = "drop", RSN_RESET_FLOW, late.segment.port
            late.late = True
        act.late, act.late_loads = [], []
    elif getattr(seg, "honoured_rst", False) and honoured_pair(act, seg, outcome):
        # The flow closed when the RST was classed, so both ends get RSTs as for a reset
        # verdict. No reset-flow command goes out and the reset bit stays.
        outcome.rsts = request(flow, seg, frame)
        model.counters[CNT_RST] += RSTS_PER_RESET
    return outcome


def load_end(act, direction, carried):
    if not act.valid[direction] and carried is not None:
        act.end[direction], act.valid[direction] = carried, True


def honoured_pair(act, seg, outcome):
    if outcome.action == "forward":
        # the receiver still expects a segment that was accepted and then dropped
        return act.valid[seg.dir] and act.end[seg.dir] != first_byte(seg)
    return outcome.reason in (RSN_RULE, RSN_BLOCKED)


def late_verdicts(model, key, direction):
    """Verdicts of this direction are decided after the flow's next reset verdict."""
    if not hasattr(model, "late_directions"):
        model.late_directions = set()
    model.late_directions.add((key, direction))


def settle_late(model, outcomes):
    """Counters of verdicts turned into RESET_FLOW drops after the model counted them."""
    from .ndp import CNT_DROP_BASE, CNT_TX
    for outcome in outcomes:
        if getattr(outcome, "late", False):
            model.counters[CNT_TX] -= 1
            model.counters[CNT_DROP_BASE + RSN_RESET_FLOW] += 1
    model.late_directions = set()
