import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from tb import regs
from tb.env import CELLS, ENGINES, MSHRS, SMALL, NdpTest, TestFailure
from tb.traffic import Connection


async def first_cycle_read(test, address=regs.ID):
    """Queue a register read while in reset, so its AR valid rises in the first cycle after it."""
    bench = test.bench
    dut = cocotb.top
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 5)
    read = cocotb.start_soon(bench.read(address))
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    released = bench.cycle
    value = await read
    return value, bench.cycle - released


@pyuvm.test()
class StartupTest(NdpTest):
    async def bring_up(self):
        bench = self.bench
        dut = cocotb.top

        # register access right after reset
        value, cycles = await first_cycle_read(self)
        if value != regs.ID_VALUE:
            raise TestFailure(f"ID read in the first cycle after reset gave {value:#x}")
        self.logger.info(f"first-cycle ID read completed {cycles} cycles after reset release")

        # reset values
        build = await bench.read(regs.BUILD)
        expected_build = ENGINES | MSHRS << 8 | int(SMALL) << 16
        if build != expected_build:
            raise TestFailure(f"BUILD {build:#x}, expected {expected_build:#x}")
        for address, value in regs.RESET_VALUES.items():
            observed = await bench.read(address)
            if observed != value:
                raise TestFailure(f"register {address:#05x} reset value {observed:#x}, expected {value:#x}")
        if await bench.read(regs.FREE_CELLS) & 0xFFF != CELLS:
            raise TestFailure("FREE_CELLS after reset")
        if await bench.read(0x1F0) != 0:
            raise TestFailure("unmapped register does not read 0")

        # read-write registers hold what was written
        await bench.write(regs.QUANTUM, 0x1234)
        if await bench.read(regs.QUANTUM) != 0x1234:
            raise TestFailure("QUANTUM write")

        # ingress stays closed until enabled
        if int(dut.s_axis_rx_tready.value) != 0:
            raise TestFailure("s_axis_rx_tready high before enable")
        await super().bring_up()

    async def body(self):
        connection = Connection("10.1.0.1", "10.1.0.2", 40000, 80)
        await self.send(connection.handshake() + [(connection.data(0, b"GET /ad"), 0)]
                        + connection.close())


@pyuvm.test()
class BadImageTest(NdpTest):
    async def bring_up(self):
        bench = self.bench
        await bench.configure()
        await bench.table_clear()
        bench.dram.write(0x0010_0000, bytes(64))
        await bench.write(regs.CMD, regs.CMD_LOAD)
        status = await bench.wait_status_clear(regs.STATUS_LOAD_BUSY)
        if not status & regs.STATUS_LOAD_ERROR:
            raise TestFailure(f"bad magic did not set load error, STATUS {status:#x}")
        if not await bench.read(regs.INT_STATUS) & regs.INT_LOAD_ERROR:
            raise TestFailure("INT_STATUS load error not set")
        await bench.write(regs.INT_MASK, regs.INT_LOAD_ERROR)
        await ClockCycles(cocotb.top.clk, 2)
        if int(cocotb.top.irq.value) != 1:
            raise TestFailure("irq low with a masked-in load error")
        await bench.write(regs.INT_STATUS, regs.INT_LOAD_ERROR)
        await ClockCycles(cocotb.top.clk, 2)
        if int(cocotb.top.irq.value) != 0:
            raise TestFailure("irq still high after W1C")
        await bench.load_image()
        await bench.enable()


@pyuvm.test()
class EnableMidFrameTest(NdpTest):
    """Clearing enable during a frame takes that frame whole and closes ingress after it."""

    rx_valid = 0.25

    async def body(self):
        bench = self.bench
        dut = cocotb.top
        connection = Connection("10.1.1.1", "10.1.1.2", 40001, 80)
        await self.send(connection.handshake())
        await self.drain()

        await self.send([(connection.data(0, bytes(1800)), 0)])
        while not int(dut.s_axis_rx_tvalid.value):
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 20)
        await bench.enable(False)
        await bench.rx.wait()

        # the next frame must wait while disabled
        await self.send([(connection.data(0, b"after enable"), 0)])
        await ClockCycles(dut.clk, 300)
        if bench.rx.idle():
            raise TestFailure("a frame was taken while disabled")
        await bench.enable(True)
        await self.send(connection.close())
