"""Control outputs of a netlist after reset from unknown state"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CLOCK_PS = 2780
RESET_CYCLES = 8
CHECK_CYCLES = 200

INPUTS = [
    "s_axis_req_tvalid", "s_axis_req_tdata", "m_axis_res_tready", "s_axi_awid", "s_axi_awaddr",
    "s_axi_awlen", "s_axi_awsize", "s_axi_awburst", "s_axi_awlock", "s_axi_awcache", "s_axi_awprot",
    "s_axi_awvalid", "s_axi_wdata", "s_axi_wstrb", "s_axi_wlast", "s_axi_wvalid", "s_axi_bready",
    "s_axi_arid", "s_axi_araddr", "s_axi_arlen", "s_axi_arsize", "s_axi_arburst", "s_axi_arlock",
    "s_axi_arcache", "s_axi_arprot", "s_axi_arvalid", "s_axi_rready", "s_axil_awaddr",
    "s_axil_awprot", "s_axil_awvalid", "s_axil_wdata", "s_axil_wstrb", "s_axil_wvalid",
    "s_axil_bready", "s_axil_araddr", "s_axil_arprot", "s_axil_arvalid", "s_axil_rready",
]

CONTROL_OUTPUTS = [
    "s_axis_req_tready",
    "m_axis_res_tvalid",
    "s_axi_awready",
    "s_axi_wready",
    "s_axi_bvalid",
    "s_axi_arready",
    "s_axi_rvalid",
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_bvalid",
    "s_axil_arready",
    "s_axil_rvalid",
    "irq",
]


def unknown_outputs(dut):
    return [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]


@cocotb.test()
async def reset_from_unknown(dut):
    """Every control output is known from the last reset cycle on, with all inputs idle"""

    # Hold every input low, reset included
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))

    # Reset
    for _ in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
    dut._log.info(f"control outputs unknown in the last reset cycle: {unknown_outputs(dut) or 'none'}")
    unknown = {name: 0 for name in unknown_outputs(dut)}
    dut.rst_n.value = 1

    # Check every cycle after reset
    for cycle in range(CHECK_CYCLES):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        for name in unknown_outputs(dut):
            unknown.setdefault(name, cycle + 1)
    if unknown:
        raise AssertionError(
            "control outputs unknown after reset (first cycle after reset at which each was seen): "
            + ", ".join(f"{name} {cycle}" for name, cycle in sorted(unknown.items()))
        )
    dut._log.info(f"all {len(CONTROL_OUTPUTS)} control outputs known for {CHECK_CYCLES} cycles after reset")
