import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from model import frames, ndp
from tb import regs
from tb.env import SMALL, NdpTest, TestFailure, new_model
from tb.traffic import Connection, udp_frame, v4_address, v6_address

WORDS = (b"lorem ipsum dolor sit amet consectetur adipiscing elit sed do eiusmod tempor "
         b"incididunt ut labore et dolore magna aliqua enim ad minim veniam nostrud").split()
SIGNATURES = (b"attack", b"GET /ad", b"foobaz", b"barbaz", b"evil42x", b"BLOCKME")


def text(rng, size):
    out = bytearray()
    while len(out) < size:
        out += rng.choice(WORDS) + b" "
    return bytes(out[:size])


class Traffic:
    """Random interleaved traffic of many connections; each keeps its own order.

    A share of the connections hits the reset rule mid-stream, a share closes
    with an exact RST instead of FINs, and a share of the closed tuples
    reconnects afterwards with new initial sequence numbers. Of those, a share
    sends its first SYN while the old connection's packets are still in the
    block, right behind its last packet or a few other packets later, where it
    may meet the old connection's pins, and sends it again once the block is
    quiet.
    """

    def __init__(self, rng, flows, v6_share=0.3, signature_share=0.2, max_payload=1400,
                 bad_share=0.02, bypass_share=0.02, block=True, reset_share=0.0, rst_share=0.0,
                 reconnect_share=0.0, early_share=0.0):
        self.rng = rng
        self.max_payload = max_payload
        self.signature_share = signature_share
        self.bad_share = bad_share
        self.bypass_share = bypass_share
        self.reset_share = reset_share
        self.rst_share = rst_share
        self.reconnect_share = reconnect_share
        self.early_share = early_share
        self.signatures = SIGNATURES if block else SIGNATURES[:-1]
        self.connections = []
        self.closed = []
        self.early = []             # SYN frames sent behind their old connection
        for index in range(flows):
            v6 = rng.random() < v6_share
            client = v6_address(index + 1) if v6 else v4_address(index + 1, (10, 50, 0, 0))
            server = v6_address(0x10000 + index) if v6 else v4_address(index + 1, (10, 60, 0, 0))
            pair = rng.randrange(4) * 2
            self.connections.append(Connection(client, server, rng.randrange(1024, 65535),
                                               rng.choice((80, 443, 8080)), ingress=(pair, pair + 1),
                                               v6=v6, rng=rng))

    def script(self, connection, segments, kill=True, resend_syn=False):
        rng = self.rng
        first_syn = self.resend_syn if resend_syn else lambda connection: connection.syn()
        steps = [lambda: [(first_syn(connection), connection.port_of(0))],
                 lambda: [(connection.synack(), connection.port_of(1))],
                 lambda: [(connection.ack(0), connection.port_of(0))]]
        # draw only for shares in use, so traffic without them keeps its seeds
        kill_at = None
        if kill and self.reset_share and rng.random() < self.reset_share:
            kill_at = rng.randrange(segments)
        for index in range(segments):
            end = 0 if rng.random() < 0.7 else 1
            steps.append(lambda end=end, index=index: self.segment(connection, end, index == kill_at))
        if self.rst_share and rng.random() < self.rst_share:
            steps.append(lambda: [(connection.rst(0), connection.port_of(0))])
        else:
            steps.append(lambda: [(connection.fin(0), connection.port_of(0))])
            steps.append(lambda: [(connection.fin(1), connection.port_of(1))])
            steps.append(lambda: [(connection.ack(0), connection.port_of(0))])
        if self.reconnect_share and rng.random() < self.reconnect_share:
            self.closed.append(connection)
            if self.early_share and rng.random() < self.early_share:
                # right behind the last packet, or later among other connections' packets
                early = lambda: [(self.early_syn(connection), connection.port_of(0))]
                if rng.random() < 0.5:
                    last = steps[-1]
                    steps[-1] = lambda: last() + early()
                else:
                    steps.append(early)
        return steps

    def early_syn(self, connection):
        """The reconnection's SYN right behind the old connection's last packet."""
        connection.seq[0] = self.rng.getrandbits(32)
        connection.early = True
        self.early.append(connection.syn())
        return self.early[-1]

    @staticmethod
    def resend_syn(connection):
        # another window keeps an IPv6 resend apart from the first SYN on egress
        options = ([("MSS", 1460), ("WScale", connection.wscale[0])]
                   if connection.wscale[0] is not None else [])
        return connection.build(0, "S", options=options, seq=(connection.seq[0] - 1) & 0xFFFFFFFF,
                                window=connection.window - 1)

    def segment(self, connection, end, kill=False):
        rng = self.rng
        size = rng.choice((0, rng.randrange(1, 64), rng.randrange(64, self.max_payload + 1)))
        payload = bytearray(text(rng, size))
        if size > 8 and rng.random() < self.signature_share:
            signature = rng.choice(self.signatures)
            position = rng.randrange(0, max(1, size - len(signature) // 2))
            payload[position:position + len(signature)] = signature
            payload = payload[:max(size, position + len(signature))]
        if kill:
            position = rng.randrange(0, len(payload) + 1)
            payload[position:position] = b"KILL\x00"
        out = []
        if rng.random() < self.bad_share:
            out.append((connection.build(end, "PA", payload=bytes(payload) or b"x", chksum=0xDEAD),
                        connection.port_of(end)))
        if rng.random() < self.bypass_share:
            out.append((udp_frame(connection.port_of(end), text(rng, rng.randrange(1, 200))),
                        connection.port_of(end)))
        if payload:
            out.append((connection.data(end, bytes(payload)), connection.port_of(end)))
        out.append((connection.ack(1 - end), connection.port_of(1 - end)))
        return out

    def interleave(self, scripts):
        out = []
        while scripts:
            script = self.rng.choice(scripts)
            out += script.pop(0)()
            if not script:
                scripts.remove(script)
        return out

    def frames(self, segments_per_flow):
        return self.interleave([self.script(connection, self.rng.randrange(1, 2 * segments_per_flow))
                                for connection in self.connections])

    def reconnections(self, segments_per_flow):
        """New connections on the tuples closed before, once the old ones have left."""
        reused, self.closed = self.closed, []
        scripts = []
        for connection in reused:
            early = getattr(connection, "early", False)
            if early:
                connection.seq[1] = self.rng.getrandbits(32)
                connection.early = False
            else:
                connection.seq = [self.rng.getrandbits(32), self.rng.getrandbits(32)]
            scripts.append(self.script(connection, self.rng.randrange(1, 2 * segments_per_flow),
                                       kill=False, resend_syn=early))
        self.closed = []
        return self.interleave(scripts)


async def mixed_with_resets(test, traffic, segments_per_flow):
    """Resets race later packets, so the model takes the allowed set until every packet left."""
    model = test.bench.model
    model.reset_races = model.pin_races = True
    await test.send(traffic.frames(segments_per_flow))
    await test.drain()
    model.quiet()
    await test.send(traffic.reconnections(segments_per_flow // 2 + 1))
    scoreboard = test.env.scoreboard
    resets = sum(1 for item in scoreboard.outcomes if item.outcome.reason == frames.RSN_RULE)
    free = sum(1 for item in scoreboard.outcomes if item.outcome.options)
    test.logger.info(f"{resets} rule drops, {free} packets with a free outcome")
    test.early_syns = traffic.early


def early_syn_report(test):
    """How many reconnecting SYNs behind their old connection were taken as new connections."""
    left = {frame for frame, tdest, tuser, cycle in test.env.scoreboard.egress_frames if tdest == 0}
    taken = sum(1 for frame in test.early_syns if frame in left)
    test.logger.info(f"{len(test.early_syns)} SYNs behind their old connection: {taken} opened "
                     f"the new connection, {len(test.early_syns) - taken} met its pins (CLOSED)")


@pyuvm.test()
class RandomMixedTest(NdpTest):
    seed = 11
    watchdog_cycles = 1500000

    async def body(self):
        traffic = Traffic(random.Random(self.seed), 24 if SMALL else 64, reset_share=0.15,
                          rst_share=0.15, reconnect_share=0.4, early_share=0.5)
        await mixed_with_resets(self, traffic, 8)

    async def check(self):
        early_syn_report(self)
        await super().check()


@pyuvm.test()
class RandomV6Test(NdpTest):
    seed = 21
    watchdog_cycles = 1500000
    rules_file = "rules_wide_reset.txt"

    async def body(self):
        traffic = Traffic(random.Random(self.seed), 16 if SMALL else 48, v6_share=0.8,
                          signature_share=0.4, max_payload=2000, reset_share=0.2, rst_share=0.15,
                          reconnect_share=0.4, early_share=0.5)
        await mixed_with_resets(self, traffic, 6)

    async def check(self):
        early_syn_report(self)
        await super().check()


@pyuvm.test()
class IdlePinsTest(NdpTest):
    """No register shows the pin counts. A pinned way is skipped by the aging sweep, so once
    the block is idle after random traffic with resets, races and reconnections, and held
    segments released, covered and freed by a close, a sweep with short timeouts must
    retire every way of the table."""

    seed = 31
    watchdog_cycles = 1500000
    prescale = 15
    timeout = 2
    interval = 8

    async def body(self):
        bench = self.bench
        model = bench.model
        traffic = Traffic(random.Random(self.seed), 16 if SMALL else 32, reset_share=0.2,
                          rst_share=0.2, reconnect_share=0.4, early_share=0.5)
        await mixed_with_resets(self, traffic, 6)
        await self.drain()
        model.quiet()
        await self.held_cases()
        await self.drain()
        model.quiet()

        # a short-timeout sweep over the idle table
        config = model.config
        config.time_prescale, config.sweep_interval = self.prescale, self.interval
        config.timeout_est = config.timeout_syn = config.timeout_closed = self.timeout
        for register in (regs.TIMEOUT_EST, regs.TIMEOUT_SYN, regs.TIMEOUT_CLOSED):
            await bench.write(register, self.timeout)
        await bench.write(regs.TIME_PRESCALE, self.prescale)
        await bench.write(regs.SWEEP_INTERVAL, self.interval)
        ways = len(model.flows)
        start = bench.cycle
        retired = 0
        while retired < ways and bench.cycle - start < 40000:
            await ClockCycles(cocotb.top.clk, 2000)
            retired = (await bench.counters())[ndp.CNT_AGED]
        await bench.write(regs.SWEEP_INTERVAL, 0)
        swept, unsure = model.sweep()
        self.logger.info(f"{retired} of {ways} ways retired by the sweep in {bench.cycle - start} "
                         f"cycles")
        if unsure or len(swept) != ways:
            raise TestFailure(f"model retires {len(swept)} of {ways} ways, {len(unsure)} unsure")
        if retired != ways:
            raise TestFailure(f"the sweep retired {retired} of {ways} idle ways: the others hold "
                              f"a pin")

    async def held_cases(self):
        """A held segment released by its gap filler, one covered by a coalesced resend, and one
        freed when an exact RST closes its flow."""
        rng = random.Random(self.seed + 1)
        cases = [Connection(v4_address(index + 1, (10, 97, 0, 0)), v4_address(index + 1, (10, 98, 0, 0)),
                            47000 + index, 80, rng=rng) for index in range(3)]
        for connection in cases:
            await self.send(connection.handshake())
        await self.drain()
        released, covered = cases[:2]
        frames_out = []
        for connection in cases:
            base = connection.seq[0]
            first, second = text(rng, 300), text(rng, 400)
            frames_out.append((connection.build(0, "PA", payload=second, seq=(base + 300) & 0xFFFFFFFF),
                               connection.port_of(0)))
            if connection is released:
                frames_out.append((connection.data(0, first), connection.port_of(0)))
                connection._next(0, len(second))
            elif connection is covered:
                frames_out.append((connection.data(0, first + second), connection.port_of(0)))
            else:
                frames_out.append((connection.rst(0), connection.port_of(0)))
        await self.send(frames_out)

        # an ACK may be classed ahead of a released segment, so it waits for the release
        await self.drain()
        await self.send([(connection.ack(1), connection.port_of(1)) for connection in (released, covered)])


@pyuvm.test()
class BackpressureTest(NdpTest):
    seed = 12
    rules_file = "rules_wide.txt"
    watchdog_cycles = 1500000

    async def body(self):
        bench = self.bench
        bench.rx_gaps(0.6)
        bench.sink_backpressure(0.4, alert_fraction=0.5)
        bench.dram.backpressure(0.6)
        traffic = Traffic(random.Random(self.seed), 16 if SMALL else 32)
        await self.send(traffic.frames(6))


@pyuvm.test()
class ResetMidTrafficTest(NdpTest):
    seed = 13
    watchdog_cycles = 1500000

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        bench.dram.backpressure(0.7)
        bench.sink_backpressure(0.5)
        traffic = Traffic(random.Random(self.seed), 32)
        await self.send(traffic.frames(6))
        await ClockCycles(dut.clk, 1500)

        # reset with every AXI model reset by the same rst_n
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 2)
        bench.rx.clear()
        bench.tx.clear()
        bench.alert.clear()
        self.env.scoreboard.clear()
        config = bench.model.config
        bench.model = new_model(config.hash_key)
        bench.model.time_source = lambda: bench.cycle
        await ClockCycles(dut.clk, 8)
        read = cocotb.start_soon(bench.read(regs.ID))
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        if await read != regs.ID_VALUE:
            raise TestFailure("ID read in the first cycle after reset")
        if await bench.read(regs.STATUS) & regs.STATUS_IMAGE_VALID:
            raise TestFailure("image still valid after reset")
        if await bench.read(regs.CTRL) != 0:
            raise TestFailure("CTRL not cleared by reset")

        # table clear, image load and checked traffic
        bench.dram.backpressure(1.0)
        await self.bring_up()
        traffic = Traffic(random.Random(self.seed + 1), 16)
        await self.send(traffic.frames(6))


@pyuvm.test()
class MinSizeLineRateTest(NdpTest):
    """One-beat frames every 5.4 cycles on cached flows; ingress must never stall."""

    watchdog_cycles = 400000
    rx_valid = tx_ready = dram_ready = 1.0

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        rng = random.Random(5)
        connections = [Connection(v4_address(index + 1, (10, 70, 0, 0)),
                                  v4_address(index + 1, (10, 71, 0, 0)), 2000 + index, 80, rng=rng)
                       for index in range(16)]
        for connection in connections:
            await self.send(connection.handshake())
        await self.drain()

        # a stall shows within a few rounds of the sixteen flows
        frames_out = []
        for round_index in range(50 if SMALL else 100):
            for connection in connections:
                frames_out.append((connection.data(0, text(rng, 6)), 0))
        # five frames in 27 cycles
        short_gap = [False] + [True] * 4
        long_gap = [False] + [True] * 5
        bench.rx_pattern(short_gap + short_gap + long_gap + short_gap + long_gap)
        self.stall_cycles = 0
        stalls = cocotb.start_soon(self.count_stalls(dut))
        start = bench.cycle
        await self.send(frames_out)
        await bench.rx.wait()
        elapsed = bench.cycle - start
        stalls.cancel()
        stalled = self.stall_cycles
        self.logger.info(f"{len(frames_out)} minimum-size frames in {elapsed} cycles "
                         f"({elapsed / len(frames_out):.2f} cycles a frame), ingress stall cycles {stalled}")
        self.results["stall_cycles"] = stalled
        if stalled:
            raise TestFailure(f"ingress stalled {stalled} cycles at the minimum-size frame rate")

    async def count_stalls(self, dut):
        while True:
            await RisingEdge(dut.clk)
            if int(dut.s_axis_rx_tvalid.value) and not int(dut.s_axis_rx_tready.value):
                self.stall_cycles += 1


@pyuvm.test()
class LatencyTest(NdpTest):
    """An in-order 1,460-byte segment of a cached flow, last beat in to first beat out."""

    rx_valid = tx_ready = dram_ready = 1.0

    async def body(self):
        connection = Connection("10.80.0.1", "10.80.0.2", 3000, 80)
        await self.send(connection.handshake() + [(connection.data(0, text(random.Random(3), 100)), 0)])
        await self.drain()
        last_out = []
        for _ in range(3):
            self.env.scoreboard.latencies.clear()
            await self.send([(connection.data(0, text(random.Random(4), 1460)), 0)])
            await self.drain()
            last_out += [latency for item, latency in self.env.scoreboard.latencies]

        # The source reports its last beat one cycle before the block takes it, and the
        # egress side is free of backpressure, so the first beat left beats - 1 cycles
        # before the last.
        beats = (1460 + 54 + 63) // 64
        last_out = [latency - 1 for latency in last_out]
        first_out = [latency - (beats - 1) for latency in last_out]
        target = 1460 + 96
        self.results["latency"] = (first_out, last_out)
        self.logger.info(f"1,460-byte segment: last beat in to first beat out {first_out}, "
                         f"to last beat out {last_out} cycles, target {target}")
        if first_out:
            self.logger.info(f"latency: {max(first_out)} cycles")
        if not first_out or max(first_out) > target:
            raise TestFailure(f"latency {first_out} cycles over the target {target}")
