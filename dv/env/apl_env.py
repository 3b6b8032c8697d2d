"""Top-level environment and base test"""

import os
import warnings

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from pyuvm import ConfigDB, uvm_component, uvm_env, uvm_sequencer, uvm_test

import apl_model as model
from apl_axi import CommandAgent, RegisterAgent
from apl_monitor import PortMonitor
from apl_scoreboard import OutcomeCoverage, Scoreboard
from apl_stream import RequestDriver, RequestSequence, ResultConsumer

CLOCK_PS = 2778
PROGRESS_CYCLES = 20000

# Hide the deprecation warnings that cocotbext-axi 0.1.28 raises under cocotb 2.1 at every start
warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")


class Watchdog(uvm_component):
    """Fails the test past a cycle limit and reports progress on the way"""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.limit = ConfigDB().get(self, "", "watchdog_cycles")
        self.scoreboard = None

    async def run_phase(self):
        edge = RisingEdge(self.dut.clk)
        for cycle in range(1, self.limit + 1):
            await edge
            if cycle % PROGRESS_CYCLES == 0 and self.scoreboard is not None:
                figures = self.scoreboard.figures
                self.logger.info(
                    f"cycle {cycle}: {figures.lookups} lookups, {figures.results} results, "
                    f"{figures.mismatches} mismatches"
                )
        raise AssertionError(f"watchdog: test still running after {self.limit} cycles")


class AplEnv(uvm_env):
    def build_phase(self):
        self.monitor = PortMonitor("monitor", self)
        self.scoreboard = Scoreboard("scoreboard", self)
        self.coverage = OutcomeCoverage("coverage", self)
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = RequestDriver("driver", self)
        self.consumer = ResultConsumer("consumer", self)
        self.registers = RegisterAgent("registers", self)
        self.commands = CommandAgent("commands", self)
        self.watchdog = Watchdog("watchdog", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
        self.monitor.cycle_port.connect(self.scoreboard.cycle_export)
        self.monitor.request_port.connect(self.coverage.request_export)
        self.monitor.result_port.connect(self.coverage.result_export)
        self.watchdog.scoreboard = self.scoreboard


class AplTest(uvm_test):
    """Clock, reset, init and traffic helpers shared by the top-level tests"""

    watchdog_cycles = 200000
    checks_reset_rules = False

    def build_phase(self):
        self.dut = cocotb.top
        self.build = model.BUILDS[os.environ.get("APL_BUILD", "small")]
        self.seed = cocotb.RANDOM_SEED & 0xFFFFFFFF
        self.model = model.Model(self.build)
        self.dut.rst_n.value = 0
        config = ConfigDB()
        config.set(None, "*", "dut", self.dut)
        config.set(None, "*", "model", self.model)
        config.set(None, "*", "seed", self.seed)
        config.set(None, "*", "clock_ps", CLOCK_PS)
        config.set(None, "*", "watchdog_cycles", self.watchdog_cycles)
        self.env = AplEnv("env", self)

    def end_of_elaboration_phase(self):
        self.scoreboard = self.env.scoreboard
        self.driver = self.env.driver
        self.consumer = self.env.consumer
        self.monitor = self.env.monitor

    async def run_phase(self):
        self.raise_objection()
        self.logger.info(f"{type(self).__name__} on the {self.build.name} build, seed {self.seed}")
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
        self.consumer.set_ready(1)
        await self.reset(8)
        await self.wait_init()
        await self.body()
        await self.drain()
        self.drop_objection()

    async def body(self):
        raise NotImplementedError

    def final_phase(self):
        scoreboard = self.env.scoreboard
        if scoreboard.reset_errors:
            text = f"{len(scoreboard.reset_errors)} reset and init errors, first: {scoreboard.reset_errors[0]}"
            if self.checks_reset_rules:
                raise AssertionError(text)
            self.logger.warning(f"{text} (checked by the reset test)")
        if scoreboard.error_count or scoreboard.figures.mismatches:
            raise AssertionError(
                f"{scoreboard.error_count} port errors and {scoreboard.figures.mismatches} "
                f"mismatched results"
            )

    # Clock and reset
    @property
    def cycle(self):
        return self.monitor.cycle

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def reset(self, cycles):
        """Hold rst_n low for a number of cycles, changing it away from the rising edge"""
        seen = self.scoreboard.reset_count
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

        # Return once the scoreboard has seen the reset
        while self.scoreboard.reset_count == seen:
            await RisingEdge(self.dut.clk)

    async def wait_init(self):
        """Wait for the first cycle after the init sweep"""
        while self.scoreboard.since_reset <= self.build.init_depth:
            await RisingEdge(self.dut.clk)
        self.logger.info(f"init sweep over, request port first ready in cycle {self.scoreboard.first_ready}")

    # Traffic
    async def send(self, requests=(), generator=None, count=0):
        """Run a request sequence to its end; results may still be in flight"""
        sequence = RequestSequence("requests", requests, generator, count)
        await sequence.start(self.env.sequencer)
        await self.driver.idle()

    def start_traffic(self, generator):
        """Start an endless request sequence in the background"""
        sequence = RequestSequence("traffic", generator=generator, count=1 << 40)
        task = cocotb.start_soon(sequence.start(self.env.sequencer))
        return sequence, task

    async def stop_traffic(self, traffic):
        sequence, task = traffic
        sequence.stop()
        await task
        await self.driver.idle()

    async def drain(self, limit=4000):
        """Wait until every accepted lookup has left"""
        await self.driver.idle()
        for _ in range(limit):
            if self.scoreboard.in_flight == 0 and self.dut.s_axis_req_tvalid.value == 0:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"{self.scoreboard.in_flight} lookups still in flight after {limit} cycles")

    # Versions
    async def change(self, tables, write=None):
        """Apply a backdoor change with no lookup in flight and make it the next version"""
        await self.drain()
        if write is not None:
            write()
        self.scoreboard.publish(tables, self.cycle)
