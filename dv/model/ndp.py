from dataclasses import dataclass, field

from . import frames
from . import rst as rst_model
from .frames import (TCP_ACK, TCP_FIN, TCP_RST, TCP_SYN, RSN_NONE, RSN_MIDSTREAM,
                     RSN_TABLE_FULL, RSN_SYN_EST, RSN_RST_INEXACT, RSN_OUT_WINDOW,
                     RSN_OVERLAP, RSN_CLOSED, RSN_FLOW_CAP, RSN_OOO_TABLE, RSN_OOO_POOL,
                     RSN_RULE, RSN_BLOCKED, RSN_RESET_FLOW, RSN_NO_IMAGE)
from .layout import FS_SYN_ONLY, FS_ESTABLISHED, FS_CLOSED

MASK32 = 0xFFFFFFFF
FLOW_CAP_CELLS = 256
ALWAYS_DROP = range(16, 24)

RA_ALERT, RA_DROP, RA_BLOCK, RA_RESET = range(4)
ALERT_MATCH, ALERT_RESTART, ALERT_HALT = 1, 2, 3
UNTRACKED_FLOW_ID = 0xFFFFFFFF        # flow id in the alerts of an untracked packet
MS_PICKUP, MS_REASON = range(2)    # any non-zero POLICY.midstream gives reason MIDSTREAM

# counter indices
CNT_RX, CNT_TX, CNT_HOST, CNT_ALERT, CNT_ALERT_LOST, CNT_RESTART, CNT_HIT, CNT_MISS = range(8)
CNT_DROP_BASE = 8
CNT_HOST_BASE = 32
CNT_TABLE_ERROR, CNT_HELD, CNT_AGED, CNT_RST = range(56, 60)
COUNTERS = 60

# out-of-order table
OOO_SEGMENTS = 8                  # held segments a direction
OOO_PIN_WAYS = 3                  # ways of a set that held segments may pin
OOO_ENTRY_CELLS = 220             # held cells of one cache entry, a largest frame short of the cap

# aging sweep
MARK_TICKS = 1 << 16              # least ticks between two marking passes

# Choices the specification leaves open. The first reason of each tuple is the
# model's prediction; the tests accept any of them.
OOO_OVERLAP_REASONS = (RSN_OVERLAP, RSN_OOO_TABLE)     # overlaps a held segment
HOLD_TIMEOUT_REASONS = (RSN_OOO_TABLE, RSN_OOO_POOL)   # freed by TIMEOUT_HOLD
CLOSE_FREE_REASONS = (RSN_CLOSED, RSN_OOO_TABLE)       # freed when its flow closes


def seq_lt(a, b):
    return ((a - b) & MASK32) >> 31 == 1


def seq_le(a, b):
    return a == b or seq_lt(a, b)


# TOEPLITZ HASH

def toeplitz(hash_key, data):
    """hash_key is the 320-bit number whose top byte is key byte 0."""
    result = 0
    bits = len(data) * 8
    value = int.from_bytes(data, "big")
    for index in range(bits):
        if value >> (bits - 1 - index) & 1:
            result ^= hash_key >> (320 - 32 - index) & MASK32
    return result


_TOEPLITZ_TABLES = {}


def toeplitz_fast(hash_key, data):
    """The same hash by a table of each byte position and value, built once per key."""
    table = _TOEPLITZ_TABLES.get((hash_key, len(data)))
    if table is None:
        table = [[toeplitz_byte(hash_key, position, value) for value in range(256)]
                 for position in range(len(data))]
        _TOEPLITZ_TABLES[(hash_key, len(data))] = table
    result = 0
    for position, value in enumerate(data):
        result ^= table[position][value]
    return result


def toeplitz_byte(hash_key, position, value):
    result = 0
    for bit in range(8):
        if value >> (7 - bit) & 1:
            result ^= hash_key >> (320 - 32 - (8 * position + bit)) & MASK32
    return result


def key_bytes(key):
    addr_lo, addr_hi, port_lo, port_hi = key
    return (addr_lo.to_bytes(16, "big") + addr_hi.to_bytes(16, "big")
            + port_lo.to_bytes(2, "big") + port_hi.to_bytes(2, "big"))


def hold_span(seq, length, flags):
    """Sequence range a held segment occupies; a zero-length FIN or RST takes its own number."""
    return seq, (seq + max(length + (1 if flags & TCP_FIN else 0), 1)) & MASK32


def spans_overlap(first, second):
    return seq_lt(first[0], second[1]) and seq_lt(second[0], first[1])


def pool_fits(used, cells, cap):
    return used + cells <= cap


def release_due(head_seq, nxt):
    """A held head re-enters once N reaches it; one below N is classed again as an overlap."""
    return seq_le(head_seq, nxt)


def age_window(timeout, prescale, buckets, interval, pass_cycles=None, since_start=None,
               marks=True, held=False):
    """Idle cycles below which a way is never retired, and past which it surely is.

    Last-seen times are kept in ticks, so a way can be judged one tick early or
    late, and the sweep reaches its bucket once a pass. The modulo rule retires
    a way while its idle ticks lie between the timeout and 2^16, which a visit
    surely hits only when that window is longer than a pass. Past it the age
    mark retires the way: the first marking pass after its last packet marks
    it and the next one retires it. Marking passes start at most 2^16 ticks
    and three passes apart, so a way idle since before the first pass
    (since_start, cycles from its last packet to that pass) goes by the end of
    the second marking pass, and any other idle way by the end of the third.
    Held segments carry no mark (marks False).

    A way pinned by held segments alone (held True) has them freed by the
    visit that would have retired it and is retired by the next visit that
    finds it idle, one pass later by the modulo rule or one marking round
    later by the mark.
    """
    tick = prescale + 1
    passing = buckets * interval if pass_cycles is None else pass_cycles
    visits = 2 if held else 1
    never = min(max(timeout - 1, 0), MARK_TICKS - 1) * tick
    if not marks or (MARK_TICKS - 2 - timeout) * tick > visits * passing + 200:
        return never, (timeout + 2) * tick + visits * passing + 200
    marking = MARK_TICKS * tick + 3 * passing + tick
    if since_start is not None:
        return never, since_start + visits * marking + passing + 200
    return never, (visits + 1) * marking + 2 * passing + 200


