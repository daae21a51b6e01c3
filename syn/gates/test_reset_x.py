"""Reset of the nh_top netlist from an unknown state."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

# The flops start unknown in a four-state simulation. We hold reset for a
# few cycles and then watch the control outputs, which must all be known
# from the first cycle after release, while every input is held at zero.
RESET_CYCLES = 16
WATCH_CYCLES = 400

INPUTS = [
    "s_axil_awvalid", "s_axil_awaddr", "s_axil_awprot", "s_axil_wvalid", "s_axil_wdata",
    "s_axil_wstrb", "s_axil_bready", "s_axil_arvalid", "s_axil_araddr", "s_axil_arprot",
    "s_axil_rready",
    "m_ctrl_awready", "m_ctrl_wready", "m_ctrl_bvalid", "m_ctrl_bid", "m_ctrl_bresp",
    "m_ctrl_arready", "m_ctrl_rvalid", "m_ctrl_rid", "m_ctrl_rdata", "m_ctrl_rresp",
    "m_ctrl_rlast",
    "m_rd0_arready", "m_rd0_rvalid", "m_rd0_rid", "m_rd0_rdata", "m_rd0_rresp", "m_rd0_rlast",
    "m_rd1_arready", "m_rd1_rvalid", "m_rd1_rid", "m_rd1_rdata", "m_rd1_rresp", "m_rd1_rlast",
    "m_out_awready", "m_out_wready", "m_out_bvalid", "m_out_bid", "m_out_bresp",
    "m_axis_tready",
]

# Every valid, ready, interrupt and response output
CONTROL_OUTPUTS = [
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_bresp", "s_axil_arready",
    "s_axil_rvalid", "s_axil_rresp",
    "m_ctrl_awvalid", "m_ctrl_wvalid", "m_ctrl_bready", "m_ctrl_arvalid", "m_ctrl_rready",
    "m_rd0_arvalid", "m_rd0_rready", "m_rd1_arvalid", "m_rd1_rready",
    "m_out_awvalid", "m_out_wvalid", "m_out_bready",
    "m_axis_tvalid",
    "irq",
]


@cocotb.test()
async def test_reset_from_x(dut):
    """Every control output is known from the first cycle after reset."""
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    await ClockCycles(dut.clk, RESET_CYCLES)
    dut.rst_n.value = 1

    first_unknown = {}
    for cycle in range(WATCH_CYCLES):
        await FallingEdge(dut.clk)
        for name in CONTROL_OUTPUTS:
            if name not in first_unknown and not getattr(dut, name).value.is_resolvable:
                first_unknown[name] = cycle
    for name, cycle in sorted(first_unknown.items(), key=lambda item: item[1]):
        dut._log.error("%s unknown at cycle %d after reset", name, cycle)
    assert not first_unknown, f"{len(first_unknown)} control outputs unknown after reset"
    dut._log.info("%d control outputs known for %d cycles after reset", len(CONTROL_OUTPUTS), WATCH_CYCLES)
