import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, ReadOnly

from . import cycles
from .cycles import CLOCK_PS
from .fast_io import raw

READY_OUTPUTS = ("s_axis_rx_tready", "s_axil_awready", "s_axil_wready", "s_axil_arready",
                 "m_axi_bready", "m_axi_rready")
VALID_OUTPUTS = ("m_axis_tx_tvalid", "m_axis_alert_tvalid", "s_axil_bvalid", "s_axil_rvalid",
                 "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid")

# channels whose offers and handshakes are kept after a release, as (name, valid, ready)
CHANNELS = (("s_axil_aw", "s_axil_awvalid", "s_axil_awready"),
            ("s_axil_w", "s_axil_wvalid", "s_axil_wready"),
            ("s_axil_ar", "s_axil_arvalid", "s_axil_arready"),
            ("s_axis_rx", "s_axis_rx_tvalid", "s_axis_rx_tready"))


def level(dut, name):
    text = str(getattr(dut, name).value)
    return int(text, 2) if all(bit in "01" for bit in text) else None


class Violation:
    def __init__(self, port, expected, seen, when):
        self.port = port
        self.expected = expected
        self.seen = seen
        self.time_ns = get_sim_time("ns")
        self.cycle = cycles.count()
        self.when = when

    def __str__(self):
        return (f"{self.time_ns:.3f} ns (cycle {self.cycle}): {self.port} {self.seen}, "
                f"expected {self.expected} {self.when}")


class ResetWatch:
    """Handshake outputs against rst_n, checked as rst_n falls and in the middle of every
    cycle, and what the ports did after each release.

    A rising edge samples the level that rst_n had before it. Tests change rst_n right
    after a rising edge, never at one.
    """

    def __init__(self, dut):
        self.dut = dut
        self.violations = []
        self.ready_checks = 0
        self.valid_checks = 0
        self.reset_edges = 0            # rising edges that sampled rst_n low
        self.low_edges = 0              # of them, in the current or last reset
        self.previous_low = False       # the edge before the last one sampled rst_n low
        self.changes = [(get_sim_time("ps"), level(dut, "rst_n"))]
        self.releases = []
        self.tasks = [cocotb.start_soon(self._changes()), cocotb.start_soon(self._cycles())]

    def stop(self):
        for task in self.tasks:
            task.cancel()

    @property
    def release(self):
        return self.releases[-1] if self.releases else None

    def level_before(self, time_ps):
        value = self.changes[0][1]
        for when, changed in self.changes:
            if when >= time_ps:
                break
            value = changed
        return value

    def _flag(self, port, seen, when):
        violation = Violation(port, 0, "X" if seen is None else seen, when)
        self.violations.append(violation)
        cocotb.log.error(f"reset watch: {violation}")

    def _readies(self, when):
        self.ready_checks += 1
        for name in READY_OUTPUTS:
            value = level(self.dut, name)
            if value != 0:
                self._flag(name, value, when)

    async def _changes(self):
        signal = self.dut.rst_n
        while True:
            await signal.value_change
            now = level(self.dut, "rst_n")
            self.changes = self.changes[-3:] + [(get_sim_time("ps"), now)]
            await ReadOnly()
            if now == 0:
                self._readies("as rst_n falls")

    async def _cycles(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            sampled_low = self.level_before(get_sim_time("ps") - CLOCK_PS // 2) == 0
            if level(dut, "rst_n") == 0:
                self._readies("while rst_n is low")

            # the rising edge half a cycle ago
            if sampled_low:
                self.reset_edges += 1
                self.low_edges = self.low_edges + 1 if self.previous_low else 1
                self.valid_checks += 1
                for name in VALID_OUTPUTS:
                    value = level(dut, name)
                    if value != 0:
                        self._flag(name, value, f"after rising edge {self.low_edges} with rst_n low")
            elif self.previous_low:
                self.releases.append(Release(cycles.count(), self.low_edges))
            self.previous_low = sampled_low
            if not sampled_low and self.release is not None:
                self.release.sample(dut)


class Release:
    """What the ports did after one reset, in cycles from the first rising edge that sampled
    rst_n high. Cycle 1 is the first cycle after reset."""

    window = 40000                      # cycles sampled after the release

    def __init__(self, edge, low_edges):
        self.edge = edge
        self.low_edges = low_edges
        self.offers = {name: [] for name, _, _ in CHANNELS}
        self.handshakes = {name: [] for name, _, _ in CHANNELS}
        self.first_valid = {}           # valid output -> first cycle in which it was 1
        self.irq_first = None

    def cycle_now(self):
        return cycles.count() - self.edge + 1

    def sample(self, dut):
        now = self.cycle_now()
        if now > self.window:
            return
        for name, valid, ready in CHANNELS:
            if raw(getattr(dut, valid)):
                if len(self.offers[name]) < 64:
                    self.offers[name].append(now)
                if raw(getattr(dut, ready)) and len(self.handshakes[name]) < 64:
                    self.handshakes[name].append(now)
        for name in VALID_OUTPUTS:
            if name not in self.first_valid and raw(getattr(dut, name)):
                self.first_valid[name] = now
        if self.irq_first is None:
            self.irq_first = level(dut, "irq")
