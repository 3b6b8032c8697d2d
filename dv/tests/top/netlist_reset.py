"""Netlist from unknown state to its first results"""

import os
import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from apl_model import BUILDS, IPV4, IPV6, Model, Request, Result

CLOCK_PS = 2780
RESET_CYCLES = 8
PROGRESS_CYCLES = 256
TAIL_CYCLES = 16

# Allow this many cycles past the cycle that the specification gives before a wait is given up
WAIT_MARGIN = 64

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


def high_outputs(dut):
    return [name for name in CONTROL_OUTPUTS if getattr(dut, name).value.is_resolvable and int(getattr(dut, name).value)]


def first_requests(build):
    """A miss of each family and a bad VRF, all on the empty tables after init"""
    return [
        Request(tag=0x1234, vrf=0, family=IPV4, dst_addr=0x0A010203, flow_hash=0x0F0F),
        Request(tag=0x5678, vrf=build.vrf_count - 1, family=IPV6, dst_addr=0x20010DB8 << 96),
        Request(tag=0x9ABC, vrf=build.vrf_count, family=IPV4, dst_addr=0xC0A80001),
    ]


@cocotb.test()
async def reset_to_first_results(dut):
    """Control outputs stay known from the last reset cycle on, through init to the first results"""

    build = BUILDS[os.environ.get("APL_NETLIST_BUILD", "small")]
    model = Model(build)
    requests = first_requests(build)
    expected = [model.lookup(request) for request in requests]
    first_ready_cycle = build.init_depth + 1
    started = time.monotonic()

    # Hold every input low, reset included
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))

    # Check the last reset cycle
    for _ in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
    unknown = {name: -1 for name in unknown_outputs(dut)}
    errors = [f"{name} high in reset" for name in high_outputs(dut)]
    dut._log.info(f"last reset cycle: unknown {sorted(unknown) or 'none'}, high {high_outputs(dut) or 'none'}")

    # Leave reset with the result port ready
    dut.rst_n.value = 1
    dut.m_axis_res_tready.value = 1
    dut._log.info(
        f"{build.name} build: init sweep of {build.init_depth} cycles, "
        f"request port expected ready in cycle {first_ready_cycle}"
    )

    # Run cycle by cycle, reading the outputs mid-cycle
    ready_cycle = None
    sent = []
    received = []
    cycle = -1
    while True:
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        cycle += 1

        # Note unknown control outputs
        for name in unknown_outputs(dut):
            unknown.setdefault(name, cycle)
        tready = dut.s_axis_req_tready.value
        tvalid = dut.m_axis_res_tvalid.value
        tready = int(tready) if tready.is_resolvable else 0
        tvalid = int(tvalid) if tvalid.is_resolvable else 0

        # Check the request port against init
        if tready and ready_cycle is None:
            ready_cycle = cycle
            dut._log.info(f"cycle {cycle}: s_axis_req_tready high with m_axis_res_tready high")
            if cycle != first_ready_cycle:
                errors.append(f"s_axis_req_tready first high in cycle {cycle}, not {first_ready_cycle}")

        # Collect a result, which leaves now because m_axis_res_tready is high
        if tvalid:
            data = dut.m_axis_res_tdata.value
            index = len(received)
            word = int(data) if data.is_resolvable else None
            received.append(word)
            if index >= len(sent):
                errors.append(f"cycle {cycle}: result with no request outstanding")
            else:
                due = sent[index] + build.lookup_latency
                got = Result.unpack(word).describe() if word is not None else f"unknown {data}"
                dut._log.info(f"cycle {cycle}: result {index} tag {requests[index].tag:#06x} {got}")
                if word != expected[index].pack():
                    errors.append(
                        f"result {index}: {word if word is None else hex(word)}, "
                        f"expected {expected[index].pack():#x} ({expected[index].describe()})"
                    )
                if cycle != due:
                    errors.append(f"result {index} left in cycle {cycle}, expected in cycle {due}")

        # Drive the next request back to back while the port is ready
        dut.s_axis_req_tvalid.value = 0
        if tready and len(sent) < len(requests):
            dut.s_axis_req_tvalid.value = 1
            dut.s_axis_req_tdata.value = requests[len(sent)].pack()
            dut._log.info(f"cycle {cycle}: request {len(sent)} {requests[len(sent)].describe()}")
            sent.append(cycle)

        # Report progress
        if cycle % PROGRESS_CYCLES == 0:
            elapsed = time.monotonic() - started
            dut._log.info(f"cycle {cycle}, {elapsed:.0f} s, unknown so far {sorted(unknown) or 'none'}")

        # Stop after the tail, or once a wait has run out
        if len(received) == len(requests) and cycle >= sent[-1] + build.lookup_latency + TAIL_CYCLES:
            break
        if ready_cycle is None and cycle > first_ready_cycle + WAIT_MARGIN:
            errors.append(f"s_axis_req_tready still low in cycle {cycle}")
            break
        if sent and cycle > sent[-1] + build.lookup_latency + WAIT_MARGIN:
            errors.append(f"{len(received)} of {len(requests)} results by cycle {cycle}")
            break

    # Report
    elapsed = time.monotonic() - started
    dut._log.info(f"stopped after cycle {cycle} in {elapsed:.0f} s, {len(received)} results")
    if unknown:
        errors.append(
            "control outputs unknown (first cycle after reset at which each was seen, -1 for the "
            "last reset cycle): " + ", ".join(f"{name} {seen}" for name, seen in sorted(unknown.items()))
        )
    if errors:
        raise AssertionError("; ".join(errors))
    dut._log.info(
        f"all {len(CONTROL_OUTPUTS)} control outputs known from the last reset cycle to cycle {cycle}, "
        f"request port ready in cycle {ready_cycle}, {len(received)} results as the model gives"
    )
