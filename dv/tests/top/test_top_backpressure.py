"""Top-level request tready under output pulses"""

import os
import random
import sys
from collections import Counter, deque
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
sys.path[:0] = [str(HERE), str(DV), str(DV / "model"), str(DV / "env")]

import pyuvm  # noqa: E402
import pytest  # noqa: E402
from cocotb.triggers import RisingEdge  # noqa: E402
from pyuvm import uvm_subscriber  # noqa: E402

import apl_sim  # noqa: E402
import lookup_stimulus as stimulus  # noqa: E402
from apl_model import IPV4, IPV6  # noqa: E402
from test_top_lookup import LookupTest  # noqa: E402

SEED = 6203
FILL_LIMIT = 2000
HOLD_CYCLES = 60
ONE_CYCLE_PULSES = 200
TWO_CYCLE_PULSES = 200
RANDOM_CYCLES = 2000
LONGEST_GAP = 6
LATENCY_LOOKUPS = 32


class PulseWatch(uvm_subscriber):
    """Per-phase counts of the output ready cycles and what the request port did in them"""

    def build_phase(self):
        self.phase = None
        self.counts = {}
        self.accepted = deque()
        self.first_valid = None
        self.latencies = []
        self.stopped = None

    def start(self, phase):
        self.phase = phase
        self.counts[phase] = Counter()

    def write(self, sample):
        if sample.in_reset:
            return

        # Time each result from its request's handshake to its first valid cycle
        if sample.request_taken:
            self.accepted.append(sample.cycle)
        if sample.result_valid and self.first_valid is None:
            self.first_valid = sample.cycle
        if sample.result_taken:
            latency = self.first_valid - self.accepted.popleft()
            self.first_valid = None
            if self.phase == "latency":
                self.latencies.append(latency)

        # Count the request port in every cycle of the phase
        if self.phase is None:
            return
        counts = self.counts[self.phase]
        counts["cycles"] += 1
        counts["no request offered"] += not sample.request_valid
        if sample.result_ready:
            counts["output ready"] += 1
            counts["result taken"] += bool(sample.result_taken)
            counts["request taken"] += bool(sample.request_taken)
            counts["tready low"] += not sample.request_ready
        else:
            counts["taken with the output low"] += bool(sample.request_taken)
        if self.stopped is None and sample.request_valid and not sample.request_ready:
            self.stopped = sample.cycle


