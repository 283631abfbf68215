import types

from cocotb.simtime import get_sim_time
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamFrame

from . import cycles


def raw(handle):
    """Integer value of a signal, 0 while any bit is unknown.

    This reads the simulator's bit string directly, which skips the LogicArray
    that .value builds and costs about a fifth of it in a per-cycle monitor.
    """
    text = handle._handle.get_signal_val_binstr()
    try:
        return int(text, 2)
    except ValueError:
        return 0


# PAUSES
# The stream models set their pause from a generator in a task of their own
# that wakes every cycle. A channel given planned pauses instead reads the
# value of the current cycle when it needs one, and the values of the cycles
# in between are drawn and dropped, so a generator still gives one value a cycle.

class PausePlan:
    def __init__(self, generator):
        self.generator = generator
        self.next_cycle = cycles.count()
        self.value = False

    def at(self, cycle):
        generator = self.generator
        while self.next_cycle <= cycle:
            self.value = next(generator, self.value)
            self.next_cycle += 1
        return self.value


def _get_pause(self):
    plan = self._pause_plan
    return self._pause if plan is None else plan.at(cycles.count())


def _set_pause(self, value):
    self._pause_plan = None
    if self._pause != value:
        self._pause_update(value)
    self._pause = value


def _set_pause_generator(self, generator=None):
    if self._pause_cr is not None:
        self._pause_cr.kill()
        self._pause_cr = None
    self._pause_generator = generator
    self._pause_plan = PausePlan(generator) if generator is not None else None

    # a sink asleep on an idle bus drives its ready again
    if self._plan_wakes:
        self.wake_event.set()


_planned_classes = {}


def plan_pauses(channel, sink=False):
    """Give a stream source or sink planned pauses. A sink must also run one of the receive
    loops below, because the library's loop sleeps through a pause until the pause task
    wakes it."""
    kind = type(channel)
    if kind not in _planned_classes:
        _planned_classes[kind] = type(kind.__name__, (kind,), {
            "pause": property(_get_pause, _set_pause),
            "set_pause_generator": _set_pause_generator})
    channel.__class__ = _planned_classes[kind]
    channel._pause_plan = None
    channel._plan_wakes = sink


# SEND LOOP
# The send loop of AxiStreamSource with each beat's fields packed from slices
# of the frame instead of one byte lane at a time.

async def _stream_source_run(self):
    frame = None
    offset = 0
    self.active = False
    bus = self.bus
    lanes = self.byte_lanes
    has_tlast = hasattr(bus, "tlast")
    has_tkeep = hasattr(bus, "tkeep")
    has_tid = hasattr(bus, "tid")
    has_tdest = hasattr(bus, "tdest")
    has_tuser = hasattr(bus, "tuser")
    tvalid, tready = bus.tvalid, bus.tready
    clock_edge_event = RisingEdge(self.clock)

    while True:
        await clock_edge_event
        if raw(tready) or not raw(tvalid):
            if not frame and not self.queue.empty():
                frame = self.queue.get_nowait()
                self.dequeue_event.set()
                self.queue_occupancy_bytes -= len(frame)
                self.queue_occupancy_frames -= 1
                self.current_frame = frame
                frame.sim_time_start = get_sim_time()
                frame.sim_time_end = None
                frame.normalize()
                self.active = True
                offset = 0

            if frame and not self.pause:
                end = min(offset + lanes, len(frame.tdata))
                last = end - 1
                data = int.from_bytes(bytes(frame.tdata[offset:end]), "little")
                keep = 0
                for lane, bit in enumerate(frame.tkeep[offset:end]):
                    keep |= (bit & 1) << lane
                ident, dest, user = frame.tid[last], frame.tdest[last], frame.tuser[last]
                final = end >= len(frame.tdata)
                offset = end
                if final:
                    frame.sim_time_end = get_sim_time()
                    frame.handle_tx_complete()
                    frame = None
                    self.current_frame = None

                bus.tdata.value = data
                tvalid.value = 1
                if has_tlast:
                    bus.tlast.value = int(final)
                if has_tkeep:
                    bus.tkeep.value = keep
                if has_tid:
                    bus.tid.value = ident
                if has_tdest:
                    bus.tdest.value = dest
                if has_tuser:
                    bus.tuser.value = user
            else:
                tvalid.value = 0
                if has_tlast:
                    bus.tlast.value = 0
                self.active = bool(frame)
                if not frame and self.queue.empty():
                    self.idle_event.set()
                    self.active_event.clear()
                    await self.active_event.wait()


