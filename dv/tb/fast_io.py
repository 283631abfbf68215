import types

from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamFrame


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


async def _sink_run(self):
    # The receive loop of AxiStreamSink, reading each bus field once a beat instead
    # of once a byte lane. Frames, handshakes and pauses are as in the original.
    frame = None
    self.active = False
    bus = self.bus
    lanes = self.byte_lanes
    has_tkeep = hasattr(bus, "tkeep")
    has_tdest = hasattr(bus, "tdest")
    has_tuser = hasattr(bus, "tuser")
    clock_edge_event = RisingEdge(self.clock)
    wake_event = self.wake_event.wait()

    while True:
        pause_sample = bool(self.pause)
        await clock_edge_event
        tvalid_sample = raw(bus.tvalid)
        if raw(bus.tready) and tvalid_sample:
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

        paused = self.full() or pause_sample
        bus.tready.value = not paused
        if (not tvalid_sample or paused) and pause_sample == bool(self.pause):
            self.wake_event.clear()
            await wake_event


def quicken(sink):
    """Give a stream sink the faster receive loop. Call it before reset is released, when
    the sink starts its loop."""
    sink._run = types.MethodType(_sink_run, sink)
