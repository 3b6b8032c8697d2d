"""Commit sequencer, fence and hold tests"""

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

import apl_sim
from ctrl_bench import (
    COMMAND_QUEUE_DEPTH,
    COMPLETION_QUEUE_DEPTH,
    ENGINE_ACL,
    ENGINE_ECMP,
    ENGINE_ROUTE,
    HEADER,
    OPCODES,
    STATUS_OK,
    TABLE_NONE,
    CtrlBench,
    descriptor,
)
from ctrl_sources import SOURCES

ROUTE_DELETE = descriptor(OPCODES["ROUTE_DELETE"])
RULE_DELETE = descriptor(OPCODES["RULE_DELETE"])
NEXT_HOP_WRITE = descriptor(OPCODES["NEXT_HOP_WRITE"])
NOP = descriptor(OPCODES["NOP"])
FENCE = descriptor(OPCODES["FENCE"])
EPOCH_HOLD = 1 << 24
ORDER_DEPTH = 16
OWN_DEPTH = 4
HELD = 1 << 30
TABLE_ROOT = 0
TABLE_RULE_SLOT = 24
TABLE_NEXT_HOP = 22
STAGE_DEPTH = 2

# Cycles from a commit request to its grant, and from the token to the post
GRANT_DELAY = 1
GRANT_DELAY_AFTER_FREE = 2
POST_DELAY = 1


def free_entry(allocator, addr, size_class):
    """apl_free_t as {allocator, addr, size_class}"""
    return (allocator << 23) | (addr << 3) | size_class


async def started(dut, seed):
    bench = CtrlBench(dut, seed)
    await bench.start()
    await bench.reset()
    await bench.init(10)
    return bench


