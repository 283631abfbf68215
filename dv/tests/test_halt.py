import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge
from cocotbext.axi import AxiResp

from model import dfa as dfa_model
from model import frames, ndp
from model.frames import RSN_BLOCKED, RSN_CLOSED, RSN_NO_IMAGE, RSN_RESET_FLOW
from tb import regs
from tb.dram import Fault, set_pauses
from tb.env import IMAGE_BASE, NdpTest, TestFailure, stage_full_image
from tb.traffic import Connection, aimed, one_bucket

ERROR_ROW = 2000        # read during the pause, which starts once 640 rows are staged
EARLY_ROW = 100         # read while rows are still being staged
LOADER_ID = 0x20
HALT_UNUSED_BITS = 1 << 4 | 0x7F << 9 | 0xFF << 24      # beat 0 bits outside every halt alert field
CNT_NO_IMAGE = ndp.CNT_DROP_BASE + RSN_NO_IMAGE
DIGITS = b"0123456789"


def digits(size, offset=0):
    return bytes(DIGITS[(offset + index) % 10] for index in range(size))


def row_fault(row, resp=AxiResp.SLVERR):
    """An error response on the loader's read burst that carries transition row `row`."""
    address = IMAGE_BASE + 64 * (dfa_model.IMG_ROW_BASE + row)
    return Fault(lambda ident, start, beats: ident == LOADER_ID and start <= address < start + 64 * beats,
                 resp=resp)


