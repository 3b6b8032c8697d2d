"""Lookup request driver and result consumer"""

import logging
import random

import cocotb
from cocotbext.axi import AxiStreamBus, AxiStreamSink, AxiStreamSource
from pyuvm import ConfigDB, uvm_component, uvm_driver, uvm_sequence, uvm_sequence_item

import apl_model as model

REQUEST_BYTES = 48


def _run_length(rng, mean):
    """Geometric run length of at least one cycle with the given mean"""
    if mean <= 1:
        return 1
    length = 1
    while rng.random() > 1 / mean:
        length += 1
    return length


def busy_pattern(rng, fraction, mean_busy, drift=None):
    """Per-cycle pause values: busy runs alternate with idle runs so that busy cycles are fraction"""
    if fraction >= 1:
        while True:
            yield False
    if fraction <= 0:
        while True:
            yield True
    mean_idle = mean_busy * (1 - fraction) / fraction

    # Cut a run short where the busy count would leave the band from fraction to fraction plus
    # drift cycles of all cycles so far. A window of n cycles then holds at least fraction * n -
    # drift busy cycles, where free runs leave the share short by a few percent over thousands.
    lead = 0.0
    while True:
        for _ in range(_run_length(rng, mean_busy)):
            if drift is not None and lead + 1 - fraction > drift:
                break
            lead += 1 - fraction
            yield False
        for _ in range(_run_length(rng, mean_idle)):
            if drift is not None and lead - fraction < 0:
                break
            lead -= fraction
            yield True


class LookupItem(uvm_sequence_item):
    def __init__(self, name="lookup", request=None):
        super().__init__(name)
        self.request = request or model.Request()

    def __str__(self):
        return self.request.describe()


class RequestSequence(uvm_sequence):
    """Sends a list of requests, or count requests from a generator function"""

    def __init__(self, name="requests", requests=(), generator=None, count=0):
        super().__init__(name)
        self.requests = list(requests)
        self.generator = generator
        self.count = count
        self.stopped = False

    def stop(self):
        """End the sequence after the request being sent"""
        self.stopped = True

    async def body(self):
        for request in self.requests:
            if self.stopped:
                return
            await self._send(request)
        for _ in range(self.count):
            if self.stopped:
                return
            await self._send(self.generator())

    async def _send(self, request):
        item = LookupItem(request=request)
        await self.start_item(item)
        await self.finish_item(item)


class RequestDriver(uvm_driver):
    """AXI4-Stream source on s_axis_req; gaps come from a pause pattern"""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.rng = random.Random(ConfigDB().get(self, "", "seed") * 7 + 1)
        bus = AxiStreamBus.from_prefix(self.dut, "s_axis_req")
        self.source = AxiStreamSource(bus, self.dut.clk, self.dut.rst_n, reset_active_level=False)
        self.source.log.setLevel(logging.WARNING)
        self.source.queue_occupancy_limit_frames = 2
        self.next_tag = 0
        self.sent = 0

    def set_load(self, fraction, mean_burst=8):
        """Offer requests on at least fraction of the cycles of any long window, in bursts of mean_burst"""
        self.source.set_pause_generator(busy_pattern(self.rng, fraction, mean_burst, drift=mean_burst))

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            item.request.tag = self.next_tag
            self.next_tag = (self.next_tag + 1) & 0xFFFF
            await self.source.send(item.request.pack().to_bytes(REQUEST_BYTES, "little"))
            self.sent += 1
            self.seq_item_port.item_done()

    async def idle(self):
        """Wait until every queued request has been offered and taken"""
        await self.source.wait()


class ResultConsumer(uvm_component):
    """AXI4-Stream sink on m_axis_res with a random ready pattern"""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "dut")
        self.rng = random.Random(ConfigDB().get(self, "", "seed") * 7 + 2)
        bus = AxiStreamBus.from_prefix(self.dut, "m_axis_res")
        self.sink = AxiStreamSink(bus, self.dut.clk, self.dut.rst_n, reset_active_level=False)
        self.sink.log.setLevel(logging.WARNING)
        self.received = 0

    def set_ready(self, fraction, mean_run=6):
        """Hold tready high on about fraction of the cycles; 1 holds it high"""
        self.sink.set_pause_generator(busy_pattern(self.rng, fraction, mean_run))

    def take_ready(self):
        """Stop the sink, so that the test drives m_axis_res_tready itself"""
        # The sink's loop writes tready in every cycle it runs, and cocotbext-axi has no call that
        # stops it short of a reset, so its coroutine is ended here and started again in give_ready
        if self.sink._run_cr is not None:
            self.sink._run_cr.kill()
            self.sink._run_cr = None

    def give_ready(self, fraction=1):
        """Hand m_axis_res_tready back to the sink with a ready pattern"""
        self.set_ready(fraction)
        if self.sink._run_cr is None:
            self.sink._run_cr = cocotb.start_soon(self.sink._run())

    async def run_phase(self):
        while True:
            await self.sink.recv()
            self.received += 1