async def drain(bench, count):
    """Read count completions as they arrive"""
    records = []
    while len(records) < count:
        ready = await bench.until(bench.completion_count, what="completion")
        records += await bench.read_completions(min(ready, count - len(records)))
    return records


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_later_engine_waits(dut):
    """A later command that is ready first commits only after the earlier one"""
    bench = await started(dut, 31)
    route, _, acl = bench.engines
    route.delay = lambda seq: 80
    route.commits = lambda seq, data: [(TABLE_ROOT, 1, 1, [], STATUS_OK)]
    acl.commits = lambda seq, data: [(TABLE_RULE_SLOT, 0, 1, [], STATUS_OK)]

    await bench.push(ROUTE_DELETE)
    await bench.push(RULE_DELETE)
    await bench.until(lambda: int(dut.req_valid.value) & 0b100, what="ACL request")
    bench.log.info(f"cycle {bench.cycle}: the ACL commit is requested while the route command prepares")
    await bench.run(20)
    assert not acl.granted, "the later ACL commit was granted first"

    records = await drain(bench, 2)
    assert [r["seq"] for r in records] == [0, 1]
    assert route.granted[0][0] < acl.granted[0][0]
    assert [table for _, table, _ in bench.tokens] == [TABLE_ROOT, TABLE_RULE_SLOT]
    assert [advance for _, _, advance in bench.tokens] == [1, 0]
    for (token_cycle, _, _), (post_cycle, seq) in zip(bench.tokens, bench.posts):
        assert post_cycle == token_cycle + POST_DELAY, f"completion {seq} posted in cycle {post_cycle}, token {token_cycle}"
    bench.log.info(
        f"ACL waited {acl.granted[0][0] - route.granted[0][0]} cycles behind the route commit, "
        "each completion posted in the cycle after its token"
    )


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_random_order(dut):
    """Mixed engines, delays and token stalls keep commits and completions in queue order"""
    bench = await started(dut, 32)
    rng = bench.rng
    bench.token_rate = 0.3
    tables = {ENGINE_ROUTE: (0, 3, 17, 43), ENGINE_ECMP: (20, 21, 22), ENGINE_ACL: (23, 24, 40)}
    plans = {}

    def make_plan(engine):
        def plan(seq, data):
            choice = rng.random()
            if choice < 0.2:
                commits = [(TABLE_NONE, 0, 1, [], 4)]
            elif choice < 0.3 and engine == ENGINE_ROUTE:
                commits = [(0, 1, 0, [], STATUS_OK), (0, 0, 1, [free_entry(2, seq, 1)], STATUS_OK)]
            elif choice < 0.4:
                commits = [(TABLE_NONE, 1, 1, [free_entry(16, seq & 63, 0)], STATUS_OK)]
            else:
                frees = [free_entry(rng.randrange(16), rng.randrange(1 << 20), 2) for _ in range(rng.randrange(3))]
                commits = [(rng.choice(tables[engine]), int(bool(frees)), 1, frees, STATUS_OK)]
            plans[seq] = commits
            return commits

        return plan

    for engine in bench.engines:
        engine.ready_rate = 0.7
        engine.delay = lambda seq: rng.choice((0, 0, 1, 5, 30, 90))
        engine.commits = make_plan(engine.index + 1)

    choices = [ROUTE_DELETE, NEXT_HOP_WRITE, RULE_DELETE, NOP]
    total = 400
    sent = [rng.choice(choices) for _ in range(total)]
    reading = cocotb.start_soon(drain(bench, total))
    for index, data in enumerate(sent):
        await bench.push(data)
        if index % 100 == 99:
            bench.log.info(f"pushed {index + 1} commands, {len(bench.posts)} completed, {len(bench.tokens)} tokens")
    records = await reading

    assert [r["seq"] for r in records] == list(range(total)), "completions out of queue order"
    grants = sorted((cycle, seq) for engine in bench.engines for cycle, seq, _ in engine.granted)
    assert [seq for _, seq in grants] == sorted(seq for _, seq in grants), "commits granted out of order"
    token_commits = [
        (seq, table)
        for seq in range(total)
        for table, unlinks, _, _, _ in plans.get(seq, [])
        if table != TABLE_NONE or unlinks
    ]
    assert [table for _, table, _ in bench.tokens] == [table for _, table in token_commits]
    post_cycles = dict((seq, cycle) for cycle, seq in bench.posts)
    token_cycles = {cycle + POST_DELAY for cycle, _, _ in bench.tokens}
    for seq, commits in plans.items():
        last = commits[-1]
        if last[0] != TABLE_NONE or last[1]:
            assert post_cycles[seq] in token_cycles, f"completion {seq} not posted with its token"
    frees = [entry for seq in range(total) for commit in plans.get(seq, []) for entry in commit[3]]
    assert [free for _, free, _ in bench.frees] == frees, "frees filed out of order"
    statuses = [r["status"] for r in records]
    bench.log.info(
        f"{total} commands: {len(bench.tokens)} tokens, {len(bench.frees)} frees, "
        f"{statuses.count(4)} failures without a token, all in queue order"
    )


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_completion_queue_full(dut):
    """Commits wait while the completion queue is full"""
    bench = await started(dut, 33)
    route = bench.engines[0]
    route.commits = lambda seq, data: [(TABLE_ROOT, 0, 1, [], STATUS_OK)]

    bench.log.info(f"post {COMPLETION_QUEUE_DEPTH} NOP completions without reading them")
    for _ in range(COMPLETION_QUEUE_DEPTH):
        await bench.push(NOP)
    await bench.until(lambda: bench.completion_count() == COMPLETION_QUEUE_DEPTH, what="full queue")
    await bench.push(ROUTE_DELETE)
    await bench.push(NOP)
    await bench.run(100)
    assert not int(dut.token_request.value), "token requested while the completion queue is full"
    assert not route.granted
    assert await bench.reg_read(HEADER["APL_CPL_COUNT"]) == COMPLETION_QUEUE_DEPTH

    bench.log.info("reading one record lets the route commit through")
    records = await bench.read_completions(1)
    await bench.until(lambda: bench.tokens, what="route token")
    records += await drain(bench, COMPLETION_QUEUE_DEPTH + 1)
    assert [r["seq"] for r in records] == list(range(COMPLETION_QUEUE_DEPTH + 2))
    bench.log.info("the route commit waited at a full completion queue and completed in order")


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_dispatch_queues_full(dut):
    """The order and own queues fill behind a held commit, and nothing is lost or reordered"""
    bench = await started(dut, 35)
    route, ecmp, acl = bench.engines
    for engine in bench.engines:
        engine.capacity = ORDER_DEPTH
    route.delay = lambda seq: HELD if seq == 0 else 0

    # Fill the order queue behind a held route commit
    bench.log.info(f"fill the {ORDER_DEPTH}-entry order queue behind a held route commit")
    pushed = [ROUTE_DELETE] + [NEXT_HOP_WRITE] * 7 + [RULE_DELETE] * 7 + [NOP] * 2
    for data in pushed:
        await bench.push(data)
    await bench.until(lambda: len(acl.received) == 7, what="ACL commands dispatched")
    await bench.run(50)
    space = await bench.reg_read(HEADER["APL_CMD_SPACE"])
    assert space == COMMAND_QUEUE_DEPTH - 1, f"CMD_SPACE {space}: the command behind a full order queue left"
    assert (len(route.received), len(ecmp.received)) == (1, 7)
    assert not bench.posts, "a completion passed the held route commit"

    # Release the route commit
    bench.log.info("release the route commit and check the order of every completion")
    route.jobs[0]["ready_at"] = bench.cycle
    records = await drain(bench, len(pushed))
    assert [r["seq"] for r in records] == list(range(len(pushed))), "completions out of order"
    assert [r["opcode"] for r in records] == [data[0] for data in pushed]
    assert all(r["status"] == STATUS_OK for r in records)
    assert [seq for seq, _ in route.received + ecmp.received + acl.received] == list(range(15))

    # Fill the completion queue, then the own queue behind it
    bench.log.info(f"fill the completion queue, then the {OWN_DEPTH}-entry own queue behind it")
    first = len(pushed)
    for _ in range(COMPLETION_QUEUE_DEPTH):
        await bench.push(NOP)
    await bench.until(lambda: bench.completion_count() == COMPLETION_QUEUE_DEPTH, what="full completion queue")
    for _ in range(OWN_DEPTH + 2):
        await bench.push(NOP)
    await bench.run(50)
    space = await bench.reg_read(HEADER["APL_CMD_SPACE"])
    assert space == COMMAND_QUEUE_DEPTH - 2, f"CMD_SPACE {space}: a NOP passed a full own queue"
    assert bench.completion_count() == COMPLETION_QUEUE_DEPTH

    # Read every record back
    bench.log.info("read every record back in order")
    total = COMPLETION_QUEUE_DEPTH + OWN_DEPTH + 2
    records = await drain(bench, total)
    assert [r["seq"] for r in records] == list(range(first, first + total)), "completions lost or out of order"
    assert all(r["status"] == STATUS_OK and r["opcode"] == OPCODES["NOP"] for r in records)
    bench.log.info(f"{len(pushed) + total} commands through full order, own and completion queues, all in order")


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_epoch_and_free_hold(dut):
    """An advancing commit waits for the epoch, and frees wait for deferred-free room"""
    bench = await started(dut, 34)
    route, ecmp, acl = bench.engines
    frees = [free_entry(3, 0x100 + i, 4) for i in range(3)]
    route.commits = lambda seq, data: [(TABLE_ROOT, 1, 1, list(frees), STATUS_OK)]
    ecmp.commits = lambda seq, data: [(TABLE_NEXT_HOP, 0, 1, [], STATUS_OK)]
    acl.commits = lambda seq, data: [(TABLE_NONE, 1, 1, [free_entry(16, 5, 0)], STATUS_OK)]

    bench.log.info("a plain commit goes through while the epoch cannot advance")
    bench.inputs["epoch_can_advance"] = 0
    await bench.push(NEXT_HOP_WRITE)
    await drain(bench, 1)
    assert bench.tokens[-1][1:] == (TABLE_NEXT_HOP, 0)

    bench.log.info("an unlinking commit holds its token until the epoch can advance")
    await bench.push(ROUTE_DELETE)
    await bench.push(NEXT_HOP_WRITE)
    await bench.run(60)
    assert len(bench.tokens) == 1 and not ecmp.granted[1:], "commit passed a held epoch"
    assert [free for _, free, _ in bench.frees] == frees, "frees not filed at the turn"
    assert all(epoch == 0 for _, _, epoch in bench.frees)
    assert await bench.reg_read(HEADER["APL_EPOCH"]) & EPOCH_HOLD, "HOLD not shown"
    bench.inputs["epoch_can_advance"] = 1
    await drain(bench, 2)
    assert bench.tokens[1][1:] == (TABLE_ROOT, 1) and bench.tokens[2][1:] == (TABLE_NEXT_HOP, 0)
    assert bench.epoch == 1
    assert not await bench.reg_read(HEADER["APL_EPOCH"]) & EPOCH_HOLD

    bench.log.info("frees wait for deferred-free room, and so does their commit")
    bench.free_ready_rate = 0.0
    await bench.push(ROUTE_DELETE)
    await bench.run(60)
    assert len(bench.frees) == 3 and len(bench.tokens) == 3
    assert await bench.reg_read(HEADER["APL_EPOCH"]) & EPOCH_HOLD
    bench.free_ready_rate = 0.3
    await drain(bench, 1)
    assert all(epoch == 1 for _, _, epoch in bench.frees[3:]), "frees not filed under the current epoch"

    bench.log.info("a rule delete advances the epoch with a TableNone token")
    await bench.push(RULE_DELETE)
    await drain(bench, 1)
    assert bench.tokens[-1][1:] == (TABLE_NONE, 1)
    assert bench.frees[-1][2] == 2 and bench.epoch == 3
    bench.log.info(f"epoch now {bench.epoch}, {len(bench.frees)} frees filed under their epochs")


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_frees_only_at_turn(dut):
    """An engine's frees are taken only while its command has the turn"""
    bench = await started(dut, 35)
    route, _, acl = bench.engines
    acl.delay = lambda seq: 100
    route.commits = lambda seq, data: [(TABLE_ROOT, 1, 1, [free_entry(4, 7, 1)], STATUS_OK)]

    await bench.push(RULE_DELETE)
    await bench.push(ROUTE_DELETE)
    await bench.until(lambda: int(dut.engine_free_valid.value) & 1, what="route free")
    await bench.run(50)
    assert not bench.frees, "a free was taken before its command had the turn"
    await drain(bench, 2)
    assert bench.frees and bench.frees[0][0] > acl.granted[0][0]
    bench.log.info("the route free waited for the earlier ACL command to end its turn")


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_multi_commit(dut):
    """A command whose first commit is not its last posts one completion"""
    bench = await started(dut, 36)
    route = bench.engines[0]
    route.commits = lambda seq, data: [
        (TABLE_ROOT, 1, 0, [], STATUS_OK),
        (TABLE_ROOT, 0, 1, [free_entry(0, 1, 4)], STATUS_OK),
    ]
    await bench.push(ROUTE_DELETE)
    await bench.push(NOP)
    records = await drain(bench, 2)
    assert [r["seq"] for r in records] == [0, 1]
    assert [t[1:] for t in bench.tokens] == [(TABLE_ROOT, 1), (TABLE_ROOT, 0)]
    assert len(bench.posts) == 2 and bench.posts[0][0] == bench.tokens[1][0] + POST_DELAY
    bench.log.info("two tokens, one completion with the last")


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_fence(dut):
    """A fence completes at its turn once no free is pending, and later commands wait for it"""
    bench = await started(dut, 37)
    route = bench.engines[0]
    route.delay = lambda seq: 50
    route.commits = lambda seq, data: [(TABLE_ROOT, 0, 1, [], STATUS_OK)]

    bench.log.info("a fence waits for frees_pending")
    bench.inputs["frees_pending"] = 1
    bench.inputs["deferred_level"] = 3
    for data in (NOP, FENCE, NOP, ROUTE_DELETE):
        await bench.push(data)
    await bench.run(200)
    assert [seq for _, seq in bench.posts] == [0], f"posted {bench.posts} past a pending fence"
    assert route.received and not route.granted, "the later route command should prepare only"
    assert not await bench.reg_read(HEADER["APL_STATUS"]) & 2, "IDLE while commands wait"
    bench.inputs["frees_pending"] = 0
    bench.inputs["deferred_level"] = 0
    records = await drain(bench, 4)
    assert [r["seq"] for r in records] == [0, 1, 2, 3]
    assert all(r["status"] == STATUS_OK for r in records)
    assert records[1]["opcode"] == OPCODES["FENCE"]

    bench.log.info("a fence waits for every earlier command")
    await bench.push(ROUTE_DELETE)
    await bench.push(FENCE)
    records = await drain(bench, 2)
    assert [r["seq"] for r in records] == [4, 5]
    assert bench.posts[-1][0] > route.granted[-1][0]
    await bench.run(5)
    assert await bench.reg_read(HEADER["APL_STATUS"]) == 3, "not IDLE after everything completed"
    bench.log.info("fences completed in order after their conditions")