class LoadWatch:
    """Cycles of the loader's pause request and its table writes, and its read bursts still
    outstanding on the AXI master, sampled in mid-cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.pauses = []            # (first cycle, last cycle)
        self.writes = 0
        self.outstanding = 0
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = cocotb.top
        tab = dut.tab
        start = None
        while True:
            await FallingEdge(dut.clk)
            if int(tab.wr_valid.value):
                self.writes += 1
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value) and \
                    int(dut.m_axi_arid.value) == LOADER_ID:
                self.outstanding += 1
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and \
                    int(dut.m_axi_rlast.value) and int(dut.m_axi_rid.value) == LOADER_ID:
                self.outstanding -= 1
            requested = int(tab.pause_req.value)
            if requested and start is None:
                start = self.bench.cycle
            elif not requested and start is not None:
                self.pauses.append((start, self.bench.cycle - 1))
                start = None


class HaltTest(NdpTest):
    rx_valid = 1.0
    tx_ready = 1.0
    dram_ready = 1.0
    watchdog_cycles = 600000
    load_at_bring_up = True

    async def bring_up(self):
        if self.load_at_bring_up:
            await super().bring_up()
            return
        bench = self.bench
        await bench.configure(bucket_log2=self.bucket_log2, class_host=self.class_host,
                              policy=self.policy, ttl_floor=self.ttl_floor)
        await bench.table_clear()
        status = await self.expect_status(True, "after reset")
        if status & (regs.STATUS_LOAD_BUSY | regs.STATUS_LOAD_ERROR):
            raise TestFailure(f"STATUS {status:#x} after reset")
        if await bench.read(regs.GENERATION) != 0:
            raise TestFailure("GENERATION not 0 after reset")
        await bench.enable()

    async def expect_status(self, halted, what):
        status = await self.bench.read(regs.STATUS)
        if bool(status & regs.STATUS_SCAN_HALTED) != halted or \
                bool(status & regs.STATUS_IMAGE_VALID) == halted:
            raise TestFailure(f"{what}: STATUS {status:#x}, expected scan halted {int(halted)} "
                              f"and image valid {int(not halted)}")
        return status

    def stage(self, rules_file="rules_wide.txt"):
        """A 4,096-state image in DRAM, so the loader stages 640 rows before it pauses."""
        return stage_full_image(self.bench, rules_file)

    async def failed_load(self, row, in_pause, resp=AxiResp.SLVERR):
        """A load whose read of transition row `row` gets an error response; returns the watch
        of it."""
        bench = self.bench
        self.stage()
        fault = row_fault(row, resp)
        bench.dram.read_if.faults.append(fault)
        generation = await bench.read(regs.GENERATION)
        start_state = await bench.read(regs.START_STATE)
        watch = LoadWatch(bench)
        await bench.write(regs.CMD, regs.CMD_LOAD)
        status = await bench.wait_status_clear(regs.STATUS_LOAD_BUSY, limit=50000)
        outstanding = watch.outstanding
        await ClockCycles(cocotb.top.clk, 5)
        watch.task.cancel()
        if outstanding:
            raise TestFailure(f"STATUS.load_busy clear with {outstanding} loader bursts outstanding")
        if not fault.hits:
            raise TestFailure(f"the load never read row {row}")
        if not status & regs.STATUS_LOAD_ERROR:
            raise TestFailure(f"STATUS {status:#x} without load error after SLVERR on row {row}")
        if bool(watch.pauses) != in_pause:
            raise TestFailure(f"SLVERR on row {row}: pauses {watch.pauses}, expected "
                              f"{'one' if in_pause else 'none'}")
        if await bench.read(regs.GENERATION) != generation or \
                await bench.read(regs.START_STATE) != start_state:
            raise TestFailure(f"SLVERR on row {row}: GENERATION or START_STATE moved")
        bench.model.image_load_failed(in_pause)
        await bench.write(regs.INT_STATUS, regs.INT_LOAD_ERROR)
        return watch

    def halt_alerts(self, since=0):
        return [alert for alert in self.env.scoreboard.observed_alerts[since:]
                if alert.kind == ndp.ALERT_HALT]

    def check_halt_alert(self, alert, flow_id=None):
        if alert.raw & HALT_UNUSED_BITS:
            raise TestFailure(f"halt alert {alert.raw:#034x} has unused bits set")
        if flow_id is not None and alert.flow_id != flow_id:
            raise TestFailure(f"halt alert flow id {alert.flow_id:#010x}, expected {flow_id:#010x}")

    def rsts_of(self, connection):
        """Generated RSTs on egress between the two ends of a connection, as decoded segments
        with their egress port."""
        ends = set(connection.tcp_port)
        found = []
        for frame, _, tuser, _ in self.env.scoreboard.egress_frames:
            segment = frames.decode(frame).segment
            if segment is not None and segment.has(frames.TCP_RST) and \
                    {segment.sport, segment.dport} == ends:
                found.append((segment, tuser >> 5))
        return found

    def check_rst_pair(self, connection, offender, first_byte, reverse_end):
        """Both RSTs of a reset at `offender`'s segment, from the sequence numbers the test
        kept: the receiver's first, then the sender's."""
        receiver = 1 - offender
        pair = self.rsts_of(connection)
        wanted = [(connection.tcp_port[offender], connection.tcp_port[receiver], first_byte,
                   reverse_end, connection.port_of(receiver)),
                  (connection.tcp_port[receiver], connection.tcp_port[offender], reverse_end,
                   first_byte, connection.port_of(offender))]
        seen = [(segment.sport, segment.dport, segment.seq, segment.ack, port) for segment, port in pair]
        if seen != wanted:
            raise TestFailure(f"RSTs of {connection.tcp_port}: {seen}, expected {wanted}")

    def counter_deltas(self, before, after):
        return [late - early for early, late in zip(before, after)]

    async def untracked_flow(self, rng, network):
        """Four established flows fill one bucket, so a fifth of it is untracked; its client
        is the lower endpoint."""
        flows = aimed(self.bench.model, 5, one_bucket(), rng, net=network)
        for connection in flows[:4]:
            await self.send(connection.handshake())
        await self.drain()
        await self.send(flows[4].handshake())
        await self.drain()
        return flows[4]


# DATA BEFORE ANY IMAGE

@pyuvm.test()
class NoImageAfterResetTest(HaltTest):
    """Reset leaves scanning halted. Data of two tracked flows (one from each end) is dropped
    with NO_IMAGE, each flow is reset with two RSTs and a halt alert, and its later packets
    are CLOSED. A connection without payload opens and closes as usual. Untracked data takes
    NO_IMAGE with a halt alert of flow id FFFF_FFFF and no RST. Counters 31, 3, 4, 5 and 59
    agree. Every CLASS_HOST bit is written, and NO_IMAGE is dropped all the same. A good load
    clears the halt, and the reset flow reconnects and is scanned."""

    load_at_bring_up = False
    class_host = 0xFFFFFF       # bit 23 lies past the register's field

    async def body(self):
        bench = self.bench
        rng = random.Random(self.seed + 90)
        since = len(self.env.scoreboard.observed_alerts)
        before = await bench.counters()

        # tracked flows, data from the client of one and from the server of the other
        client_first = Connection("10.96.0.1", "10.96.0.2", 46600, 80, ingress=(2, 3), rng=rng)
        server_first = Connection("10.96.1.1", "10.96.1.2", 46601, 80, ingress=(4, 5), rng=rng)
        await self.send(client_first.handshake() + server_first.handshake())
        await self.drain()
        client_reset = (client_first.seq[0], client_first.seq[1])
        server_reset = (server_first.seq[1], server_first.seq[0])
        await self.send([(client_first.data(0, b"data while halted"), 2)])
        await self.drain()
        await self.send([(server_first.data(1, b"reply while halted"), 5)])
        await self.drain()

        # both flows are closed now
        await self.send([(client_first.data(0, b"after the reset"), 2), (client_first.ack(1), 3),
                         (server_first.data(1, b"more"), 5), (server_first.data(0, b"and more"), 4)])
        await self.drain()
        for item in self.env.scoreboard.outcomes[-4:]:
            if item.outcome.reason != RSN_CLOSED:
                raise TestFailure(f"model gives {frames.REASON_NAMES[item.outcome.reason]} for a "
                                  f"packet of a flow reset while halted")

        # a flow without payload opens and closes as usual
        quiet = Connection("10.96.2.1", "10.96.2.2", 46602, 80, ingress=(6, 7), rng=rng)
        await self.send(quiet.handshake() + quiet.close())
        await self.drain()
        if any(item.outcome.action != "forward" for item in self.env.scoreboard.outcomes[-6:]):
            raise TestFailure("model does not forward a connection without payload while halted")

        # untracked data from the lower end
        untracked = await self.untracked_flow(rng, 97)
        await self.send([(untracked.data(0, b"untracked while halted"), untracked.port_of(0)),
                         (untracked.data(0, b"untracked again"), untracked.port_of(0))])
        await self.drain()
        untracked_outcomes = [item.outcome for item in self.env.scoreboard.outcomes[-2:]]
        if any(outcome.tracked or outcome.reason != RSN_NO_IMAGE for outcome in untracked_outcomes):
            raise TestFailure("model does not give the fifth flow of the bucket untracked NO_IMAGE")

        # halt alerts, RSTs and counters of the halted phase
        after = await bench.counters()
        delta = self.counter_deltas(before, after)
        alerts = self.halt_alerts(since)
        self.logger.info(f"halted phase: {len(alerts)} halt alerts, counter 31 {delta[CNT_NO_IMAGE]}, "
                         f"alerts {delta[ndp.CNT_ALERT]} sent {delta[ndp.CNT_ALERT_LOST]} lost, "
                         f"restarts {delta[ndp.CNT_RESTART]}, RSTs {delta[ndp.CNT_RST]}")
        if len(alerts) != 4 or delta[CNT_NO_IMAGE] != 4:
            raise TestFailure(f"{len(alerts)} halt alerts and counter 31 at {delta[CNT_NO_IMAGE]}, "
                              f"expected 4 and 4")
        if delta[ndp.CNT_ALERT] + delta[ndp.CNT_ALERT_LOST] != delta[CNT_NO_IMAGE]:
            raise TestFailure("counter 31 differs from the alerts sent plus lost")
        if delta[ndp.CNT_RESTART] or delta[ndp.CNT_RST] != 4:
            raise TestFailure(f"restart counter moved by {delta[ndp.CNT_RESTART]}, RST counter by "
                              f"{delta[ndp.CNT_RST]} (expected 0 and 4)")
        for alert in alerts:
            self.check_halt_alert(alert)
            if alert.gen != 0:
                raise TestFailure(f"halt alert generation {alert.gen} before any load")
        ids = sorted(alert.flow_id for alert in alerts)
        if ids[2:] != [ndp.UNTRACKED_FLOW_ID] * 2 or ndp.UNTRACKED_FLOW_ID in ids[:2]:
            raise TestFailure(f"halt alert flow ids {[hex(value) for value in ids]}: expected two "
                              f"tracked and two of FFFF_FFFF")
        self.check_rst_pair(client_first, 0, *client_reset)
        self.check_rst_pair(server_first, 1, *server_reset)
        if self.rsts_of(untracked):
            raise TestFailure("an untracked NO_IMAGE packet sent an RST")

        # a good load ends the halt; the reset flow reconnects and is scanned
        await bench.load_image(self.rules_file)
        await self.expect_status(False, "after the first load")
        client_first.seq = [rng.getrandbits(32), rng.getrandbits(32)]
        since = len(self.env.scoreboard.observed_alerts)
        await self.send(client_first.handshake() + [(client_first.data(0, b"an attack after the load"), 2),
                                                    (client_first.ack(1), 3)])
        await self.drain()
        matches = [alert for alert in self.env.scoreboard.observed_alerts[since:] if alert.kind == 1]
        if not matches or any(alert.gen != 1 for alert in matches):
            raise TestFailure("the reconnected flow gave no match alert of generation 1")


# ERROR RESPONSES OF A LOAD

@pyuvm.test()
class LoadErrorBeforePauseTest(HaltTest):
    """SLVERR on transition row 100 of a 4,096-state image, read while rows are still staged:
    the load stops with no pause, scanning is not halted, and traffic scans with the old image
    and generation, a signature across two segments included."""

    async def body(self):
        rng = random.Random(self.seed + 98)
        connection = Connection("10.98.0.1", "10.98.0.2", 46800, 80, rng=rng)
        await self.send(connection.handshake() + [(connection.data(0, b"before the load att"), 0),
                                                  (connection.ack(1), 1)])
        await self.drain()

        # the small tables may be written into the bank not in use, rows only in a pause
        watch = await self.failed_load(EARLY_ROW, in_pause=False)
        self.logger.info(f"{watch.writes} table writes before the error")
        await self.expect_status(False, "after an error before the pause")

        # the old rules and generation, on the open flow and on a new one
        since = len(self.env.scoreboard.observed_alerts)
        fresh = Connection("10.98.1.1", "10.98.1.2", 46801, 80, rng=rng)
        await self.send([(connection.data(0, b"ack and GET /ad"), 0), (connection.ack(1), 1)]
                        + fresh.handshake()
                        + [(fresh.data(1, b"GET /ad from the server"), 1), (fresh.ack(0), 0)])
        await self.drain()
        rules = sorted(alert.rule for alert in self.env.scoreboard.observed_alerts[since:]
                       if alert.kind == 1)
        if rules != [1, 2, 2]:
            raise TestFailure(f"rules {rules} matched after the failed load, expected the old "
                              f"image's 1, 2 and 2")


@pyuvm.test()
class LoadErrorInterruptTest(HaltTest):
    """An error during the pause halts scanning. INT_STATUS.load_error is never read while
    STATUS.load_busy is still set after it, and STATUS never shows load busy clear without the
    error in INT_STATUS. A second failing load's interrupt starts a reload at once, which is
    taken and ends the halt. A flow stored before the failed loads then restarts with the new
    image."""

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        model = bench.model
        rng = random.Random(self.seed + 99)
        stored = Connection("10.99.0.1", "10.99.0.2", 46900, 80, rng=rng)
        await self.send(stored.handshake() + [(stored.data(0, b"before the loads"), 0),
                                              (stored.ack(1), 1)])
        await self.drain()
        await bench.write(regs.INT_STATUS, 0xFFFFFFFF)
        await bench.write(regs.INT_MASK, regs.INT_LOAD_ERROR)
        generation = await bench.read(regs.GENERATION)

        # polled: INT_STATUS, then STATUS, until the load ends
        loaded = self.stage()
        fault = row_fault(ERROR_ROW)
        bench.dram.read_if.faults.append(fault)
        watch = LoadWatch(bench)
        await bench.write(regs.CMD, regs.CMD_LOAD)
        reads = 0
        while True:
            interrupt = await bench.read(regs.INT_STATUS)
            status = await bench.read(regs.STATUS)
            reads += 1
            if not status & regs.STATUS_LOAD_BUSY and watch.outstanding:
                raise TestFailure(f"STATUS.load_busy clear with {watch.outstanding} loader bursts "
                                  f"outstanding")
            if interrupt & regs.INT_LOAD_ERROR:
                if status & regs.STATUS_LOAD_BUSY:
                    raise TestFailure(f"STATUS {status:#x} with load busy read after INT_STATUS "
                                      f"{interrupt:#x} showed the load error")
                break
            if not status & regs.STATUS_LOAD_BUSY:
                interrupt = await bench.read(regs.INT_STATUS)
                if not interrupt & regs.INT_LOAD_ERROR:
                    raise TestFailure(f"STATUS {status:#x} with load busy clear, then INT_STATUS "
                                      f"{interrupt:#x} without the load error")
                break
            if reads > 20000:
                raise TestFailure("the load is still busy after 20,000 polls")
        watch.task.cancel()
        if not fault.hits:
            raise TestFailure(f"the load never read row {ERROR_ROW}")
        if not watch.pauses:
            raise TestFailure(f"no pause before the error on row {ERROR_ROW} ended the load")
        if not status & regs.STATUS_LOAD_ERROR or not int(dut.irq.value):
            raise TestFailure(f"STATUS {status:#x} or irq without the load error")
        model.image_load_failed(in_pause=True)
        await self.expect_status(True, "after an error during the pause")
        self.logger.info(f"load error seen after {reads} polls")

        # interrupt driven: the handler starts the next load as soon as irq rises
        await bench.write(regs.INT_STATUS, regs.INT_LOAD_ERROR)
        second = row_fault(ERROR_ROW)
        bench.dram.read_if.faults.append(second)
        watch = LoadWatch(bench)
        await bench.write(regs.CMD, regs.CMD_LOAD)
        for _ in range(50000):
            await FallingEdge(dut.clk)
            if int(dut.irq.value):
                break
        else:
            raise TestFailure("no load-error interrupt within 50,000 cycles of the second load")
        risen, outstanding = bench.cycle, watch.outstanding
        await bench.write(regs.CMD, regs.CMD_LOAD)
        watch.task.cancel()
        if outstanding:
            raise TestFailure(f"irq rose with {outstanding} bursts of the failed load outstanding")
        self.logger.info(f"reload written {bench.cycle - risen} cycles after irq rose")
        if not second.hits:
            raise TestFailure(f"the second load never read row {ERROR_ROW}")
        status = await bench.wait_status_clear(regs.STATUS_LOAD_BUSY, limit=50000)
        interrupt = await bench.read(regs.INT_STATUS)
        now = await bench.read(regs.GENERATION)
        if status & regs.STATUS_LOAD_ERROR or not interrupt & regs.INT_LOAD_DONE or \
                now != (generation + 1) & 0xFF:
            raise TestFailure(f"the reload started at the interrupt was not taken or failed: STATUS "
                              f"{status:#x}, INT_STATUS {interrupt:#x}, GENERATION {now}")
        model.image_loaded(loaded)
        bench.dfa = loaded
        await self.expect_status(False, "after the reload")
        await bench.write(regs.INT_STATUS, 0xFFFFFFFF)
        await bench.write(regs.INT_MASK, 0)

        # the stored flow restarts with the new image, a new flow scans with it
        since = len(self.env.scoreboard.observed_alerts)
        fresh = Connection("10.99.1.1", "10.99.1.2", 46901, 80, rng=rng)
        await self.send([(stored.data(0, b"an attack after the reload"), 0), (stored.ack(1), 1)]
                        + fresh.handshake() + [(fresh.data(0, b"user=abc&pass"), 0), (fresh.ack(1), 1)])
        await self.drain()
        alerts = self.env.scoreboard.observed_alerts[since:]
        rules = sorted(alert.rule for alert in alerts if alert.kind == 1)
        restarts = [alert for alert in alerts if alert.kind == ndp.ALERT_RESTART and alert.gen == now]
        if rules != [10, 12] or not restarts:
            raise TestFailure(f"rules {rules} and {len(restarts)} restart alerts after the reload, "
                              f"expected rules 10 and 12 of the new image and a restart")


# JOBS REFUSED BEFORE NO_IMAGE

@pyuvm.test()
class HaltedRefusedJobsTest(HaltTest):
    """While halted, a job of a direction blocked by a rule is BLOCKED and a packet of a flow
    reset by a rule is CLOSED, neither with an alert. Of three packets sent back to back on
    one flow, the first is NO_IMAGE with one halt alert and two RSTs. The second, of the same
    direction, and the third, of the other, are decided after it and raise no alert."""

    def loosen(self, outcome, reasons):
        """A drop whose reason depends on when the reset-flow command lands."""
        self.bench.model._uncount(outcome)
        outcome.options = [("drop", reason) for reason in reasons]
        outcome.alerts = []

    async def body(self):
        bench = self.bench
        model = bench.model
        rng = random.Random(self.seed + 100)
        blocked = Connection("10.100.0.1", "10.100.0.2", 47000, 80, rng=rng)
        reset = Connection("10.100.1.1", "10.100.1.2", 47001, 80, rng=rng)
        racing = Connection("10.100.2.1", "10.100.2.2", 47002, 80, rng=rng)
        await self.send(blocked.handshake() + [(blocked.data(0, b"xx BLOCKME yy"), 0), (blocked.ack(1), 1)])
        await self.send(reset.handshake() + [(reset.data(0, b"xx KILL\x00 yy"), 0)])
        await self.send(racing.handshake())
        await self.drain()

        await self.failed_load(ERROR_ROW, in_pause=True)
        await self.expect_status(True, "after an error during the pause")
        since = len(self.env.scoreboard.observed_alerts)
        before = await bench.counters()

        # refused before NO_IMAGE, with no alert
        await self.send([(blocked.data(0, b"blocked while halted"), 0), (blocked.ack(1), 1),
                         (reset.data(0, b"closed while halted"), 0), (reset.data(1, b"reply"), 1)])
        await self.drain()
        reasons = [item.outcome.reason for item in self.env.scoreboard.outcomes[-4:]]
        if reasons != [RSN_BLOCKED, frames.RSN_NONE, RSN_CLOSED, RSN_CLOSED]:
            raise TestFailure(f"model gives {[frames.REASON_NAMES[reason] for reason in reasons]}")
        if self.halt_alerts(since):
            raise TestFailure("a halt alert for a BLOCKED or CLOSED packet")

        # three back to back: the first resets the flow, the others are decided after it
        first_byte, reverse_end = racing.seq
        planned = []
        for frame, port in ((racing.data(0, b"first while halted"), 0),
                            (racing.data(0, b"second while halted"), 0),
                            (racing.data(1, b"reverse while halted"), 1)):
            planned.append((frame, port, False, model.process(frame, port)))
        if planned[0][3].reason != RSN_NO_IMAGE or len(planned[0][3].rsts) != 2:
            raise TestFailure("model does not reset the flow at its first packet while halted")
        self.loosen(planned[1][3], (RSN_BLOCKED, RSN_RESET_FLOW, RSN_CLOSED))
        self.loosen(planned[2][3], (RSN_RESET_FLOW, RSN_CLOSED))
        await self.send(planned)
        await self.drain()
        self.check_rst_pair(racing, 0, first_byte, reverse_end)
        alerts = self.halt_alerts(since)
        if len(alerts) != 1:
            raise TestFailure(f"{len(alerts)} halt alerts, expected one for the first packet")
        self.check_halt_alert(alerts[0], model.flows[planned[0][3].segment.key].flow_id)
        delta = self.counter_deltas(before, await bench.counters())
        if delta[CNT_NO_IMAGE] != 1 or delta[ndp.CNT_ALERT] != 1:
            raise TestFailure(f"counter 31 moved by {delta[CNT_NO_IMAGE]} and counter 3 by "
                              f"{delta[ndp.CNT_ALERT]}, expected 1 and 1")
        refused = {frames.REASON_NAMES[reason]: delta[ndp.CNT_DROP_BASE + reason]
                   for reason in (RSN_BLOCKED, RSN_RESET_FLOW, RSN_CLOSED)}
        self.logger.info(f"drops while halted, the first four packets included: {refused}")

        # a good image, then the flow reconnects
        await bench.load_image(self.rules_file)
        racing.seq = [rng.getrandbits(32), rng.getrandbits(32)]
        await self.send(racing.handshake() + [(racing.data(0, b"attack after the reload"), 0),
                                              (racing.ack(1), 1)])


# HALT ALERTS WITH NO ROOM

@pyuvm.test()
class HaltAlertLostTest(HaltTest):
    """Untracked data while halted, with the alert sink stopped: the halt alerts that find no
    room are dropped and counted, untracked ACKs among them leave while the sink stays
    stopped, and counter 31 equals the halt alerts sent plus those lost. Every packet misses
    on one full bucket, so the misses run one at a time and ingress is not held to line rate
    here."""

    load_at_bring_up = False
    packets = 200

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        rng = random.Random(self.seed + 101)
        untracked = await self.untracked_flow(rng, 101)
        self.before = await bench.counters()

        def stopped():
            while True:
                yield True
        set_pauses(bench.alert, stopped())

        # an untracked ACK now and then, forwarded while the alert sink stays stopped
        traffic = []
        for index in range(self.packets):
            traffic.append((untracked.data(0, digits(6, index)), untracked.port_of(0)))
            if index % 20 == 19:
                traffic.append((untracked.ack(1), untracked.port_of(1)))
        await self.send(traffic)
        await self.drain()
        if self.env.scoreboard.alerts_seen:
            raise TestFailure("an alert left while the sink was stopped")
        if self.env.scoreboard.outstanding() - sum(self.env.scoreboard.expected_alerts.values()):
            raise TestFailure("frames waited on the stopped alert sink")
        if not await bench.read(regs.INT_STATUS) & regs.INT_ALERT_LOST:
            raise TestFailure("INT_STATUS without alert lost")
        set_pauses(bench.alert, None)
        await ClockCycles(dut.clk, 3000)

    async def check(self):
        await super().check()
        delta = self.counter_deltas(self.before, self.results["counters"])
        sent, lost = delta[ndp.CNT_ALERT], delta[ndp.CNT_ALERT_LOST]
        seen = len(self.halt_alerts())
        self.logger.info(f"{self.packets} untracked packets: counter 31 {delta[CNT_NO_IMAGE]}, "
                         f"halt alerts sent {sent}, lost {lost}, seen {seen}")
        if delta[CNT_NO_IMAGE] != self.packets:
            raise TestFailure(f"counter 31 moved by {delta[CNT_NO_IMAGE]}, expected {self.packets}")
        if not lost:
            raise TestFailure("no halt alert was counted lost")
        if sent != seen or sent + lost != delta[CNT_NO_IMAGE]:
            raise TestFailure(f"halt alerts sent {sent} and lost {lost}, seen {seen}, counter 31 "
                              f"{delta[CNT_NO_IMAGE]}")
        for alert in self.halt_alerts():
            self.check_halt_alert(alert, ndp.UNTRACKED_FLOW_ID)


@pyuvm.test()
class UntrackedHaltDirectionTest(HaltTest):
    """Untracked data from both ends while halted: each halt alert carries its segment's
    direction bit and ingress port, and flow id FFFF_FFFF."""

    load_at_bring_up = False

    async def body(self):
        rng = random.Random(self.seed + 102)
        untracked = await self.untracked_flow(rng, 102)
        await self.send([(untracked.data(0, b"from the lower end"), untracked.port_of(0)),
                         (untracked.data(1, b"from the upper end"), untracked.port_of(1))])
        await self.drain()
        seen = sorted((alert.dir, alert.port) for alert in self.halt_alerts())
        wanted = [(0, untracked.port_of(0)), (1, untracked.port_of(1))]
        if seen != wanted:
            raise TestFailure(f"halt alerts of (direction, port) {seen}, expected {wanted}")
        for alert in self.halt_alerts():
            self.check_halt_alert(alert, ndp.UNTRACKED_FLOW_ID)


@pyuvm.test()
class HaltedResetBurstTest(HaltTest):
    """Before any load, 48 established flows (IPv4, IPv6 and VLAN-tagged) and 8 picked up
    midstream each send data back to back with egress backpressure: every flow is reset with
    its two RSTs and one halt alert, the picked-up flows with no restart alert, and no RST
    is lost while the reset requests wait for the egress stream."""

    load_at_bring_up = False
    tx_ready = 0.5

    async def body(self):
        bench = self.bench
        rng = random.Random(self.seed + 103)
        established = []
        for index in range(48):
            v6 = index % 4 == 3
            client = f"2001:db8:67::{index + 1:x}" if v6 else f"10.103.{index}.1"
            server = f"2001:db8:68::{index + 1:x}" if v6 else f"10.104.{index}.1"
            established.append(Connection(client, server, 47100 + index, 80, v6=v6,
                                          ingress=(2 * (index % 4), 2 * (index % 4) + 1),
                                          vlan=100 + index if index % 3 == 1 else None, rng=rng))
        picked = [Connection(f"10.105.{index}.1", f"10.106.{index}.1", 47200 + index, 443, rng=rng)
                  for index in range(8)]
        for connection in established:
            await self.send(connection.handshake())
        await self.drain()
        since = len(self.env.scoreboard.observed_alerts)
        before = await bench.counters()

        bench.rx_gaps(1.0)
        traffic = [(connection.data(index % 2, digits(40 + index, index)),
                    connection.port_of(index % 2))
                   for index, connection in enumerate(established + picked)]
        await self.send(traffic)
        await self.drain()

        flows = len(traffic)
        delta = self.counter_deltas(before, await bench.counters())
        alerts = self.env.scoreboard.observed_alerts[since:]
        halts = [alert for alert in alerts if alert.kind == ndp.ALERT_HALT]
        self.logger.info(f"{flows} flows reset while halted: {len(halts)} halt alerts, "
                         f"{delta[ndp.CNT_RST]} RSTs, counter 31 {delta[CNT_NO_IMAGE]}")
        if len(halts) != flows or len(alerts) != flows:
            raise TestFailure(f"{len(alerts)} alerts of which {len(halts)} halt alerts, expected "
                              f"{flows} halt alerts alone")
        if delta[CNT_NO_IMAGE] != flows or delta[ndp.CNT_RST] != 2 * flows or delta[ndp.CNT_RESTART]:
            raise TestFailure(f"counter 31 {delta[CNT_NO_IMAGE]}, RSTs {delta[ndp.CNT_RST]}, restarts "
                              f"{delta[ndp.CNT_RESTART]}; expected {flows}, {2 * flows} and 0")


@pyuvm.test()
class HaltedHeldSegmentsTest(HaltTest):
    """Before any load, two segments wait out of order behind a gap. The gap filler is dropped
    with NO_IMAGE and resets the flow, and the held segments are freed with their cells and
    raise no alert."""

    load_at_bring_up = False

    async def body(self):
        bench = self.bench
        rng = random.Random(self.seed + 104)
        connection = Connection("10.107.0.1", "10.107.0.2", 47300, 80, rng=rng)
        await self.send(connection.handshake())
        await self.drain()
        first_byte, reverse_end = connection.seq
        gap = digits(300)
        later = [digits(200, 1), digits(200, 2)]
        connection.seq[0] = (first_byte + len(gap)) & 0xFFFFFFFF
        held = [connection.data(0, piece) for piece in later]
        connection.seq[0] = first_byte
        await self.send([(frame, 0) for frame in held])
        await self.drain()
        if any(item.outcome.action != "held" for item in self.env.scoreboard.outcomes[-2:]):
            raise TestFailure("model does not hold the two segments behind the gap")
        cells = await bench.read(regs.FREE_CELLS) & 0xFFF
        since = len(self.env.scoreboard.observed_alerts)

        await self.send([(connection.data(0, gap), 0)])
        await self.drain()
        await self.send([(connection.ack(1), 1)])
        await self.drain()
        self.check_rst_pair(connection, 0, first_byte, reverse_end)
        alerts = self.env.scoreboard.observed_alerts[since:]
        if len(alerts) != 1 or alerts[0].kind != ndp.ALERT_HALT:
            raise TestFailure(f"alerts {[alert.kind for alert in alerts]}, expected one halt alert")
        freed = await bench.read(regs.FREE_CELLS) & 0xFFF
        self.logger.info(f"free cells {cells} with two segments held, {freed} after the reset")


@pyuvm.test()
class LoadWhileHaltedTest(HaltTest):
    """Before any load, one flow's data is dropped with NO_IMAGE. A 4,096-state image is then
    loaded, and data of three flows opened while halted is sent once the pause has begun: it
    waits through the pause and is scanned with the new image, each direction restarting from
    generation 0."""

    load_at_bring_up = False

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        model = bench.model
        rng = random.Random(self.seed + 105)
        connections = [Connection(f"10.108.{index}.1", f"10.108.{index}.2", 47400 + index, 80, rng=rng)
                       for index in range(4)]
        for connection in connections:
            await self.send(connection.handshake())
        await self.drain()
        await self.send([(connections[0].data(0, b"dropped while halted"), 0)])
        await self.drain()

        # the model scans with the new image from here on
        loaded = self.stage("rules_basic.txt")
        model.image_loaded(loaded)
        bench.dfa = loaded
        watch = LoadWatch(bench)
        await bench.write(regs.CMD, regs.CMD_LOAD)
        for _ in range(20000):
            await FallingEdge(dut.clk)
            if int(dut.tab.pause_req.value):
                break
        else:
            raise TestFailure("no pause within 20,000 cycles of the load command")
        paused_at = bench.cycle
        traffic = []
        for connection in connections[1:]:
            traffic += [(connection.data(0, b"an attack during the pause"), 0), (connection.ack(1), 1)]
        await self.send(traffic)
        status = await bench.wait_status_clear(regs.STATUS_LOAD_BUSY, limit=50000)
        watch.task.cancel()
        if status & regs.STATUS_LOAD_ERROR or status & regs.STATUS_SCAN_HALTED or \
                not status & regs.STATUS_IMAGE_VALID:
            raise TestFailure(f"STATUS {status:#x} after a good load from the halted state")
        if await bench.read(regs.GENERATION) != 1:
            raise TestFailure("GENERATION did not advance to 1")
        await self.drain()
        if not watch.pauses:
            raise TestFailure("the pause request never fell")
        first, last = watch.pauses[0]
        sent = [item.sent_cycle for item in self.env.scoreboard.outcomes[-len(traffic):]]
        self.logger.info(f"pause {first}..{last}, data sent at cycles {sent[::2]} from {paused_at}")


@pyuvm.test()
class LastRowErrorTest(HaltTest):
    """DECERR on the burst of the last transition row, read during the pause: every other row
    is written and the load still halts scanning. Data is then dropped with NO_IMAGE, and
    after a good load the flow reconnects and is scanned."""

    async def body(self):
        bench = self.bench
        rng = random.Random(self.seed + 106)
        connection = Connection("10.109.0.1", "10.109.0.2", 47500, 80, rng=rng)
        await self.send(connection.handshake() + [(connection.data(0, b"attack before"), 0),
                                                  (connection.ack(1), 1)])
        await self.drain()
        await self.failed_load(dfa_model.STATES - 1, in_pause=True, resp=AxiResp.DECERR)
        await self.expect_status(True, "after an error on the last row")
        await self.send([(connection.data(0, b"attack while halted"), 0)])
        await self.drain()
        await bench.load_image(self.rules_file)
        connection.seq = [rng.getrandbits(32), rng.getrandbits(32)]
        await self.send(connection.handshake() + [(connection.data(0, b"attack after"), 0),
                                                  (connection.ack(1), 1)])