def crc32c(data, crc=0):
    crc ^= MASK32
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = crc >> 1 ^ (0x82F63B78 if crc & 1 else 0)
    return crc ^ MASK32


# CONFIGURATION

@dataclass
class Config:
    ttl_floor: int = 0
    fail_closed: bool = False
    midstream: int = MS_PICKUP
    class_host: int = 0
    bucket_log2: int = 8
    hash_key: int = 0
    generation: int = 0
    start_state: int = 0
    quantum: int = 2048
    cache_sets: int = 1024
    ooo_directions: int = 64
    ooo_pool_cells: int = 512
    time_prescale: int = 0xFFFF
    timeout_est: int = 0xFFFF
    timeout_syn: int = 0xFFFF
    timeout_closed: int = 0xFFFF
    timeout_hold: int = 0xFFFF
    sweep_interval: int = 0
    sweep_pass: int = None        # cycles a pass may take at most, by default one interval a bucket
    sweep_start: int = None       # cycle of the first pass after reset

    def host(self, reason):
        if reason in ALWAYS_DROP:
            return False
        return bool(self.class_host >> reason & 1)


# FLOW STATE

@dataclass
class TcpDir:
    nxt: int = 0
    wre: int = 0
    wscale: int = 0
    wscale_ok: bool = False
    ack_seen: bool = False
    syn_seen: bool = False
    fin_seen: bool = False
    fin_acked: bool = False
    port: int = 0
    scan_reset: bool = False
    rec_start: list = field(default_factory=lambda: [0] * 4)
    rec_len: list = field(default_factory=lambda: [0] * 4)


@dataclass
class RecScan:
    crc: int = 0
    start_state: int = 0
    cur_gen: bool = False


@dataclass
class ScanDir:
    state: int = 0
    gen: int = 0
    restarted: bool = False
    blocked: bool = False
    point: int = 0
    stream: bytearray = field(default_factory=bytearray)   # scanned payload since the last restart
    stream_seq: int = None                                  # sequence of stream[0]
    restarts: int = 0
    epoch: int = 0                                          # changes at every restart
    rec: list = field(default_factory=lambda: [RecScan() for _ in range(4)])


@dataclass(eq=False)
class Flow:
    key: tuple
    bucket: int
    way: int
    state: int
    last_seen: int
    tcp: list = field(default_factory=lambda: [TcpDir(), TcpDir()])
    scan: list = field(default_factory=list)
    reset_bit: bool = False
    reset_race: bool = False
    reset_dir: int = 0
    recent: list = field(default_factory=list)       # outcomes that may still be undecided
    last_cycle: int = 0
    held: list = field(default_factory=lambda: [[], []])    # per direction, in sequence order
    released: list = field(default_factory=lambda: [[], []])
    release_base: list = field(default_factory=lambda: [0, 0])
    since_fill: list = field(default_factory=list)   # outcomes since the model's last fill
    fill_settled: bool = False                        # one of them has left
    busy: bool = False                                # a packet since the block was last quiet
    races: int = 0                                    # reset verdicts raced so far
    evicted: bool = False                             # the testbench saw its write-back
    cells: int = None                                 # entry's cell count, while it is followed

    @property
    def flow_id(self):
        return self.bucket * 4 + self.way


# OUTCOMES

@dataclass
class Covered:
    slots: list               # covered records in sequence order
    lengths: list
    next_slot: int = None     # record starting where the last covered one ends
    at_n: bool = False        # the last covered one ends at N


@dataclass(eq=False)
class Held:
    seg: object
    span: tuple
    outcome: object
    cells: int
    cycle: int


@dataclass
class Alert:
    kind: int                 # 1 match, 2 restart, 3 halt
    is_v6: bool = False
    dir: int = 0
    port: int = 0
    action: int = 0
    overflow: bool = False
    index: int = 0
    gen: int = 0
    rule: int = 0
    offset: int = 0
    seq: int = 0
    sport: int = 0
    dport: int = 0
    flow_id: int = 0
    src: int = 0
    dst: int = 0
    optional: bool = False    # past a block point in the same packet

    def fields(self):
        if self.kind in (ALERT_RESTART, ALERT_HALT):
            return (self.kind, self.dir, self.port, self.gen, self.flow_id)
        return (1, self.is_v6, self.dir, self.port, self.action, self.overflow, self.index,
                self.gen, self.rule, self.offset, self.seq, self.sport, self.dport,
                self.flow_id, self.src, self.dst)


@dataclass
class Outcome:
    action: str               # "forward", "host", "drop"
    reason: int = RSN_NONE
    port: int = 0             # egress tuser port
    alerts: list = field(default_factory=list)
    segment: object = None
    flow: object = None
    direction: tuple = None   # (flow key, dir) of a tracked or untracked segment
    kind: str = ""            # scan kind
    tracked: bool = False
    differs: bool = False     # accepted retransmission whose bytes differ from those scanned
    options: list = None      # (action, reason) pairs the specification allows, the first predicted
    released: list = field(default_factory=list)   # earlier held outcomes settled by this frame
    loosened: list = field(default_factory=list)   # earlier outcomes made free by this frame

    @property
    def tdest(self):
        return 1 if self.action == "host" else 0

    @property
    def tuser(self):
        return self.port << 5 | self.reason


# MODEL