# RECEIVE LOOPS
# Both read each bus field once a beat through raw(), sleep only while valid is
# low, and drive ready only when it changes. Frames, transactions and
# handshakes are as in the library.

async def _stream_sink_run(self):
    frame = None
    self.active = False
    bus = self.bus
    lanes = self.byte_lanes
    has_tkeep = hasattr(bus, "tkeep")
    has_tdest = hasattr(bus, "tdest")
    has_tuser = hasattr(bus, "tuser")
    tvalid, tready = bus.tvalid, bus.tready
    clock_edge_event = RisingEdge(self.clock)
    wake_event = self.wake_event.wait()
    driven = None

    while True:
        await clock_edge_event
        valid = raw(tvalid)
        if valid and raw(tready):
            if not frame:
                frame = AxiStreamFrame(bytearray(), [], [], [], [])
                frame.sim_time_start = get_sim_time()
                self.active = True
            frame.tdata.extend(raw(bus.tdata).to_bytes(lanes, "little"))
            keep = raw(bus.tkeep) if has_tkeep else (1 << lanes) - 1
            frame.tkeep.extend(keep >> offset & 1 for offset in range(lanes))
            if has_tdest:
                frame.tdest.extend([raw(bus.tdest)] * lanes)
            if has_tuser:
                frame.tuser.extend([raw(bus.tuser)] * lanes)
            if raw(bus.tlast):
                frame.sim_time_end = get_sim_time()
                self.queue_occupancy_bytes += len(frame)
                self.queue_occupancy_frames += 1
                self.queue.put_nowait(frame)
                self.active_event.set()
                frame = None
        else:
            self.active = bool(frame)

        accept = not (self.full() or self.pause)
        if accept != driven:
            tready.value = driven = accept
        if not valid:
            self.wake_event.clear()
            await wake_event
            accept = not (self.full() or self.pause)
            if accept != driven:
                tready.value = driven = accept


async def _channel_sink_run(self):
    signals = list(self.bus._signals.items())
    valid, ready = self.valid, self.ready
    clock_edge_event = RisingEdge(self.clock)
    wake_event = self.wake_event.wait()
    driven = None

    while True:
        await clock_edge_event
        valid_sample = raw(valid)
        if valid_sample and raw(ready):
            item = self._transaction_obj()
            for name, handle in signals:
                setattr(item, name, raw(handle))
            self.queue.put_nowait(item)
            self.active_event.set()

        accept = not (self.full() or self.pause)
        if accept != driven:
            ready.value = driven = accept
        if not valid_sample:
            self.wake_event.clear()
            await wake_event
            accept = not (self.full() or self.pause)
            if accept != driven:
                ready.value = driven = accept


def quicken_source(source):
    """Give an AXI4-Stream source the faster send loop and planned pauses. Call it before
    reset is released."""
    plan_pauses(source)
    source._run = types.MethodType(_stream_source_run, source)


def quicken(sink):
    """Give an AXI4-Stream sink the faster receive loop and planned pauses. Call it before
    reset is released, when the sink starts its loop."""
    if not hasattr(sink, "_pause_plan"):
        plan_pauses(sink, sink=True)
    sink._run = types.MethodType(_stream_sink_run, sink)


def quicken_channel(sink):
    """The same for a sink of one AXI4 channel (AR, AW or W)."""
    plan_pauses(sink, sink=True)
    sink._run = types.MethodType(_channel_sink_run, sink)
