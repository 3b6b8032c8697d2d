"""Lookup scoreboard"""

from bisect import bisect_right
from collections import deque
from dataclasses import dataclass, field

from pyuvm import ConfigDB, uvm_component, uvm_scoreboard, uvm_subscriber

import apl_model as model

REPORTED_CASES = 12
REPORTED_ERRORS = 40

# Worst-case lookup rate of 64-byte frames on both ports against the 360 MHz clock
LINE_RATE_SHARE = 297.6 / 360


class Timeline:
    """Numbered changes, each visible between an earliest and a latest cycle"""

    # The queries are asked every cycle over every change since reset, so each one keeps what it
    # learned: the settled prefix that lower() counted, whether the earliest cycles are in order
    # for a binary search in upper(), and the changes still unsettled for known().

    def __init__(self, strict):
        self.strict = strict
        self.earliest = []
        self.latest = []
        self.ordered = True
        self.unsettled = set()
        self.prefix = None

    def add(self, earliest, latest=None):
        if self.earliest and earliest < self.earliest[-1]:
            self.ordered = False
        self.earliest.append(earliest)
        self.latest.append(latest)
        if latest is None:
            self.unsettled.add(len(self.latest) - 1)
        return len(self.earliest)

    def settle(self, number, latest):
        self.latest[number - 1] = latest
        if latest is None:
            self.unsettled.add(number - 1)
        else:
            self.unsettled.discard(number - 1)
        if self.prefix is not None and number <= self.prefix[1]:
            self.prefix = None

    def later(self, numbers, cycle):
        """Raise the earliest cycle of each numbered change to at least cycle"""
        for number in numbers:
            self.earliest[number - 1] = max(self.earliest[number - 1], cycle)
            following = self.earliest[number : number + 1]
            if following and following[0] < cycle and number + 1 not in numbers:
                self.ordered = False

    def lower(self, cycle):
        """Changes every lookup accepted in this cycle must see"""
        count = 0
        if self.prefix is not None and cycle >= self.prefix[0]:
            count = self.prefix[1]
        while count < len(self.latest):
            latest = self.latest[count]
            if latest is None or (latest >= cycle if self.strict else latest > cycle):
                break
            count += 1
        self.prefix = (cycle, count)
        return count

    def upper(self, cycle):
        """Changes a result leaving in this cycle may have seen"""
        if self.ordered:
            return bisect_right(self.earliest, cycle)
        return sum(1 for earliest in self.earliest if earliest <= cycle)

    def known(self, cycle):
        return all(self.earliest[index] > cycle for index in self.unsettled)

    def clear(self):
        self.earliest.clear()
        self.latest.clear()
        self.ordered = True
        self.unsettled.clear()
        self.prefix = None


@dataclass
class Pending:
    request: model.Request
    accepted: int
    register_low: int


@dataclass
class Left:
    pending: Pending
    cycle: int
    data: int


@dataclass
class Figures:
    lookups: int = 0
    results: int = 0
    checked: int = 0
    discarded_by_reset: int = 0
    lost: int = 0
    unexpected: int = 0
    mismatches: int = 0
    version_steps: int = 0
    latency_min: int = None
    latency_max: int = None
    idle_latency: dict = field(default_factory=dict)
    idle_results: int = 0
    tready_low_while_ready: int = 0
    ready_rule_violations: int = 0
    ready_rule_cases: dict = field(default_factory=dict)
    ready_low_before_reset: int = 0
    mismatch_fields: dict = field(default_factory=dict)
    max_in_flight: int = 0
    max_credits_out: int = 0
    init_cycles: list = field(default_factory=list)
    accepted_cycles: int = 0
    offered_cycles: int = 0
    active_cycles: int = 0
    resets: int = 0
    version_regressions: int = 0


class ResultPairs(uvm_component):
    """Requests paired with their results by tag, for counts over their version windows"""

    def build_phase(self):
        self.request_export = uvm_subscriber.uvm_AnalysisImp("request_export", self, self.on_request)
        self.result_export = uvm_subscriber.uvm_AnalysisImp("result_export", self, self.on_result)
        self.recording = True
        self.accepted = {}
        self.waiting = []
        self.single = 0
        self.spanning = 0
        self.deciding = 0

    def attach(self, monitor):
        monitor.request_port.connect(self.request_export)
        monitor.result_port.connect(self.result_export)

    def on_request(self, seen):
        if self.recording:
            self.accepted[seen.request.tag] = seen

    def on_result(self, seen):
        request = self.accepted.pop(seen.result.tag, None)
        if request is not None:
            self.waiting.append((request, seen))


