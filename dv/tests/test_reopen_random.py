import os
import random
from dataclasses import dataclass

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

from model import frames, layout, ndp
from model.frames import RSN_BLOCKED, RSN_RULE
from model.ndp import MASK32
from tb import regs
from tb.env import (BUCKET_BASE, CACHE_SETS, END_BASE, RECORD_BASE, NdpTest, TestFailure,
                    TimedSequence)
from tb.traffic import aimed, bucket_of

SET_BITS = CACHE_SETS.bit_length() - 1
FILLERS = 6                 # flows of a tuple's cache set, two in each of its other buckets
END_CODE_LSB = 999          # two bits a direction in the record
CODE_AT_N, CODE_NONE, CODE_IN_TABLE, CODE_NEVER = range(4)
EVICT_TOUCHES = 12
SIGNATURES = {"drop": b"DROPTHIS", "block": b"BLOCKNOW", "reset": b"RESETNOW"}
OPTIONS = [("MSS", 1460), ("WScale", 7)]


def digits(rng, size):
    return bytes(rng.choice(b"0123456789") for _ in range(size))


def carrying(rng, size, signature):
    payload = bytearray(digits(rng, max(size, len(signature))))
    if signature:
        position = rng.randrange(len(payload) - len(signature) + 1)
        payload[position:position + len(signature)] = signature
    return bytes(payload)


@dataclass(eq=False)
class Sent:
    frame: bytes
    port: int
    end: int
    seq: int
    ack: int
    occupies: int           # sequence after its last byte (SYN and FIN included), None for none
    action: str = ""        # signature it carries: drop, block, reset or none
    start: int = 0
    gap: int = None         # cycles to the next frame of its tuple


class Tuple:
    """A connection tuple under test, alone in its bucket, with the filler flows of its cache
    set. ends holds each direction's end as the verdicts seen so far leave it."""

    def __init__(self, index, connection, bucket, fillers):
        self.index = index
        self.connection = connection
        self.bucket = bucket
        self.fillers = fillers
        self.turn = 0
        self.open = False
        self.ends = [None, None]
        self.blocked = [False, False]
        self.writes = []    # (cycle, round, flow id, codes) of every record write-back
        self.reset_rounds = set()

    @property
    def ports(self):
        return self.connection.tcp_port

    def next_filler(self):
        filler = self.fillers[self.turn % len(self.fillers)]
        self.turn += 1
        return filler