@pyuvm.test()
class OutputPulseTest(LookupTest):
    """Output pulses of one and two cycles and random gaps after intake stopped on its credits"""

    def build_phase(self):
        super().build_phase()
        self.watch = PulseWatch("watch", self)

    def connect_phase(self):
        super().connect_phase()
        self.env.monitor.cycle_port.connect(self.watch.analysis_export)

    async def body(self):
        rng = random.Random(self.seed)
        routes = stimulus.build_route_set(self.build, rng)
        await self.load(routes)
        mix = stimulus.TrafficMix(self.build, routes, self.seed + 1)
        figures = self.scoreboard.figures
        depth = self.build.output_fifo_depth

        # Hold the output low and offer a request in every cycle until intake stops
        self.consumer.take_ready()
        self.dut.m_axis_res_tready.value = 0
        self.driver.set_load(1.0)
        traffic = self.start_traffic(mix)
        self.watch.start("fill")
        await self.fill(depth)
        await self.cycles(HOLD_CYCLES)
        self.logger.info(
            f"fill: intake stopped in cycle {self.watch.stopped} with A(t) - L(t) = {self.scoreboard.in_flight}, "
            f"output held low for {HOLD_CYCLES} more cycles"
        )

        # Give single pulses, double pulses and random gaps
        single = []
        for _ in range(ONE_CYCLE_PULSES):
            single += [1] + [0] * rng.randint(1, LONGEST_GAP)
        double = []
        for _ in range(TWO_CYCLE_PULSES):
            double += [1, 1] + [0] * rng.randint(1, LONGEST_GAP)
        scattered = [int(rng.random() < 0.5) for _ in range(RANDOM_CYCLES)] + [0]
        phases = [
            ("one-cycle pulses", single, ONE_CYCLE_PULSES),
            ("two-cycle pulses", double, TWO_CYCLE_PULSES),
            ("random gaps", scattered, None),
        ]
        missed = []
        for name, pattern, pulses in phases:
            await self.drive(name, pattern)
            missed += self.report(name, pattern, pulses)
        if missed:
            raise AssertionError("; ".join(missed))

        # Let the output run again and drain
        self.consumer.give_ready(1)
        await self.stop_traffic(traffic)
        await self.drain()
        self.watch.phase = None

        # Time lookups one at a time with the output idle and held ready
        requests = [mix() for _ in range(LATENCY_LOOKUPS)]
        families = {request.family for request in requests}
        if families != {IPV4, IPV6}:
            raise AssertionError(f"stimulus: latency lookups cover families {sorted(families)} only")
        self.watch.start("latency")
        for request in requests:
            await self.run_requests([request], load=1.0)
        latencies = Counter(self.watch.latencies)
        self.logger.info(
            f"latency: {len(self.watch.latencies)} lookups one at a time after the pulses, "
            f"cycles to first valid {dict(sorted(latencies.items()))}"
        )

        # Check every figure of the test
        self.logger.info(
            f"figures: {figures.lookups} lookups, {figures.results} results, lost {figures.lost}, "
            f"unexpected {figures.unexpected}, mismatches {figures.mismatches}, "
            f"most A(t) - L(t) {figures.max_credits_out}"
        )
        if figures.max_credits_out != depth:
            raise AssertionError(f"A(t) - L(t) reached {figures.max_credits_out}, not {depth}")
        if len(self.watch.latencies) != LATENCY_LOOKUPS or set(latencies) != {self.build.lookup_latency}:
            raise AssertionError(f"latency with the output idle after the pulses: {dict(latencies)}")

    async def fill(self, depth):
        for _ in range(FILL_LIMIT):
            await RisingEdge(self.dut.clk)
            if self.watch.stopped is not None and self.scoreboard.in_flight == depth:
                return
        raise AssertionError(
            f"intake did not stop within {FILL_LIMIT} cycles with the output low "
            f"(A(t) - L(t) = {self.scoreboard.in_flight})"
        )

    async def drive(self, name, pattern):
        """Drive m_axis_res_tready from a list of cycle values, whatever the request port does"""
        self.watch.start(name)
        for value in pattern:
            self.dut.m_axis_res_tready.value = value
            await RisingEdge(self.dut.clk)
        self.dut.m_axis_res_tready.value = 0
        await RisingEdge(self.dut.clk)

    def report(self, name, pattern, pulses):
        counts = self.watch.counts[name]
        ready = counts["output ready"]
        given = f"{pulses} pulses, " if pulses is not None else ""
        self.logger.info(
            f"{name}: {given}{ready} output ready cycles in {counts['cycles']}, "
            f"request taken in {counts['request taken']}, result taken in {counts['result taken']}, "
            f"tready low in {counts['tready low']}, requests taken with the output low "
            f"{counts['taken with the output low']}, A(t) - L(t) = {self.scoreboard.in_flight}"
        )
        if counts["no request offered"]:
            raise AssertionError(f"stimulus: {name}: no request offered in {counts['no request offered']} cycles")
        if ready != sum(pattern):
            raise AssertionError(f"stimulus: {name}: {ready} output ready cycles seen, {sum(pattern)} driven")
        if counts["request taken"] != ready:
            return [f"{name}: a request taken in {counts['request taken']} of {ready} cycles with the output ready"]
        return []


def run(build):
    os.environ["APL_BUILD"] = build
    apl_sim.run(
        "apl_top",
        "test_top_backpressure",
        build=build,
        seed=SEED,
        name=f"top_backpressure/top_backpressure_{build}",
        testcase=["OutputPulseTest"],
    )


def test_top_backpressure_small():
    run("small")


@pytest.mark.scale16
def test_top_backpressure_scale16():
    run("scale16")