class CycleRecord:
    """Settled request, grant, token and post signals of every cycle"""

    def __init__(self, bench):
        self.bench = bench
        self.rows = {}
        self.task = cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            control = dut.u_control
            self.rows[self.bench.cycle] = {
                "request": int(dut.req_valid.value),
                "grant": int(dut.req_ready.value),
                "free": int(dut.engine_free_valid.value) & int(dut.engine_free_ready.value),
                "token": int(dut.token_request.value) & int(dut.token_taken.value),
                "post": int(control.post_valid.value) & int(control.post_ready.value),
                "count": int(control.completion_count.value),
            }

    def first(self, field, mask=1, start=0):
        for cycle in sorted(self.rows):
            if cycle >= start and self.rows[cycle][field] & mask:
                return cycle
        return None

    def stop(self):
        self.task.cancel()


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_grant_timing(dut):
    """Exact cycles of the grant, the token, the post and the count, with and without a free just before"""
    bench = await started(dut, 38)
    route, ecmp, _ = bench.engines
    route.commits = lambda seq, data: [(TABLE_ROOT, 0, 1, [], STATUS_OK)]
    ecmp.commits = lambda seq, data: [(TABLE_NEXT_HOP, 1, 1, [free_entry(15, 0x40 + seq, 3)], STATUS_OK)]
    record = CycleRecord(bench)

    async def one(data, port, delay):
        start = bench.cycle
        await bench.push(data)
        await drain(bench, 1)
        await bench.run(4)
        mask = 1 << port
        request = record.first("request", mask, start)
        grant = record.first("grant", mask, start)
        token = record.first("token", 1, start)
        post = record.first("post", 1, start)
        counted = record.first("count", 0xFFFF, start)
        assert grant == request + delay, f"request in cycle {request}, grant in {grant}, expected {request + delay}"
        assert token == grant + 1, f"grant in cycle {grant}, token taken in {token}"
        assert post == token + POST_DELAY, f"token in cycle {token}, post in {post}"
        assert counted == post + 1, f"post in cycle {post}, CPL_COUNT in {counted}"
        bench.log.info(f"request {request}, grant {grant}, token {token}, post {post}, counted {counted}")
        return request, grant, post

    bench.log.info("a route commit with no free before its request")
    await one(ROUTE_DELETE, 0, GRANT_DELAY)

    bench.log.info("an ECMP commit whose last free entered the stage in the cycle before the request")
    request, _, _ = await one(NEXT_HOP_WRITE, 1, GRANT_DELAY_AFTER_FREE)
    free = record.first("free", 1 << 1, request - 10)
    assert free == request - 1, f"free taken in cycle {free}, request in {request}"

    bench.log.info("the next turn is granted two cycles after the post at the earliest")
    route.delay = lambda seq: 0
    start = bench.cycle
    for _ in range(3):
        await bench.push(ROUTE_DELETE)
    await drain(bench, 3)
    grants = sorted(cycle for cycle, row in record.rows.items() if cycle >= start and row["grant"])
    posts = sorted(cycle for cycle, row in record.rows.items() if cycle >= start and row["post"])
    assert len(grants) == 3 and len(posts) == 3, f"grants {grants}, posts {posts}"
    for post, grant in zip(posts, grants[1:]):
        assert grant >= post + 2, f"post in cycle {post}, next grant in {grant}"
    record.stop()
    bench.log.info(f"back-to-back grants {grants}, posts {posts}")


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_free_stage_holds_grant(dut):
    """Frees held in the stage block the grant until the deferred-free queue takes them"""
    bench = await started(dut, 39)
    route = bench.engines[0]
    frees = [free_entry(5, 0x200 + i, 2) for i in range(STAGE_DEPTH)]
    route.commits = lambda seq, data: [(TABLE_ROOT, 1, 1, list(frees), STATUS_OK)]

    bench.log.info("both frees enter the stage while the deferred-free queue is not ready")
    bench.free_ready_rate = 0.0
    await bench.push(ROUTE_DELETE)
    await bench.until(lambda: int(dut.req_valid.value) & 1, what="route request")
    await bench.run(50)
    assert not route.granted and not bench.tokens, "commit granted while its frees wait in the stage"
    assert int(dut.req_valid.value) & 1, "route request dropped"
    assert int(dut.free_valid.value) and not bench.frees
    assert await bench.reg_read(HEADER["APL_EPOCH"]) & EPOCH_HOLD, "HOLD not shown"

    bench.log.info("the frees leave in order under their entry epoch, then the commit is granted")
    bench.free_ready_rate = 1.0
    await drain(bench, 1)
    assert [free for _, free, _ in bench.frees] == frees
    assert all(epoch == 0 for _, _, epoch in bench.frees)
    assert bench.frees[-1][0] < route.granted[0][0] < bench.tokens[0][0]
    assert bench.epoch == 1
    bench.log.info(f"frees in cycles {[cycle for cycle, _, _ in bench.frees]}, grant in {route.granted[0][0]}")


@pytest.mark.parametrize("build", ["small", "default"])
def test_ctrl_sequencer(build, monkeypatch):
    monkeypatch.setenv("APL_BUILD", build)
    apl_sim.run(
        "apl_control_tb",
        "test_ctrl_sequencer",
        build=build,
        sources=SOURCES,
        seed=30,
        name=f"ctrl_sequencer_{build}",
    )