class Scoreboard(uvm_scoreboard):
    """Checks every result against the model and the port rules of the specification"""

    def build_phase(self):
        self.model = ConfigDB().get(self, "", "model")
        self.build = self.model.build
        self.cycle_export = uvm_subscriber.uvm_AnalysisImp("cycle_export", self, self.on_cycle)
        self.versions = Timeline(strict=False)
        self.register_sets = [model.Registers()]
        self.register_changes = Timeline(strict=True)
        self.figures = Figures()
        self.error_count = 0
        self.reset_errors = []
        self.reset_count = 0
        self._restart()

    def _restart(self):
        self.pending = deque()
        self.left = deque()
        self.accepted = 0
        self.departed = 0
        self.since_reset = -1
        self.last_version = 0
        self.last_leave = None
        self.first_valid = None
        self.stalled = None
        self.ready_since_init = True
        self.first_offer = None
        self.first_accept = None
        self.first_ready = None

    # Errors
    def error(self, text):
        self.error_count += 1
        if self.error_count <= REPORTED_ERRORS:
            self.logger.error(text)

    def case(self, stimulus, expected, seen, fields):
        """One failing lookup, as stimulus, expected and seen"""
        self.figures.mismatches += 1
        kinds = self.figures.mismatch_fields
        kinds[fields] = kinds.get(fields, 0) + 1
        if self.figures.mismatches <= REPORTED_CASES:
            self.logger.error(f"mismatch: {stimulus}\n    expected {expected}\n    seen     {seen}")

    # Versions and registers, fed by the test
    def publish(self, tables, cycle):
        """A backdoor change at a quiet moment: visible to lookups accepted from cycle on"""
        self.model.publish(tables)
        self.versions.add(cycle, cycle)

    def command_pushed(self, cycle):
        """A command whose descriptor push started in this cycle; returns its number"""
        return self.versions.add(cycle)

    def commands_unseen(self, numbers, cycle):
        """Commands that no result leaving before cycle can show, because an earlier one was not yet counted"""
        if numbers:
            self.versions.later(numbers, cycle)

    def command_completed(self, number, cycle):
        """The completion was counted by this cycle, and the model holds its version"""
        self.versions.settle(number, cycle)
        self._check_left()

    def register_written(self, registers, issued, responded):
        self.register_sets.append(registers)
        self.register_changes.add(issued, responded)

    @property
    def registers(self):
        return self.register_sets[-1]

    @property
    def in_flight(self):
        return self.accepted - self.departed

    # Offered load over a window of cycles
    def load_mark(self):
        return self.figures.offered_cycles, self.figures.active_cycles

    def offered_since(self, mark):
        """Share of the cycles since mark with a request offered, and the cycle count"""
        offered, active = mark
        cycles = self.figures.active_cycles - active
        return ((self.figures.offered_cycles - offered) / cycles if cycles else 0.0), cycles

    # Cycle checks
    def on_cycle(self, sample):
        figures = self.figures
        if sample.in_reset:
            self._reset_cycle(sample)
            return
        self.since_reset += 1
        init_depth = self.build.init_depth

        # Check tready against init, A(t) - L(t) and a result leaving in this cycle
        if self.since_reset <= init_depth:
            if sample.request_ready:
                self.reset_errors.append(
                    f"s_axis_req_tready high in cycle {self.since_reset} after reset, "
                    f"before cycle D + 1 = {init_depth + 1}"
                )
                self.logger.warning(self.reset_errors[-1])
        else:
            credits_out = self.in_flight
            leaving = bool(sample.result_taken)
            expected = credits_out < self.build.output_fifo_depth or leaving
            if bool(sample.request_ready) != expected and sample.reset_follows:
                figures.ready_low_before_reset += 1
                self.logger.warning(
                    f"cycle {sample.cycle}: s_axis_req_tready {sample.request_ready} with "
                    f"A(t) - L(t) = {credits_out} in the last cycle before reset"
                )
            elif bool(sample.request_ready) != expected:
                figures.ready_rule_violations += 1
                key = (credits_out, leaving)
                figures.ready_rule_cases[key] = figures.ready_rule_cases.get(key, 0) + 1
                self.error(
                    f"cycle {sample.cycle}: s_axis_req_tready {sample.request_ready} with "
                    f"A(t) - L(t) = {credits_out}, a result leaving: {leaving}"
                )

            # Count request tready low with the output ready, outside the cycle that reset follows
            if sample.result_ready and not sample.request_ready and not sample.reset_follows:
                figures.tready_low_while_ready += 1
                self.error(f"cycle {sample.cycle}: s_axis_req_tready low while m_axis_res_tready is high")
            if not sample.result_ready:
                self.ready_since_init = False
            if self.ready_since_init and credits_out > self.build.lookup_latency:
                self.error(
                    f"cycle {sample.cycle}: A(t) - L(t) = {credits_out} with m_axis_res_tready "
                    f"held high"
                )
            figures.max_credits_out = max(figures.max_credits_out, credits_out)
            figures.active_cycles += 1
            figures.accepted_cycles += bool(sample.request_taken)
            figures.offered_cycles += bool(sample.request_valid)

        # Check that a stalled result holds, unless reset closes the output in this cycle
        if self.stalled is not None and not sample.reset_follows:
            if not sample.result_valid or sample.result_data != self.stalled:
                self.error(f"cycle {sample.cycle}: m_axis_res changed while stalled")
        self.stalled = (
            sample.result_data if sample.result_valid and not sample.result_ready else None
        )

        # Track handshakes
        if sample.request_ready and self.first_ready is None:
            self.first_ready = self.since_reset
            figures.init_cycles.append(self.since_reset)
        if sample.request_valid and self.first_offer is None:
            self.first_offer = self.since_reset
        if sample.request_taken and self.first_accept is None:
            self.first_accept = self.since_reset
        if sample.result_valid and self.first_valid is None:
            self.first_valid = sample.cycle
        if sample.request_taken:
            self._accept(sample)
        if sample.result_taken:
            self._leave(sample)
            self.first_valid = None
        figures.max_in_flight = max(figures.max_in_flight, self.in_flight)

    def _reset_cycle(self, sample):
        if self.since_reset >= 0 or not self.reset_count:
            self.reset_count += 1
        if sample.high_in_reset:
            self.reset_errors.append(f"cycle {sample.cycle}: {', '.join(sample.high_in_reset)} high in reset")
            self.logger.warning(self.reset_errors[-1])
        if self.since_reset < 0:
            return

        # Check what already left, then forget the rest, as the block does
        self._check_left(force=True)
        self.figures.discarded_by_reset += len(self.pending)
        self.figures.resets += 1
        self.logger.info(
            f"reset in cycle {sample.cycle}: {len(self.pending)} lookups in flight discarded"
        )
        self.model.reset()
        self.versions.clear()
        self.register_sets = [model.Registers()]
        self.register_changes.clear()
        self._restart()

    def _accept(self, sample):
        request = model.Request.unpack(sample.request_data)
        self.pending.append(
            Pending(
                request=request,
                accepted=sample.cycle,
                register_low=self.register_changes.lower(sample.cycle),
            )
        )
        self.accepted += 1
        self.figures.lookups += 1

    def _leave(self, sample):
        figures = self.figures
        self.departed += 1
        figures.results += 1
        data = sample.result_data
        tag = data & 0xFFFF

        # Check order, loss and duplication by tag
        if not self.pending:
            figures.unexpected += 1
            self.error(f"cycle {sample.cycle}: result tag {tag:#06x} with no lookup in flight")
            return
        position = next(
            (index for index, pending in enumerate(self.pending) if pending.request.tag == tag),
            None,
        )
        if position is None:
            figures.unexpected += 1
            self.error(f"cycle {sample.cycle}: result tag {tag:#06x} matches no lookup in flight")
            return
        if position:
            figures.lost += position
            self.error(f"cycle {sample.cycle}: {position} lookups skipped before tag {tag:#06x}")
            for _ in range(position):
                self.pending.popleft()
        pending = self.pending.popleft()

        # Check the latency, exactly when the output was idle
        latency = self.first_valid - pending.accepted
        figures.latency_min = latency if figures.latency_min is None else min(figures.latency_min, latency)
        figures.latency_max = latency if figures.latency_max is None else max(figures.latency_max, latency)
        nominal = self.build.lookup_latency
        idle = self.last_leave is None or self.last_leave < pending.accepted + nominal
        if idle:
            figures.idle_results += 1
            family = pending.request.family
            low, high = figures.idle_latency.get(family, (latency, latency))
            figures.idle_latency[family] = (min(low, latency), max(high, latency))
            if latency != nominal:
                self.error(
                    f"latency {latency} with the output idle, expected {nominal} "
                    f"({pending.request.describe()})"
                )
        elif latency < nominal:
            self.error(f"latency {latency} below {nominal} ({pending.request.describe()})")
        self.last_leave = sample.cycle

        if model.RESULT_RESERVED & data:
            self.error(f"cycle {sample.cycle}: reserved result bits set in {data:#034x}")
        self.left.append(Left(pending, sample.cycle, data))
        self._check_left()

    # Model comparison
    def _check_left(self, force=False):
        while self.left:
            left = self.left[0]
            if not force and not self.versions.known(left.cycle):
                return
            self.left.popleft()
            self._compare(left)

    def _compare(self, left):
        pending = left.pending
        request = pending.request

        # Take the lower bound only now, because a completion can be dated after the lookup that
        # must see it was accepted. Every change the bound counts is settled by this point.
        version_low = self.versions.lower(pending.accepted)
        low = max(version_low, self.last_version)
        high = max(low, min(self.versions.upper(left.cycle), self.model.version))
        register_high = min(self.register_changes.upper(left.cycle), len(self.register_sets) - 1)
        register_range = range(pending.register_low, max(pending.register_low, register_high) + 1)
        match = self._match(request, left.data, range(low, high + 1), register_range)
        if match is not None:
            if match != self.last_version:
                self.figures.version_steps += 1
            self.last_version = match
            self.figures.checked += 1
            return

        # Tell a result that went back in version from a wrong one
        older = range(version_low, low)
        if self._match(request, left.data, older, register_range) is not None:
            self.figures.version_regressions += 1
            self.error(
                f"cycle {left.cycle}: result of {request.describe()} matches only versions before "
                f"{self.last_version}, which an earlier result already showed"
            )
            return
        expected = self.model.lookup(request, high, self.register_sets[register_range[-1]])
        seen = model.Result.unpack(left.data)
        window = f"version {low}" if low == high else f"versions {low} to {high}"
        fields = tuple(
            name for name, _, _ in model.RESULT_LAYOUT if getattr(expected, name) != getattr(seen, name)
        )
        self.case(
            f"{request.describe()} accepted in cycle {pending.accepted}",
            f"{expected.describe()} ({window})",
            f"{seen.describe()} in cycle {left.cycle}",
            fields,
        )

    def _match(self, request, data, versions, register_range):
        """First version whose model result equals the data, with any register set in range"""
        for version in versions:
            for register_index in register_range:
                if self.model.lookup(request, version, self.register_sets[register_index]).pack() == data:
                    return version
        return None

    # Phases
    def check_phase(self):
        self._check_left(force=True)
        if self.pending:
            self.figures.lost += len(self.pending)
            self.error(f"{len(self.pending)} lookups never answered")
            self.pending.clear()

    def report_phase(self):
        figures = self.figures
        load = figures.accepted_cycles / figures.active_cycles if figures.active_cycles else 0
        idle = ", ".join(
            f"{'IPv6' if family else 'IPv4'} {low}..{high}"
            for family, (low, high) in sorted(figures.idle_latency.items())
        )
        self.logger.info(
            "figures: "
            f"lookups {figures.lookups}, results {figures.results}, checked {figures.checked}, "
            f"lost {figures.lost}, unexpected {figures.unexpected}, "
            f"mismatches {figures.mismatches}, results back in version {figures.version_regressions}, "
            f"discarded by reset {figures.discarded_by_reset} over {figures.resets} resets"
        )
        for fields, count in sorted(figures.mismatch_fields.items()):
            self.logger.info(f"figures: {count} mismatches differ in {', '.join(fields)}")
        self.logger.info(
            "figures: "
            f"latency {figures.latency_min}..{figures.latency_max} cycles, "
            f"with the output idle {idle or 'none'} over {figures.idle_results} results, "
            f"tready low while ready {figures.tready_low_while_ready} cycles, "
            f"ready rule violations {figures.ready_rule_violations}{self._ready_cases()}, "
            f"ready low in the cycle before reset {figures.ready_low_before_reset}, "
            f"most in flight {figures.max_in_flight}, most A(t) - L(t) {figures.max_credits_out}, "
            f"requests accepted in {100 * load:.1f}% of cycles, "
            f"first ready in cycle {figures.init_cycles}, version steps {figures.version_steps}"
        )

    def _ready_cases(self):
        cases = self.figures.ready_rule_cases
        if not cases:
            return ""
        text = ", ".join(
            f"{count} with A(t) - L(t) = {credits_out}{' and a result leaving' if left else ''}"
            for (credits_out, left), count in sorted(cases.items())
        )
        return f" ({text})"


class OutcomeCoverage(uvm_component):
    """Counts results by family and reason"""

    def build_phase(self):
        self.request_export = uvm_subscriber.uvm_AnalysisImp("request_export", self, self.on_request)
        self.result_export = uvm_subscriber.uvm_AnalysisImp("result_export", self, self.on_result)
        self.families = {}
        self.counts = {}

    def on_request(self, seen):
        self.families[seen.request.tag] = seen.request.family

    def on_result(self, seen):
        family = "IPv6" if self.families.pop(seen.result.tag, 0) else "IPv4"
        reason = model.REASON_NAMES[seen.result.reason % len(model.REASON_NAMES)]
        self.counts[(family, reason)] = self.counts.get((family, reason), 0) + 1

    def report_phase(self):
        text = ", ".join(
            f"{family} {reason} {count}" for (family, reason), count in sorted(self.counts.items())
        )
        self.logger.info(f"outcomes: {text or 'none'}")