class Model:
    def __init__(self, config=None, dfa=None, time_source=None):
        self.config = config or Config()
        self.dfa = dfa
        self.flows = {}             # key -> Flow
        self.buckets = {}           # bucket -> [Flow or None] * 4
        self.cache = {}             # set -> cached flows, least recently used first
        self.counters = [0] * COUNTERS
        self.flexible = []          # counter events of free outcome: tuples of indices, None for none
        self.clock = 0
        self.time_source = time_source or (lambda: self.clock)
        self.ooo_table = True
        self.epochs = 0
        self.taken_over = []        # (lost flow, key of the new flow)
        self.table_error = False
        self.reset_races = False    # True: later packets of a reset flow take the allowed set
        self.pin_races = False      # True: a SYN on a closed busy flow may meet its pins
        self.settled = []           # held outcomes settled outside process()
        self.retired = []
        self.lookups_free = 0       # lookups that may count as a hit or as a miss
        self.set_keys = {}          # set -> keys installed since the last table clear
        self.scan_halted = dfa is None

    # table and image commands
    def table_clear(self):
        self.table_error = False
        self.flows.clear()
        self.buckets.clear()
        self.cache.clear()
        self.set_keys.clear()
        self.table_error = False

    def image_loaded(self, dfa):
        self.dfa = dfa
        self.config.generation = (self.config.generation + 1) & 0xFF
        self.config.start_state = dfa.start
        self.scan_halted = False

    def image_load_failed(self, in_pause):
        """A load stopped by an error: halted only when the error came during its pause.

        Generation, start state and the tables in use stay as they were.
        """
        if in_pause:
            self.scan_halted = True

    def error_response(self):
        """A flow-table read or write answered with an error: misses act as a full table."""
        self.counters[CNT_TABLE_ERROR] += 1
        self.table_error = True

    def reset(self):
        self.table_error = False
        self.counters = [0] * COUNTERS
        self.flexible = []
        self.config.generation = 0
        self.config.start_state = 0
        self.dfa = None
        self.scan_halted = True
        self.cache.clear()
        self.set_keys.clear()
        self.lookups_free = 0

    # TABLE ERRORS AND AGING

    def flow_table_error(self, responses=1, beats=1):
        """An error response: misses take the table-full policy until the next table clear.

        The specification counts error responses; a read burst may be counted
        once or once a beat, so the beats past the first are counted as free.
        """
        self.table_error = True
        self.counters[CNT_TABLE_ERROR] += responses
        self.flexible += [(CNT_TABLE_ERROR, None)] * (responses * (beats - 1))

    def timeout_of(self, flow):
        config = self.config
        return {FS_SYN_ONLY: config.timeout_syn, FS_ESTABLISHED: config.timeout_est,
                FS_CLOSED: config.timeout_closed}[flow.state]

    def sweep(self, now=None):
        """Retire every way idle past its timeout; a way in the uncertain window is an error.

        The held segments of an idle way are freed with OOO_TABLE one visit
        before the way is retired, so a way whose segments are surely freed
        but which may not be retired yet is freed here and counted unsure.
        """
        now = self.time_source() if now is None else now
        config = self.config
        retired, unsure = [], []
        if not config.sweep_interval:
            return retired, unsure
        for flow in list(self.flows.values()):
            held = any(flow.held)
            since_start = None
            if config.sweep_start is not None and flow.last_cycle <= config.sweep_start:
                since_start = config.sweep_start - flow.last_cycle
            window = (self.timeout_of(flow), config.time_prescale, 1 << config.bucket_log2,
                      config.sweep_interval, config.sweep_pass, since_start)
            never, surely = age_window(*window, held=held)
            idle = now - flow.last_cycle
            if idle >= surely:
                retired.append(flow)
            elif idle > never:
                unsure.append(flow)
                if held and idle >= age_window(*window)[1]:
                    self.free_idle(flow)
        for flow in retired:
            self.free_idle(flow)
            self.retire(flow)
        return retired, unsure

    def free_idle(self, flow):
        """Held segments of a way that the sweep found idle, freed with OOO_TABLE."""
        for side in flow.held:
            for held in side:
                self._settle_drop(held.outcome, (RSN_OOO_TABLE,))
                self.settled.append(held.outcome)
            side.clear()

    def retire(self, flow):
        del self.flows[flow.key]
        self.buckets[flow.bucket][flow.way] = None
        entries = self._set_of(flow)
        if flow in entries:
            entries.remove(flow)
        self.counters[CNT_AGED] += 1
        self.retired.append(flow)

    def uncache(self, flow):
        """The testbench saw the block evict this flow (its write-back left)."""
        entries = self._set_of(flow)
        if flow in entries:
            entries.remove(flow)
        flow.evicted = True

    # HELD SEGMENTS

    def held_cells(self):
        return sum(held.cells for flow in self.flows.values() for side in flow.held for held in side)

    def held_directions(self):
        return sum(1 for flow in self.flows.values() for side in flow.held if side)

    def expire_holds(self, now=None):
        """Free every held segment older than TIMEOUT_HOLD by the same window as the sweep."""
        now = self.time_source() if now is None else now
        config = self.config
        never, surely = age_window(config.timeout_hold, config.time_prescale, 0, 0, marks=False)
        freed, unsure = [], []
        for flow in list(self.flows.values()):
            for side in flow.held:
                for held in list(side):
                    if now - held.cycle >= surely:
                        side.remove(held)
                        self._settle_drop(held.outcome, HOLD_TIMEOUT_REASONS)
                        self.settled.append(held.outcome)
                        freed.append(held)
                    elif now - held.cycle > never:
                        unsure.append(held)
        return freed, unsure

    # PER-FLOW CAP

    def count_cells(self, key):
        """Follow the entry's cell count from 0, for the per-flow cap.

        The model does not time verdicts, so it cannot say when cells leave the
        count. A test calls this once every earlier frame of the flow has left,
        and only while it knows that no verdict of the flow comes until it calls
        stop_counting_cells.
        """
        self.flows[key].cells = 0

    def stop_counting_cells(self, key):
        flow = self.flows.get(key)
        if flow is not None:
            flow.cells = None

    def take_settled(self):
        settled, self.settled = self.settled, []
        return settled

    def bucket_of(self, key):
        value = toeplitz_fast(self.config.hash_key, key_bytes(key))
        return value & ((1 << self.config.bucket_log2) - 1)

    # one frame, in ingress order
    def process(self, frame, port=0, mac_error=False):
        self.clock += 1
        self.frame = frame
        self.counters[CNT_RX] += 1
        decoded = frames.decode(frame, mac_error=mac_error, ttl_floor=self.config.ttl_floor,
                                port=port)
        if decoded.bypass:
            outcome = Outcome("forward", RSN_NONE, port ^ 1)
        elif decoded.reason != RSN_NONE:
            outcome = self._class(decoded.reason, port)
        else:
            outcome = self._segment(decoded.segment)
        outcome.segment = outcome.segment or decoded.segment
        if outcome.action != "held":
            self._count(outcome)
        return outcome

    def _class(self, reason, port):
        if self.config.host(reason):
            return Outcome("host", reason, port)
        return Outcome("drop", reason, port)

    def _count(self, outcome):
        if outcome.options:
            # free outcomes are counted by the scoreboard once it has seen which one left
            for alert in outcome.alerts:
                if not alert.optional:
                    self.counters[CNT_ALERT] += 1
            return
        if outcome.action == "forward":
            self.counters[CNT_TX] += 1
        elif outcome.action == "host":
            self.counters[CNT_HOST] += 1
            self.counters[CNT_HOST_BASE + outcome.reason] += 1
        else:
            self.counters[CNT_DROP_BASE + outcome.reason] += 1
        for alert in outcome.alerts:
            if not alert.optional:
                self.counters[CNT_ALERT] += 1

    # FLOW LOOKUP

    def _segment(self, seg):
        flow = self.flows.get(seg.key)
        if flow is not None and not self.cached(flow) and self.table_error:
            self._count_lookup(flow, False)
            return self._full(seg)
        if flow is not None:
            self._touch(flow)
            flow.last_cycle = self.time_source()
            self._reentry_race(seg, flow)
            racing = flow.reset_race
            pinned = self.pin_races and flow.busy
            flow.busy = True
            outcome = self._settle(seg, flow, self._tcp(seg, flow, "hit"))
            if getattr(seg, "new_connection", False) and pinned:
                # the old connection's packets may still pin the entry
                outcome.options = [(outcome.action, outcome.reason), ("drop", RSN_CLOSED)]
            racing = racing and flow.reset_race
            if racing and outcome.options is None and outcome.action != "held":
                outcome.options = [(outcome.action, outcome.reason), ("drop", RSN_CLOSED)]
                if outcome.action == "drop" and outcome.reason == RSN_CLOSED:
                    outcome.options = None
            if racing and outcome.options and ("drop", RSN_CLOSED) in outcome.options:
                outcome.closed_group = (flow.key, flow.races)
            if self.reset_races:
                flow.recent = [earlier for earlier in flow.recent
                               if not getattr(earlier, "left", False)] + [outcome]
            if not flow.fill_settled:
                flow.since_fill.append(outcome)
            return outcome
        self._count_lookup(None, False)
        bucket = self.bucket_of(seg.key)
        ways = self.buckets.setdefault(bucket, [None] * 4)
        syn = seg.has(TCP_SYN) and not seg.has(TCP_ACK)
        if not syn and self.config.midstream != MS_PICKUP:
            return self._class(RSN_MIDSTREAM, seg.port)
        if self.table_error:
            return self._full(seg)
        way = self._allocate(ways)
        if way is None:
            return self._full(seg)
        victim = ways[way]
        if victim is not None:
            del self.flows[victim.key]
            self.taken_over.append((victim, seg.key))
        flow = Flow(key=seg.key, bucket=bucket, way=way, last_seen=self.clock,
                    state=FS_SYN_ONLY if syn else FS_ESTABLISHED)
        flow.last_cycle = self.time_source()
        flow.busy = True
        flow.scan = [self._fresh_scan(), self._fresh_scan()]
        ways[way] = flow
        self.flows[seg.key] = flow
        self._install(flow)
        if syn:
            outcome = self._settle(seg, flow, self._tcp(seg, flow, "new"))
        else:
            flow.scan[0].restarted = flow.scan[1].restarted = True
            outcome = self._settle(seg, flow, self._tcp(seg, flow, "pickup"))

        # a later reset verdict of the other direction can be decided ahead of this one
        if self.reset_races:
            flow.recent = [outcome]
        flow.since_fill.append(outcome)
        return outcome

    def _full(self, seg):
        if self.config.fail_closed:
            return self._class(RSN_TABLE_FULL, seg.port)
        return self._untracked(seg)

    def _reentry_race(self, seg, flow):
        """A segment beyond the N of the last gap filler may meet its released heads still held.

        It is then held too and re-enters behind them, with the same outcome, so
        only the count of segments taken into the table is free.
        """
        direction = seg.dir
        waiting = [outcome for outcome in flow.released[direction]
                   if outcome.action != "drop" and not getattr(outcome, "left", False)]
        flow.released[direction] = waiting
        carries = seg.pay_len or seg.has(TCP_FIN) or seg.has(TCP_RST)
        if waiting and carries and seq_lt(flow.release_base[direction], seg.seq):
            self.flexible.append((CNT_HELD, None))

    # release and cover of held heads, and the freeing of a closed flow's held segments
    def _settle(self, seg, flow, outcome):
        direction = seg.dir
        first = True
        while flow.state != FS_CLOSED or getattr(outcome, "reset", False):
            side = flow.held[direction]
            nxt = flow.tcp[direction].nxt
            if not side or not release_due(side[0].span[0], nxt):
                break
            if first:
                flow.release_base[direction] = nxt
                first = False

            # a job that moved N past a held start covers that segment
            if seq_lt(side[0].span[0], nxt):
                held = side.pop(0)
                self._cover(held)
                outcome.released.append(held.outcome)
                continue
            if flow.state == FS_CLOSED or getattr(outcome, "reset", False):
                break

            held = side.pop(0)
            flow.released[direction].append(held.outcome)
            result = self._tcp(held.seg, flow, "reentry")
            if result.action == "held":
                # a segment is never held twice
                result = self._reject(held.seg, RSN_OOO_TABLE, flow)
            self._copy_into(held.outcome, result)
            self._count(held.outcome)
            outcome.released.append(held.outcome)
        if flow.state == FS_CLOSED:
            self._free_closed(flow, outcome, direction)
        return outcome

    def _cover(self, held):
        reason = RSN_RST_INEXACT if held.seg.has(TCP_RST) else RSN_OVERLAP
        outcome = held.outcome
        outcome.action = "host" if self.config.host(reason) else "drop"
        outcome.reason = reason
        outcome.port = held.seg.port
        self._count(outcome)

    def _free_closed(self, flow, outcome, direction):
        # The head at N was marked by the job, and each segment it releases in turn, and so
        # on along a gapless chain, may be accepted before the reset-flow write.
        marked = []
        if getattr(outcome, "reset", False):
            end = flow.tcp[direction].nxt
            for held in flow.held[direction]:
                if held.span[0] != end:
                    break
                marked.append(held)
                end = held.span[1]
        for side in flow.held:
            for held in side:
                reasons = CLOSE_FREE_REASONS + ((RSN_RESET_FLOW,) if held in marked else ())
                self._settle_drop(held.outcome, reasons)
                outcome.released.append(held.outcome)
            side.clear()

    @staticmethod
    def _copy_into(target, source):
        released = target.released
        target.__dict__.update(source.__dict__)
        target.released = released

    def _settle_drop(self, outcome, reasons):
        outcome.action, outcome.reason = "drop", reasons[0]
        outcome.port = outcome.segment.port if outcome.segment else 0
        if len(reasons) > 1:
            outcome.options = [("drop", reason) for reason in reasons]
        self._count(outcome)

    def _hold(self, seg, flow):
        config = self.config
        side = flow.held[seg.dir]
        span = hold_span(seg.seq, seg.pay_len, seg.flags)
        if any(spans_overlap(span, held.span) for held in side):
            outcome = self._reject(seg, OOO_OVERLAP_REASONS[0], flow)
            outcome.options = [("host" if config.host(reason) else "drop", reason)
                               for reason in OOO_OVERLAP_REASONS]
            return outcome
        if not side and self.held_directions() >= config.ooo_directions:
            return self._reject(seg, RSN_OOO_TABLE, flow)
        if not any(flow.held):
            pinned = [entry for entry in self._set_of(flow) if any(entry.held)]
            if len(pinned) >= OOO_PIN_WAYS:
                return self._reject(seg, RSN_OOO_TABLE, flow)
        if len(side) >= OOO_SEGMENTS:
            return self._reject(seg, RSN_OOO_TABLE, flow)
        cells = seg.cells
        entry_cells = sum(held.cells for each in flow.held for held in each)
        if entry_cells + cells > OOO_ENTRY_CELLS:
            return self._reject(seg, RSN_OOO_TABLE, flow)
        if not pool_fits(self.held_cells(), cells, config.ooo_pool_cells):
            return self._reject(seg, RSN_OOO_POOL, flow)
        outcome = Outcome("held", RSN_NONE, seg.port, flow=flow, direction=(seg.key, seg.dir),
                          tracked=True, segment=seg)
        position = 0
        while position < len(side) and seq_lt(side[position].span[0], span[0]):
            position += 1
        seg.raw = self.frame        # a released reset verdict builds its RSTs from its own frame
        side.insert(position, Held(seg, span, outcome, cells, self.time_source()))
        self.counters[CNT_HELD] += 1
        return outcome

    def _allocate(self, ways):
        # only a SYN-only way held in DRAM alone can be taken over, the oldest first
        free = [index for index, flow in enumerate(ways) if flow is None]
        syn_only = sorted((flow.last_seen, index) for index, flow in enumerate(ways)
                          if flow is not None and flow.state == FS_SYN_ONLY
                          and not self.cached(flow))
        if len(syn_only) >= 2:
            return syn_only[0][1]
        if free:
            return free[0]
        if syn_only:
            return syn_only[0][1]
        return None

    # CONTEXT CACHE

    def _set_of(self, flow):
        return self.cache.setdefault(flow.bucket % self.config.cache_sets, [])

    def cached(self, flow):
        return flow in self._set_of(flow)

    def _touch(self, flow):
        flow.last_seen = self.clock
        entries = self._set_of(flow)
        if flow in entries:
            self._count_lookup(flow, True)
            entries.remove(flow)
            entries.append(flow)
        else:
            self._count_lookup(flow, False)
            self._install(flow)

    def _count_lookup(self, flow, hit):
        """Counter 6 or 7 for one lookup, or a free count where the model cannot tell.

        The first packet of an unknown flow always misses. Later packets of a
        flow miss while its fill is in flight, and the model does not follow
        fill timing, so a lookup is certain only once a packet of the flow since
        its last fill has left. Eviction is certain only where the testbench saw
        the write-back, and it cannot happen in a set that has had at most four
        flows installed since the table clear. The aging sweep makes every known
        flow uncertain.
        """
        if flow is None:
            sure = True
        elif flow.evicted and not hit:
            sure = True
        else:
            crowded = len(self.set_keys.get(flow.bucket % self.config.cache_sets, ())) > 4
            if not flow.fill_settled and any(getattr(outcome, "left", False)
                                             for outcome in flow.since_fill):
                flow.fill_settled, flow.since_fill = True, []
            settled = flow.fill_settled
            sure = settled and not crowded and not self.config.sweep_interval
        if sure:
            self.counters[CNT_HIT if hit else CNT_MISS] += 1
        else:
            self.lookups_free += 1

    def _install(self, flow):
        # only pins of held segments are modelled: other packets are taken as gone
        entries = self._set_of(flow)
        if len(entries) == 4:
            unpinned = [entry for entry in entries if not any(entry.held)]
            syn_only = [entry for entry in unpinned if entry.state == FS_SYN_ONLY]
            entries.remove(syn_only[0] if syn_only else unpinned[0])
        entries.append(flow)
        self.set_keys.setdefault(flow.bucket % self.config.cache_sets, set()).add(flow.key)
        flow.since_fill, flow.fill_settled = [], False
        flow.evicted = False
        rst_model.fill(flow)

    def _fresh_scan(self):
        self.epochs += 1
        return ScanDir(state=self.config.start_state, gen=self.config.generation, epoch=self.epochs)

    # TCP RULES

    def _reject(self, seg, reason, flow):
        outcome = self._class(reason, seg.port)
        outcome.flow = flow
        outcome.direction = (seg.key, seg.dir)
        outcome.tracked = True
        return outcome

    def _tcp(self, seg, flow, status):
        d, o = seg.dir, 1 - seg.dir
        td, to = flow.tcp[d], flow.tcp[o]
        syn, ack = seg.has(TCP_SYN), seg.has(TCP_ACK)
        fin, rst = seg.has(TCP_FIN), seg.has(TCP_RST)
        seq, length = seg.seq, seg.pay_len
        job_seq = (seq + (1 if syn else 0)) & MASK32

        if status == "pickup":
            td.nxt, td.syn_seen, td.port = seq, True, seg.port

        # rule 1, closed flow
        if flow.state == FS_CLOSED:
            if syn and not ack:
                flow.tcp = [TcpDir(scan_reset=True), TcpDir(scan_reset=True)]
                td, to = flow.tcp[d], flow.tcp[o]
                flow.state = FS_SYN_ONLY
                rst_model.new_connection(flow)
                seg.new_connection = True

                # holding the only pin, the SYN comes after the reset-flow write
                if flow.reset_race:
                    flow.reset_race = False
                    rst_model.close_race(flow)
            else:
                return self._reject(seg, RSN_CLOSED, flow)

        # the N a job carries to ndp_act, when its direction was synchronized before it (the
        # SYN of a new connection carries none)
        seg.carried_n = td.nxt if td.syn_seen else None

        # rule 2, RST
        if rst:
            honoured = ((td.syn_seen and seq == td.nxt)
                        or (not td.syn_seen and ack and seg.ack == to.nxt))
            if honoured:
                # closed at classing, ahead of the scan; its data is in order but takes no
                # record slot and leaves N, W and the cell count alone
                flow.state = FS_CLOSED
                seg.honoured_rst = True
                return self._job(seg, flow, "inorder" if length else "empty", job_seq)
            if td.syn_seen and seq_lt(td.nxt, seq) and seq_le(seq, td.wre):
                return self._hold(seg, flow)
            return self._reject(seg, RSN_RST_INEXACT, flow)

        # rule 3, SYN
        if syn:
            if not td.syn_seen and not ack and not to.syn_seen:
                td.syn_seen = True
                td.nxt = (seq + 1 + length + (1 if fin else 0)) & MASK32
                td.port = seg.port
                td.wscale = seg.wscale or 0
                td.wscale_ok = seg.wscale is not None
                td.wre = (td.nxt + 65535) & MASK32
                td.fin_seen = fin
                slot = self._take_record(td, job_seq, length)
                return self._job(seg, flow, "inorder" if length else "empty", job_seq, slot)
            if not td.syn_seen and ack and to.syn_seen:
                if seg.ack != to.nxt:
                    return self._reject(seg, RSN_OUT_WINDOW, flow)
                td.syn_seen = True
                td.nxt = (seq + 1 + length) & MASK32
                td.port = seg.port
                td.wscale = seg.wscale or 0
                scaling = to.wscale_ok and seg.wscale is not None
                td.wscale_ok = to.wscale_ok = scaling
                if not scaling:
                    td.wscale = to.wscale = 0
                td.wre = (td.nxt + 65535) & MASK32
                to.ack_seen = True
                to.wre = (seg.ack + seg.window) & MASK32
                self._state(flow)
                slot = self._take_record(td, job_seq, length)
                return self._job(seg, flow, "inorder" if length else "empty", job_seq, slot)
            if td.syn_seen and ((seq + 1) & MASK32) == td.nxt:
                return self._job(seg, flow, "empty", job_seq)
            return self._reject(seg, RSN_SYN_EST, flow)

        # rule 4, unsynchronized direction
        if not td.syn_seen:
            if flow.state == FS_ESTABLISHED:
                td.nxt, td.syn_seen, td.port = seq, True, seg.port
                seg.carried_n = seq
            else:
                return self._reject(seg, RSN_OUT_WINDOW, flow)

        # rule 5, ACK check
        if ack and to.syn_seen and not seq_le(seg.ack, to.nxt):
            return self._reject(seg, RSN_OUT_WINDOW, flow)

        # rule 6, sequence
        end = (seq + length) & MASK32
        if seq == td.nxt:
            if td.ack_seen and not seq_le(end, td.wre):
                return self._reject(seg, RSN_OUT_WINDOW, flow)
            if (length or fin) and flow.cells is not None \
                    and flow.cells + seg.cells > FLOW_CAP_CELLS:
                return self._reject(seg, RSN_FLOW_CAP, flow)
            td.nxt = (end + (1 if fin else 0)) & MASK32
            td.fin_seen |= fin
            slot = self._take_record(td, seq, length)
            self._ack(seg, flow)
            return self._job(seg, flow, "inorder" if length else "empty", job_seq, slot)
        if length == 0 and not fin:
            if seq_le(seq, td.wre) or not td.ack_seen:
                self._ack(seg, flow)
                return self._job(seg, flow, "empty", job_seq)
            return self._reject(seg, RSN_OUT_WINDOW, flow)
        if length == 0 and fin and td.fin_seen and ((seq + 1) & MASK32) == td.nxt:
            return self._job(seg, flow, "empty", job_seq)
        if seq_lt(td.nxt, seq) and (not td.ack_seen or seq_le(end, td.wre)):
            return self._hold(seg, flow)
        if seq_lt(seq, td.nxt):
            covered = self._covered(td, seq, length)
            if covered is None:
                return self._reject(seg, RSN_OVERLAP, flow)
            return self._job(seg, flow, "retrans", job_seq, covered=covered)
        return self._reject(seg, RSN_OUT_WINDOW, flow)

    @staticmethod
    def _take_record(td, start, length):
        if not length:
            return None
        for slot in range(4):
            if td.rec_len[slot] == 0:
                td.rec_start[slot], td.rec_len[slot] = start, length
                return slot
        return None

    @staticmethod
    def _covered(td, seq, length):
        """Records covering seq .. seq + length back to back, with what follows the last one."""
        def starting_at(position):
            for slot in range(4):
                if td.rec_len[slot] and td.rec_start[slot] == position:
                    return slot
            return None

        end = (seq + length) & MASK32
        if not length or not seq_le(end, td.nxt):
            return None
        slots, covered = [], 0
        while covered < length and len(slots) < 4:
            slot = starting_at((seq + covered) & MASK32)
            if slot is None:
                return None
            slots.append(slot)
            covered += td.rec_len[slot]
        if covered != length:
            return None
        return Covered(slots=slots, lengths=[td.rec_len[slot] for slot in slots],
                       next_slot=starting_at(end), at_n=end == td.nxt)

    def _ack(self, seg, flow):
        d, o = seg.dir, 1 - seg.dir
        td, to = flow.tcp[d], flow.tcp[o]
        if seg.has(TCP_ACK):
            shift = td.wscale if td.wscale_ok else 0
            to.wre = (seg.ack + (seg.window << shift)) & MASK32
            if to.syn_seen:
                to.ack_seen = True
            for slot in range(4):
                if to.rec_len[slot] and seq_le((to.rec_start[slot] + to.rec_len[slot]) & MASK32,
                                               seg.ack):
                    to.rec_len[slot] = 0
            if to.fin_seen and seg.ack == to.nxt:
                to.fin_acked = True
        self._state(flow)

    def _state(self, flow):
        if flow.state == FS_SYN_ONLY and flow.tcp[0].ack_seen and flow.tcp[1].ack_seen:
            flow.state = FS_ESTABLISHED
        if flow.tcp[0].fin_acked and flow.tcp[1].fin_acked:
            flow.state = FS_CLOSED

    # SCAN AND ACTION

    def _untracked(self, seg):
        if self.scan_halted and seg.pay_len:
            outcome = self._no_image(seg, UNTRACKED_FLOW_ID, seg.dir)
            outcome.direction = (seg.key, "untracked")
            return outcome
        scan = ScanDir(state=self.config.start_state, gen=self.config.generation, restarted=True)
        outcome = self._scan(seg, scan, kind="restart", flow_id=UNTRACKED_FLOW_ID,
                             direction=seg.dir,
                             job_seq=(seg.seq + (1 if seg.has(TCP_SYN) else 0)) & MASK32)
        outcome.direction = (seg.key, "untracked")
        return outcome

    def _job(self, seg, flow, kind, job_seq, rec_slot=None, covered=None):
        d = seg.dir
        td = flow.tcp[d]
        scan = flow.scan[d]
        if flow.cells is not None:
            flow.cells += seg.cells
        if td.scan_reset:
            td.scan_reset = False
            flow.scan[d] = scan = self._fresh_scan()
        if self.scan_halted and seg.pay_len and not scan.blocked:
            # decided as a reset match at the first payload byte, with no restart
            scan.restarted = False
            scan.blocked, scan.point = True, job_seq
            outcome = self._no_image(seg, flow.flow_id, d)
            outcome.reset = True
        elif kind == "retrans":
            outcome = self._rescan(seg, scan, covered, flow_id=flow.flow_id, direction=d,
                                   job_seq=job_seq)
        else:
            if not scan.blocked and scan.gen != self.config.generation:
                self.counters[CNT_RESTART] += 1
                scan.state, scan.gen, scan.restarted = (self.config.start_state,
                                                        self.config.generation, True)
                for record in scan.rec:
                    record.cur_gen = False
            outcome = self._scan(seg, scan, kind=kind, flow_id=flow.flow_id, direction=d,
                                 job_seq=job_seq, rec_slot=rec_slot)
        outcome.flow = flow
        outcome.tracked = True
        outcome.direction = (seg.key, d)
        if flow.reset_race:
            return self._after_reset(seg, flow, outcome)
        if flow.reset_bit and (outcome.action == "forward" or outcome.reset):
            if outcome.reason == RSN_NO_IMAGE:
                outcome.alerts = []
            outcome.action, outcome.reason, outcome.port = "drop", RSN_RESET_FLOW, seg.port
            outcome.reset = False
        rst_model.verdict(self, flow, seg, outcome, getattr(seg, "raw", self.frame))
        if outcome.reset:
            flow.reset_bit = True
            if self.reset_races:
                self._open_reset_race(flow, d, outcome)
                rst_model.open_race(flow, seg, outcome)
            else:
                flow.state = FS_CLOSED
        return outcome

    # RESET VERDICTS RACING LATER PACKETS

    def _open_reset_race(self, flow, direction, outcome):
        """Until the flow is quiet, its TCP part goes on as if the reset-flow write had not landed.

        Every later packet may instead meet the closed flow, and a verdict of the
        reverse direction may be decided before or after the reset verdict.
        Earlier reverse-direction packets that have not left are free the same way,
        a rule drop among them included, since a verdict decided after the reset
        verdict is a RESET_FLOW drop.
        """
        flow.reset_race, flow.reset_dir = True, direction
        flow.races += 1
        for earlier in flow.recent:
            may_change = earlier.action != "drop" or earlier.reason == RSN_RULE
            if (earlier.direction == (flow.key, 1 - direction) and not getattr(earlier, "left", False)
                    and may_change and earlier.options is None):
                self._uncount(earlier)
                earlier.options = [(earlier.action, earlier.reason), ("drop", RSN_RESET_FLOW)]
                outcome.loosened.append(earlier)
        flow.recent = []

    def _after_reset(self, seg, flow, outcome):
        # a queued packet of the reset direction is decided after the reset verdict
        reverse = seg.dir != flow.reset_dir
        verdict = ("drop", outcome.reason) if outcome.reset else (outcome.action, outcome.reason)
        options = [] if not reverse and verdict[0] == "forward" else [verdict]
        for extra in (("drop", RSN_RESET_FLOW), ("drop", RSN_CLOSED)):
            if extra not in options:
                options.append(extra)
        outcome.action, outcome.reason = options[0]
        outcome.port = seg.port ^ 1 if outcome.action == "forward" else seg.port
        outcome.options = options
        outcome.reset = False
        rst_model.race_verdict(flow, seg, outcome)
        return outcome

    def _uncount(self, outcome):
        if outcome.action == "forward":
            self.counters[CNT_TX] -= 1
        elif outcome.action == "host":
            self.counters[CNT_HOST] -= 1
            self.counters[CNT_HOST_BASE + outcome.reason] -= 1
        else:
            self.counters[CNT_DROP_BASE + outcome.reason] -= 1

    def quiet(self):
        """Every packet so far has left: reset-flow writes have landed."""
        for flow in self.flows.values():
            if flow.reset_race:
                flow.reset_race = False
                flow.state = FS_CLOSED
            rst_model.close_race(flow)
            flow.recent = []
            flow.busy = False

    def _no_image(self, seg, flow_id, direction):
        outcome = Outcome("drop", RSN_NO_IMAGE, seg.port, kind="halted")
        outcome.reset = False
        outcome.epoch = None
        outcome.alerts.append(Alert(kind=ALERT_HALT, dir=direction, port=seg.port,
                                    gen=self.config.generation, flow_id=flow_id))
        return outcome

    def _scan(self, seg, scan, kind, flow_id, direction, job_seq, rec_slot=None):
        fin = 1 if seg.has(TCP_FIN) else 0
        outcome = Outcome("forward", RSN_NONE, seg.port ^ 1, kind=kind)
        outcome.reset = False
        outcome.epoch = None
        restarted = scan.restarted
        scan.restarted = False
        if restarted and kind != "restart":
            outcome.alerts.append(Alert(kind=2, dir=direction, port=seg.port,
                                        gen=self.config.generation, flow_id=flow_id))
            scan.stream = bytearray()
            scan.stream_seq = job_seq
            scan.restarts += 1
            self.epochs += 1
            scan.epoch = self.epochs
        if scan.stream_seq is None:
            scan.stream_seq = job_seq
        outcome.epoch = scan.epoch

        if scan.blocked:
            if seg.pay_len or fin:
                outcome.action, outcome.reason, outcome.port = "drop", RSN_BLOCKED, seg.port
            return outcome
        if kind == "empty" or seg.pay_len == 0:
            return outcome

        state, matches = self.dfa.scan(scan.state, seg.payload)
        if kind == "restart":
            outcome.scanned = (bytes(seg.payload), job_seq)
        else:
            if rec_slot is not None:
                scan.rec[rec_slot] = RecScan(crc32c(seg.payload), scan.state, True)
            scan.state = state
            scan.stream += seg.payload
        block_offset, strongest = self._verdict(outcome, seg, matches, flow_id, direction, job_seq)
        if block_offset is not None and kind != "restart":
            scan.blocked = True
            scan.point = (job_seq + block_offset) & MASK32
            outcome.reset = strongest == RA_RESET
        return outcome

    def _verdict(self, outcome, seg, matches, flow_id, direction, job_seq):
        strongest = None
        block_offset = None
        for count, (offset, rule, action) in enumerate(matches):
            if count < 4:
                optional = block_offset is not None and offset > block_offset
                outcome.alerts.append(Alert(
                    kind=1, is_v6=seg.is_v6, dir=direction, port=seg.port, action=action,
                    overflow=len(matches) > 4, index=count, gen=self.config.generation,
                    rule=rule, offset=offset, seq=job_seq, sport=seg.sport, dport=seg.dport,
                    flow_id=flow_id, src=seg.flow_src, dst=seg.flow_dst, optional=optional))
            if block_offset is None and action in (RA_BLOCK, RA_RESET):
                block_offset = offset
            strongest = action if strongest is None else max(strongest, action)
        outcome.matches = matches
        if strongest is not None and strongest >= RA_DROP:
            outcome.action, outcome.reason, outcome.port = "drop", RSN_RULE, seg.port
        return block_offset, strongest

    def _rescan(self, seg, scan, covered, flow_id, direction, job_seq):
        """Retransmission: rescan from the first record's checkpoint and store nothing."""
        fin = 1 if seg.has(TCP_FIN) else 0
        outcome = Outcome("forward", RSN_NONE, seg.port ^ 1, kind="retrans")
        outcome.reset = False
        outcome.epoch = None
        outcome.covered = covered
        if scan.blocked:
            if seg.pay_len or fin:
                outcome.action, outcome.reason, outcome.port = "drop", RSN_BLOCKED, seg.port
            return outcome

        # checkpoint
        first = scan.rec[covered.slots[0]]
        current = scan.gen == self.config.generation
        if first.cur_gen and current:
            state = first.start_state
        else:
            state = self.config.start_state
            outcome.alerts.append(Alert(kind=2, dir=direction, port=seg.port,
                                        gen=self.config.generation, flow_id=flow_id))

        # per record: CRC, then the state at its end
        matches, offset, verified = [], 0, True
        for index, (slot, length) in enumerate(zip(covered.slots, covered.lengths)):
            piece = seg.payload[offset:offset + length]
            state, found = self.dfa.scan(state, piece)
            matches += [(offset + at, rule, action) for at, rule, action in found]
            offset += length
            if crc32c(piece) != scan.rec[slot].crc:
                verified = False
            if index + 1 < len(covered.slots):
                following = scan.rec[covered.slots[index + 1]]
            elif covered.next_slot is not None:
                following = scan.rec[covered.next_slot]
            else:
                following = None
            if following is not None:
                if following.cur_gen and current and first.cur_gen and following.start_state != state:
                    verified = False
            elif covered.at_n and current and first.cur_gen and state != scan.state:
                verified = False
        if not verified:
            outcome.action, outcome.reason, outcome.port = "drop", RSN_OVERLAP, seg.port
            if self.config.host(RSN_OVERLAP):
                outcome.action = "host"
            return outcome

        block_offset, strongest = self._verdict(outcome, seg, matches, flow_id, direction, job_seq)
        outcome.reset = block_offset is not None and strongest == RA_RESET

        # only bytes equal to those scanned go into the forwarded stream check
        start = (job_seq - scan.stream_seq) & MASK32 if scan.stream_seq is not None else None
        if start is not None and start + seg.pay_len <= len(scan.stream):
            if bytes(scan.stream[start:start + seg.pay_len]) == bytes(seg.payload):
                outcome.epoch = scan.epoch
            else:
                outcome.differs = True
        return outcome
