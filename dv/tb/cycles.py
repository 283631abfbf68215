from cocotb import simulator
from cocotb.clock import Clock
from cocotb.utils import get_sim_steps
from cocotb.triggers import ClockCycles, RisingEdge, Timer

CLOCK_PS = 2500

_clock = None
_period = None              # simulator steps
_first_edge = None          # step of the first rising edge


def _now():
    high, low = simulator.get_sim_time()
    return high << 32 | low


def start(clock):
    """Starts the bench clock low, so its first rising edge comes half a period from now."""
    global _clock, _period, _first_edge
    _clock = clock
    _period = get_sim_steps(CLOCK_PS, "ps")
    _first_edge = _now() + _period // 2
    return Clock(clock, CLOCK_PS, unit="ps").start(start_high=False)


def count():
    """Rising edges of the bench clock so far, read from the simulation time.

    In the time step of an edge, the edge counts only once the clock has risen,
    so a task woken there by a timer ahead of the clock still sees the cycle
    before.
    """
    if _first_edge is None:
        return 0
    now = _now()
    if now < _first_edge:
        return 0
    passed, offset = divmod(now - _first_edge, _period)
    if offset == 0 and _clock._handle.get_signal_val_binstr() != "1":
        return passed
    return passed + 1


# LONG WAITS
# A wait of many cycles sleeps on a timer to the falling edge before its last
# rising edge, so the test's Python wakes twice instead of once a cycle.

_edge_wait = ClockCycles._wait


async def _wait(self):
    cycles = self._num_cycles
    if _clock is None or cycles < 3 or self._edge_type is not RisingEdge or \
            self._signal._path != _clock._path:
        return await _edge_wait(self)
    last = _first_edge + (count() + cycles - 1) * _period
    await Timer(last - _period // 2 - _now(), unit="step")
    await RisingEdge(self._signal)
    return self


ClockCycles._wait = _wait