@pyuvm.test()
class ReopenRandomTest(NdpTest):
    """Connections opened again and again on a few tuples, with the SYN-ACK and the client's
    segments in random overlapping order, so that either direction's first verdict can
    come first, rule matches at random places, slow DRAM and filler flows of the same
    cache sets that evict the tuples between and after the handshakes.

    The RST numbers are worked out here from the sequence numbers sent and the frames
    seen on egress, and after each round the tuple is evicted and the end codes and end
    table entry that it leaves in DRAM are compared with the ends of its directions."""

    rules_file = "rules_rst.txt"
    bucket_log2 = SET_BITS + 2
    seed = 71
    rounds = 7
    tuples = 3
    read_latency = (150, 300)
    dram_ready = 0.8
    watchdog_cycles = 600000

    def build_phase(self):
        # The runner's --seed also changes the simulator's initial state. NDP_TRAFFIC_SEED
        # changes the traffic alone.
        runner_seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        default = type(self).seed + 1000 * (runner_seed - 1)
        self.seed = int(os.environ.get("NDP_TRAFFIC_SEED", default))
        super().build_phase()
        self.rng = random.Random(self.seed)
        self.problems = []
        self.round = 0
        self.summary = {"reset verdicts": 0, "SYN-ACK after client": 0, "SYN after SYN-ACK": 0,
                        "SYN dropped": 0, "SYN-ACK dropped": 0, "write-backs": 0,
                        "write-backs in a round": 0, "write-backs between SYN and last segment": 0,
                        "code 2 checks": 0, "RST pairs": 0}
        self.phase = "setup"

    def problem(self, text):
        self.logger.error(text)
        self.problems.append(text)

    # PLACEMENT

    def place(self):
        model = self.bench.model
        used_sets = set()
        placed = []
        for index in range(self.tuples):
            def free_set(bucket, chosen):
                return bucket % CACHE_SETS not in used_sets
            connection = aimed(model, 1, free_set, self.rng, net=100 + 16 * index)[0]
            bucket = bucket_of(model, connection)
            used_sets.add(bucket % CACHE_SETS)

            def set_mate(candidate, chosen, bucket=bucket):
                return (candidate % CACHE_SETS == bucket % CACHE_SETS and candidate != bucket
                        and chosen.count(candidate) < 2)
            fillers = aimed(model, FILLERS, set_mate, self.rng, net=20 + 16 * index)
            placed.append(Tuple(index, connection, bucket, fillers))
        return placed

    # DRAM WRITES OF THE TUPLES' RECORDS

    def watch_records(self):
        side = self.bench.dram.write_if
        original = side.complete
        owners = {flow.bucket: flow for flow in self.flows}

        async def complete(entry, runs, resp):
            ident, address, size = entry
            offset = address - RECORD_BASE
            owner = owners.get(offset // 512) if 0 <= offset else None
            if owner is not None and resp == AxiResp.OKAY and size == 128:
                self.record_written(owner, address, runs)
            await original(entry, runs, resp)
        side.complete = complete

    def record_written(self, flow, address, runs):
        data = bytearray(128)
        for where, chunk in runs:
            data[where - address:where - address + len(chunk)] = chunk
        record = int.from_bytes(data, "little")
        codes = [record >> (END_CODE_LSB + 2 * direction) & 3 for direction in (0, 1)]
        flow_id = (address - RECORD_BASE) // 128
        flow.writes.append((self.bench.cycle, self.round, flow_id, codes))
        self.summary["write-backs"] += 1
        if self.phase.startswith("open"):
            self.summary["write-backs in a round"] += 1
        if CODE_NEVER in codes:
            self.problem(f"tuple {flow.index}: record {flow_id} written back with end codes "
                         f"{codes} in round {self.round}")
        quiet = not {self.round, self.round - 1} & flow.reset_rounds
        if quiet and CODE_NONE in codes:
            # with no reset verdict, both directions' first verdicts were forwarded
            self.problem(f"tuple {flow.index}: record {flow_id} written back with end codes "
                         f"{codes} in round {self.round}, which had no reset verdict")

    # FRAMES

    def segment(self, flow, end, flags, payload=b"", options=None, action="none"):
        connection = flow.connection
        seq = connection.seq[end]
        ack = connection.seq[1 - end] if "A" in flags else 0
        frame = connection.build(end, flags, payload=payload, options=options)
        length = len(payload) + ("S" in flags) + ("F" in flags)
        occupies = None
        if "R" not in flags:
            connection._next(end, length)
            if length:
                occupies = (seq + length) & MASK32
        return Sent(frame, connection.port_of(end), end, seq, ack, occupies, action)

    def size(self):
        rng = self.rng
        return rng.choice((rng.randrange(1, 64), rng.randrange(64, 600), rng.randrange(600, 1401)))

    def gap(self):
        rng = self.rng
        return rng.choice((rng.randrange(0, 30), rng.randrange(30, 300), rng.randrange(300, 1500)))

    def close_script(self, flow):
        """Ends the open connection by FINs, an exact RST or a reset match; returns the frames
        and the RST pair that must follow, as (offending end, Sr, Ss)."""
        rng = self.rng
        choices = ["fin", "rst"] + [end for end in (0, 1) if not flow.blocked[end]]
        how = rng.choice(choices)
        if how == "fin":
            return [self.segment(flow, 0, "FA"), self.segment(flow, 1, "FA"),
                    self.segment(flow, 0, "A")], None
        if how == "rst":
            end = rng.randrange(2)
            sent = self.segment(flow, end, "RA")
            mine, other = flow.ends[end], flow.ends[1 - end]
            if mine is None or mine == sent.seq:
                return [sent], None
            return [sent], (end, mine, sent.ack if other is None else other)
        end = how
        sent = self.segment(flow, end, "PA", carrying(rng, self.size(), SIGNATURES["reset"]),
                            action="reset")
        mine, other = flow.ends[end], flow.ends[1 - end]
        offending = sent.seq if mine is None else mine
        return [sent], (end, offending, sent.ack if other is None else other)

    def open_script(self, flow, with_reset):
        """SYN, SYN-ACK and the two ends' segments in a random merge, built in sending order."""
        rng = self.rng
        connection = flow.connection
        connection.seq = [rng.getrandbits(32), rng.getrandbits(32)]
        flow.ends, flow.blocked = [None, None], [False, False]

        def handshake_size():
            return rng.choice((0, 0, rng.randrange(1, 64), rng.randrange(300, 1401)))

        # A long scan of one handshake segment, with the other end's segments close behind
        # it, puts that end's verdicts ahead of it.
        shape = rng.choice(("mixed", "late SYN-ACK", "late SYN"))
        sizes = {"mixed": (handshake_size(), handshake_size()),
                 "late SYN-ACK": (rng.randrange(0, 64), rng.randrange(700, 1401)),
                 "late SYN": (rng.randrange(700, 1401), rng.randrange(0, 64))}[shape]

        client = [("ack", None)] + [("data", None) for _ in range(rng.randrange(4))]
        server = [("data", None) for _ in range(rng.randrange(4))]
        for steps in (client, server):
            for index, (kind, _) in enumerate(steps):
                if kind == "data" and rng.random() < 0.25:
                    steps[index] = (kind, rng.choice(("drop", "drop", "block")))
        if with_reset:
            data = [(steps, index) for steps in (client, server)
                    for index, (kind, _) in enumerate(steps) if kind == "data"]
            if data:
                steps, index = rng.choice(data)
                steps[index] = ("data", "reset")
        order = [0] * len(client) + [1] * len(server)
        rng.shuffle(order)
        if shape != "mixed":
            close = 0 if shape == "late SYN-ACK" else 1
            order = [close] * order.count(close) + [1 - close] * order.count(1 - close)

        sent = [self.segment(flow, 0, "S", digits(rng, sizes[0]), OPTIONS),
                self.segment(flow, 1, "SA", digits(rng, sizes[1]), OPTIONS)]
        queues = [list(client), list(server)]
        for end in order:
            kind, action = queues[end].pop(0)
            if kind == "ack":
                sent.append(self.segment(flow, end, "A"))
            else:
                signature = SIGNATURES.get(action, b"")
                size = self.size() if shape == "mixed" else rng.randrange(1, 200)
                sent.append(self.segment(flow, end, "PA", carrying(rng, size, signature),
                                         action=action or "none"))
        for one in sent:
            one.gap = self.gap()
        if rng.random() < 0.5:
            rng.choice(sent[:-1]).gap = rng.randrange(1200, 2400)
        if shape == "late SYN":
            sent[0].gap = rng.randrange(0, 30)
        if shape != "mixed":
            for one in sent[1:]:
                if one.end == close:
                    one.gap = rng.randrange(0, 60)
        return sent

    # SENDING

    def timed(self, scripts, start, bursts=0):
        """Entries of several tuples' scripts at random gaps, merged by start cycle, with bursts
        of filler touches of the tuples' cache sets among them."""
        rng = self.rng
        entries = []
        for flow, sent in scripts:
            clock = start + rng.randrange(0, 200)
            for one in sent:
                one.start = clock
                if one.gap is None:
                    one.gap = self.gap()
                entries.append((clock, len(entries), one.frame, one.port))
                clock += one.gap

            # a touch of every filler misses at least three times, which leaves no way of the
            # set to a tuple that no packet pins
            widest = max(sent[:-1], key=lambda one: one.gap, default=None)
            for burst in range(bursts):
                at = rng.randrange(start, clock + 300)
                if burst == 0 and widest is not None and widest.gap > 600:
                    # into the widest gap of the script, once the segment before it is decided
                    at = widest.start + rng.randrange(widest.gap // 3, widest.gap * 2 // 3)
                for index in range(FILLERS):
                    filler = flow.next_filler()
                    entries.append((at + 8 * index, len(entries), filler.build(0, "A"),
                                    filler.port_of(0)))
        entries.sort()
        return [(frame, port, at, None) for at, _, frame, port in entries]

    async def run_phase_traffic(self, name, scripts, bursts=0):
        bench = self.bench
        self.phase = name
        entries = self.timed(scripts, bench.cycle + 20, bursts)
        await TimedSequence(name, entries, bench).start(self.env.sequencer)
        await self.drain()
        await self.check_left(name, scripts)
        await ClockCycles(cocotb.top.clk, 300)
        bench.model.quiet()

    async def check_left(self, name, scripts):
        """Stops at the first phase after which a frame that must leave has not, because the
        rounds that follow would only repeat the fault."""
        scoreboard = self.env.scoreboard
        waiting = [item for queue in scoreboard.pending.values() for item in queue
                   if not scoreboard.may_drop(item)]
        if waiting:
            forwarded, rsts = self.egress_view(0)
            for flow, sent in scripts:
                self.logger.info(f"tuple {flow.index} {name}: " + ", ".join(
                    self.describe(one, forwarded, self.outcome_of(one.frame)) for one in sent))
            counters = await self.bench.counters()
            free = await self.bench.read(regs.FREE_CELLS) & 0xFFF
            self.logger.info(f"free cells {free}, drops by reason " + ", ".join(
                f"{frames.REASON_NAMES[index - ndp.CNT_DROP_BASE]} {counters[index]}"
                for index in range(ndp.CNT_DROP_BASE, ndp.CNT_HOST_BASE) if counters[index]))
            raise TestFailure(f"{name}: {len(waiting)} frames still expected after the drain, the "
                              f"first {scoreboard.describe(waiting[0])}")

    # EGRESS

    def egress_view(self, first):
        """Egress from index first: frame -> index of its forwarded copy, and the generated
        RSTs as (index, sport, dport, seq, ack)."""
        forwarded, rsts = {}, []
        for index, (frame, tdest, tuser, cycle) in enumerate(self.env.scoreboard.egress_frames):
            if index < first:
                continue
            if tdest == 0:
                forwarded.setdefault(frame, index)
            segment = frames.decode(frame).segment
            if segment is not None and segment.flags & 0x3F == frames.TCP_RST | frames.TCP_ACK \
                    and segment.pay_len == 0 and segment.window == 0:
                rsts.append((index, segment.sport, segment.dport, segment.seq, segment.ack))
        return forwarded, rsts

    @staticmethod
    def describe(one, forwarded, outcome):
        segment = frames.decode(one.frame).segment
        flags = "".join(name for bit, name in ((frames.TCP_SYN, "S"), (frames.TCP_FIN, "F"),
                                               (frames.TCP_RST, "R")) if segment.flags & bit)
        if one.frame in forwarded:
            fate = f"out {forwarded[one.frame]}"
        elif outcome.options:
            fate = "dropped"
        else:
            fate = frames.REASON_NAMES[outcome.reason]
        sign = "" if one.action == "none" else f" {one.action}"
        return f"{'CS'[one.end]}{flags or 'A'}{segment.pay_len}{sign}@{one.start} {fate}"

    def check_pair(self, flow, what, rsts, end, offending, reverse):
        ports = flow.ports
        mine = [rst for rst in rsts if {rst[1], rst[2]} == set(ports)]
        wanted = [(ports[end], ports[1 - end], offending & MASK32, reverse & MASK32),
                  (ports[1 - end], ports[end], reverse & MASK32, offending & MASK32)]
        seen = [rst[1:] for rst in mine]
        if seen != wanted:
            self.problem(f"tuple {flow.index} round {self.round} {what}: RSTs "
                         + (", ".join(f"{one[0]}->{one[1]} {one[2]:#010x}/{one[3]:#010x}"
                                      for one in seen) or "none")
                         + ", expected " + ", ".join(f"{one[0]}->{one[1]} {one[2]:#010x}/"
                                                     f"{one[3]:#010x}" for one in wanted))
        else:
            self.summary["RST pairs"] += 1
        return mine[0][0] if mine else None

    def no_rsts(self, flow, what, rsts):
        mine = [rst for rst in rsts if {rst[1], rst[2]} == set(flow.ports)]
        if mine:
            self.problem(f"tuple {flow.index} round {self.round} {what}: {len(mine)} RSTs, "
                         f"expected none")

    def settle_close(self, flow, sent, pair, first):
        forwarded, rsts = self.egress_view(first)
        if pair is None:
            self.no_rsts(flow, "close", rsts)
        else:
            self.check_pair(flow, "close", rsts, *pair)
        flow.open = False

    def settle_open(self, flow, sent, first):
        """RSTs of a reset verdict among the round's segments, and the ends the round leaves."""
        forwarded, rsts = self.egress_view(first)
        outcome_of = {id(one): self.outcome_of(one.frame) for one in sent}
        syn, synack = sent[0], sent[1]

        def ahead(one, other):
            return one.frame in forwarded and forwarded[one.frame] < forwarded[other.frame]
        self.logger.info(f"tuple {flow.index} round {self.round}: " + ", ".join(
            self.describe(one, forwarded, outcome_of[id(one)]) for one in sent))
        if synack.frame in forwarded and any(one.end == 0 and ahead(one, synack) for one in sent[2:]):
            self.summary["SYN-ACK after client"] += 1
        if syn.frame in forwarded and any(one.end == 1 and ahead(one, syn) for one in sent[1:]):
            self.summary["SYN after SYN-ACK"] += 1
        for one, name in ((syn, "SYN"), (synack, "SYN-ACK")):
            if one.frame not in forwarded:
                self.summary[f"{name} dropped"] += 1
        self.summary["write-backs between SYN and last segment"] += sum(
            1 for cycle, round_index, flow_id, codes in flow.writes
            if syn.start < cycle < sent[-1].start)

        # the reset verdict, if any: the first reset match of a direction not yet blocked
        blocked = [False, False]
        reset = None
        for one in sent:
            if blocked[one.end]:
                continue
            if one.action == "reset":
                reset = one
                break
            if one.action == "block":
                blocked[one.end] = True
        predicted = [one for one in sent if getattr(outcome_of[id(one)], "rsts", None)]
        if predicted != ([reset] if reset else []):
            self.problem(f"tuple {flow.index} round {self.round}: the model predicts RSTs after "
                         f"{len(predicted)} segments, the test after {1 if reset else 0}")

        if reset is None:
            self.no_rsts(flow, "open", rsts)
            flow.blocked = blocked
            for end in (0, 1):
                ends = [one.occupies for one in sent
                        if one.end == end and one.occupies is not None and one.frame in forwarded]
                flow.ends[end] = ends[-1] if ends else None
                if flow.ends[end] is None:
                    self.problem(f"tuple {flow.index} round {self.round}: no segment of "
                                 f"direction end {end} was forwarded")
            flow.open = True
            for one in sent:
                outcome = outcome_of[id(one)]
                if outcome.action != "forward" and outcome.reason not in (RSN_RULE, RSN_BLOCKED):
                    raise TestFailure(f"tuple {flow.index} round {self.round}: the model gives "
                                      f"{frames.REASON_NAMES[outcome.reason]} to a segment of a "
                                      f"round without a reset, so the traffic is not as built")
            return None

        # Sr from the offending direction's segments before it, Ss from the reverse
        # direction's segments that left ahead of the RSTs
        self.summary["reset verdicts"] += 1
        end = reset.end
        before = sent[:sent.index(reset)]
        mine = [one.occupies for one in before
                if one.end == end and one.occupies is not None and one.frame in forwarded]
        if not mine:
            self.problem(f"tuple {flow.index} round {self.round}: the reset verdict's direction "
                         f"forwarded nothing before it")
            return None
        ports = flow.ports
        first_rst = min((rst[0] for rst in rsts if {rst[1], rst[2]} == set(ports)), default=None)
        limit = first_rst if first_rst is not None else len(self.env.scoreboard.egress_frames)
        reverse = [one.occupies for one in sent
                   if one.end != end and one.occupies is not None
                   and forwarded.get(one.frame, limit) < limit]
        offending = mine[-1]
        self.check_pair(flow, "reset verdict", rsts, end, offending,
                        reverse[-1] if reverse else reset.ack)
        late = [one for one in sent if forwarded.get(one.frame, -1) > limit]
        if first_rst is not None and late:
            self.problem(f"tuple {flow.index} round {self.round}: {len(late)} segments forwarded "
                         f"behind the RSTs of the reset verdict (the first from end "
                         f"{late[0].end}, seq {late[0].seq:#010x})")
        flow.open = False
        return end, offending

    # EVICTION AND THE RECORD LEFT IN DRAM

    async def evict(self, flows):
        """Filler touches of each tuple's cache set until the tuple's record is written back.
        A tuple that is not cached, or cached and clean, is never written, and its DRAM
        record is then already the last one, so the touches stop at a bound."""
        marks = {flow: len(flow.writes) for flow in flows}
        for _ in range(EVICT_TOUCHES):
            waiting = [flow for flow in flows if len(flow.writes) == marks[flow]]
            if not waiting:
                return
            entries = [(filler.build(0, "A"), filler.port_of(0))
                       for filler in (flow.next_filler() for flow in waiting)]
            egress = self.env.scoreboard.egress_frames
            first = len(egress)
            await self.send(entries)
            for _ in range(40):
                await ClockCycles(cocotb.top.clk, 50)
                left = {frame for frame, tdest, tuser, cycle in egress[first:]}
                if all(frame in left for frame, port in entries):
                    break
            await ClockCycles(cocotb.top.clk, 150)

    def check_record(self, flow, expected, table=None):
        """expected: wanted end code of each direction, or None for any but 3; table: the
        end table entry's end for each direction whose code is 2."""
        dram = self.bench.dram
        blob = dram.read(BUCKET_BASE + 128 * flow.bucket, 128)
        ways = [way for way in range(4)
                if layout.unpack_tag(blob[32 * way:32 * way + 32])["state"] != layout.FS_FREE]
        if len(ways) != 1:
            self.problem(f"tuple {flow.index}: bucket {flow.bucket} holds {len(ways)} ways in "
                         f"DRAM, expected 1")
            return
        flow_id = 4 * flow.bucket + ways[0]
        record = int.from_bytes(dram.read(RECORD_BASE + 128 * flow_id, 128), "little")
        codes = [record >> (END_CODE_LSB + 2 * direction) & 3 for direction in (0, 1)]
        for direction in (0, 1):
            wanted = expected[direction]
            if wanted is None and codes[direction] == CODE_NEVER or \
                    wanted is not None and codes[direction] != wanted:
                self.problem(f"tuple {flow.index} round {self.round}: end code {codes[direction]} "
                             f"for direction {direction} of record {flow_id}, expected "
                             f"{'0 to 2' if wanted is None else wanted}")
            if wanted == CODE_IN_TABLE and codes[direction] == CODE_IN_TABLE:
                entry = int.from_bytes(dram.read(END_BASE + 8 * flow_id, 8), "little")
                stored = entry >> (32 * direction) & MASK32
                self.summary["code 2 checks"] += 1
                if stored != table[direction]:
                    self.problem(f"tuple {flow.index} round {self.round}: end {stored:#010x} of "
                                 f"direction {direction} in the end table, expected "
                                 f"{table[direction]:#010x}")

    def direction_of(self, flow, end):
        connection = flow.connection
        return frames.decode(connection.build(end, "A")).segment.dir

    def expected_codes(self, flow, reset):
        expected, table = [None, None], [None, None]
        if reset is not None:
            end, offending = reset
            direction = self.direction_of(flow, end)
            expected[direction], table[direction] = CODE_IN_TABLE, offending
            return expected, table
        for end in (0, 1):
            direction = self.direction_of(flow, end)
            if flow.ends[end] == flow.connection.seq[end]:
                expected[direction] = CODE_AT_N
            else:
                expected[direction], table[direction] = CODE_IN_TABLE, flow.ends[end]
        return expected, table

    # TEST

    async def body(self):
        bench = self.bench
        model = bench.model
        model.reset_races = True
        reads = bench.dram.read_if
        low, high = self.read_latency
        reads.latency, reads.spread = low, high - low
        self.flows = self.place()
        self.watch_records()
        self.logger.info(f"seed {self.seed}: {self.tuples} tuples in buckets "
                         f"{[flow.bucket for flow in self.flows]}, {self.rounds} rounds")

        setup = []
        for flow in self.flows:
            for filler in flow.fillers:
                setup += filler.handshake() + [(filler.data(0, digits(self.rng, 20)), 0),
                                               (filler.ack(1), 1)]
        await self.send(setup)
        await self.drain()
        await self.check_left("filler handshakes", [])
        model.quiet()

        for self.round in range(self.rounds):
            rng = self.rng

            # close the connections still open, some with a reset match
            closing = []
            for flow in self.flows:
                if flow.open:
                    sent, pair = self.close_script(flow)
                    closing.append((flow, sent, pair))
            if closing:
                first = len(self.env.scoreboard.egress_frames)
                await self.run_phase_traffic(f"close {self.round}",
                                             [(flow, sent) for flow, sent, pair in closing],
                                             bursts=rng.randrange(2))
                for flow, sent, pair in closing:
                    self.settle_close(flow, sent, pair, first)

            # open them again, the two directions overlapping
            scripts = []
            for flow in self.flows:
                # the round that installs the flow carries no reset match, because the model
                # keeps a new flow's SYN out of a reset race
                with_reset = self.round > 0 and rng.random() < 0.4
                if with_reset:
                    flow.reset_rounds.add(self.round)
                scripts.append((flow, self.open_script(flow, with_reset)))
            first = len(self.env.scoreboard.egress_frames)
            await self.run_phase_traffic(f"open {self.round}", scripts, bursts=rng.randrange(1, 4))
            resets = {flow: self.settle_open(flow, sent, first) for flow, sent in scripts}

            # evict, then the end codes of the record written back
            self.phase = f"evict {self.round}"
            await self.evict(self.flows)
            await ClockCycles(cocotb.top.clk, 200)
            for flow in self.flows:
                expected, table = self.expected_codes(flow, resets[flow])
                self.check_record(flow, expected, table)

        self.logger.info("reopen: " + ", ".join(f"{name} {count}"
                                                 for name, count in self.summary.items()))

    async def check(self):
        await super().check()
        if self.problems:
            raise TestFailure(f"{len(self.problems)} problems, first: {self.problems[0]}")
