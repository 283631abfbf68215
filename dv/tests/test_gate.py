import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from tb.env import CLOCK_PS, TestFailure

RESET_CYCLES = 10
CHECKED_CYCLES = 500

CONTROL_OUTPUTS = (
    "s_axis_rx_tready",
    "m_axis_tx_tvalid",
    "m_axis_alert_tvalid",
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
    "irq",
)

VALID_INPUTS = (
    "s_axis_rx_tvalid",
    "s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid",
    "m_axi_bvalid", "m_axi_rvalid",
)

READY_INPUTS = (
    "m_axis_tx_tready", "m_axis_alert_tready",
    "s_axil_bready", "s_axil_rready",
    "m_axi_awready", "m_axi_wready", "m_axi_arready",
)


def unknown_outputs(dut):
    return [name for name in CONTROL_OUTPUTS
            if any(bit not in "01" for bit in str(getattr(dut, name).value))]


@cocotb.test()
async def control_outputs_known_after_reset(dut):
    """From power-up with idle inputs, every valid, ready and irq output is 0 or 1 after reset."""

    # Idle inputs. The data inputs are not driven, so in four states they float
    # and read as X, as a bus may leave them while valid is low.
    for name in VALID_INPUTS:
        getattr(dut, name).value = 0
    for name in READY_INPUTS:
        getattr(dut, name).value = 1

    # reset low before the first edge, as the bench does
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
    unknown_in_reset = unknown_outputs(dut)
    dut.rst_n.value = 1
    if unknown_in_reset:
        dut._log.info("unknown in the last reset cycle: " + ", ".join(unknown_in_reset))

    # sampled mid-cycle, once the outputs have settled after the edge
    unknown_cycles = {}
    for cycle in range(1, CHECKED_CYCLES + 1):
        await FallingEdge(dut.clk)
        for name in unknown_outputs(dut):
            unknown_cycles.setdefault(name, []).append(cycle)

    if unknown_cycles:
        lines = [f"{name} unknown in {len(cycles)} cycles, first {cycles[0]}, last {cycles[-1]}"
                 for name, cycles in unknown_cycles.items()]
        for line in lines:
            dut._log.error(line)
        raise TestFailure(f"{len(unknown_cycles)} control outputs unknown after reset release: "
                          + "; ".join(lines))
    dut._log.info(f"{len(CONTROL_OUTPUTS)} control outputs known in each of {CHECKED_CYCLES} "
                  "cycles after reset release")
