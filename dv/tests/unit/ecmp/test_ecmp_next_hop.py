"""ECMP manager tests: next-hop writes, audits and reset"""

import sys
from pathlib import Path

import cocotb
import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[3]
sys.path[:0] = [str(HERE), str(REPO / "dv"), str(REPO / "dv" / "model")]

import apl_model as model  # noqa: E402
import apl_sim  # noqa: E402
from ecmp_bench import (  # noqa: E402
    ECC_CLEAN,
    ECC_CORRECTED,
    ECC_UNCORRECTABLE,
    TABLE_BUCKET,
    TABLE_GROUP,
    TABLE_NEXT_HOP,
    EcmpBench,
    next_hop_word,
)
from ecmp_sources import SOURCES  # noqa: E402

Command = model.Command


def next_hop_write(index, valid=1, action=0, data=0, noise=None):
    fields = {"index": index, "valid": valid, "action": action, "data": data}
    if noise:
        fields["noise"] = noise
    return Command(model.OP_NEXT_HOP_WRITE, fields)


def random_noise(rng):
    """Random values in bytes the next-hop write ignores"""
    offsets = [1, 4, 5, 6, 7, 8, 12, 15] + list(range(24, 128, 7))
    return {offset: rng.getrandbits(8) for offset in rng.sample(offsets, 6)}


def random_next_hop(bench, rng):
    depth = bench.geometry.next_hop_depth
    kind = rng.random()
    index = rng.randrange(depth)
    action = rng.randrange(3)
    if kind < 0.1 and depth < 1 << 16:
        index = rng.randrange(depth, 1 << 16)
    elif kind < 0.2:
        action = rng.randrange(3, 256)
    valid = rng.getrandbits(8)
    return next_hop_write(index, valid, action, rng.getrandbits(32), random_noise(rng))


def check_next_hop(bench, pending, start):
    """The entry changes only by its commit, exactly as staged"""
    fields = pending.command.fields
    status = bench.expected_group_status(pending)
    bench.check(pending, status)
    history = [entry for entry in bench.banks[TABLE_NEXT_HOP].history if entry[0] >= start]
    if status != model.STATUS_OK:
        assert not history, f"failed next-hop write touched the bank: {history}"
        return
    word = next_hop_word(model.NextHop(fields["valid"] & 1, fields["action"], fields["data"]))
    kinds = [(kind, address, data) for _, kind, address, data in history]
    assert kinds == [("stage", fields["index"], word), ("commit", fields["index"], word)], (
        f"next-hop write {fields['index']} made {kinds}"
    )
    stage_cycle = history[0][0]
    assert pending.completion.cycle > stage_cycle, "completion posted before the word was staged"
    bench.check_tables([fields["index"]])


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_next_hop_writes(dut):
    """Random next-hop writes, one at a time and back to back, with bad indices and actions"""
    bench = await EcmpBench.start(dut, seed=101, cycle_limit=200_000)
    rng = bench.rng

    bench.log.info("one command at a time")
    for number in range(150):
        start = bench.cycle
        pending = await bench.execute(random_next_hop(bench, rng))
        check_next_hop(bench, pending, start)
        if number % 50 == 49:
            bench.log.info(f"{number + 1} next-hop writes checked at cycle {bench.cycle}")

    bench.log.info("back to back, the same entry rewritten")
    for _ in range(10):
        index = rng.randrange(bench.geometry.next_hop_depth)
        commands = [
            next_hop_write(index, 1, rng.randrange(3), rng.getrandbits(32)) for _ in range(4)
        ]
        commands += [random_next_hop(bench, rng) for _ in range(4)]
        pendings = await bench.run(commands)
        for pending in pendings:
            bench.check(pending, bench.expected_group_status(pending))
        previous = [pending.done for pending in pendings]
        assert previous == sorted(previous), "commands finished out of order"
        bench.check_tables()
    bench.log.info(f"{len(bench.finished)} commands done at cycle {bench.cycle}")
    bench.report()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_audits(dut):
    """Audit read, write and repair of the three tables, with bad fields"""
    bench = await EcmpBench.start(dut, seed=102, cycle_limit=100_000)
    rng = bench.rng
    geo = bench.geometry

    def audit(op, table, address, lane=0, data=0):
        fields = {"table": table, "lane": lane, "address": address, "data": data}
        return Command(op, fields)

    # Fill some entries through commands
    bench.log.info("filling next hops and a group")
    indices = rng.sample(range(geo.next_hop_depth), 6)
    for index in indices:
        pending = await bench.execute(next_hop_write(index, 1, 0, rng.getrandbits(32)))
        bench.check(pending, bench.expected_group_status(pending))
    create = Command(model.OP_GROUP_CREATE, {"group": 1, "wide": 0, "members": indices[:3]})
    pending = await bench.execute(create)
    bench.check(pending, bench.expected_group_status(pending))
    base = bench.group_word(1)["base"]

    bench.log.info("audit reads: clean, corrected and uncorrectable")
    words = ((TABLE_NEXT_HOP, indices[0]), (TABLE_GROUP, 1), (TABLE_BUCKET, base + 3))
    for table, address in words:
        word = bench.banks[table].read(address)
        pending = await bench.execute(audit(model.OP_AUDIT_READ, table, address))
        bench.check(pending, model.STATUS_OK, data=word, ecc=ECC_CLEAN)
        for ecc in (ECC_CORRECTED, ECC_UNCORRECTABLE):
            bench.corrupt(table, address, ecc)
            pending = await bench.execute(audit(model.OP_AUDIT_READ, table, address))
            bench.check(pending, model.STATUS_OK, data=word, ecc=ecc)
        bench.banks[table].broken.pop(address)

    bench.log.info("audit write commits one word")
    entry = model.NextHop(1, 2, 0x12345678)
    word = next_hop_word(entry)
    noisy = word | rng.getrandbits(128 - 35) << 35
    command = audit(model.OP_AUDIT_WRITE, TABLE_NEXT_HOP, indices[1], data=noisy)
    pending = await bench.execute(command)
    bench.check(pending, model.STATUS_OK)
    assert bench.banks[TABLE_NEXT_HOP].read(indices[1]) == word, "audit write not committed"
    bench.model.publish(bench.model.tables().with_next_hop(indices[1], entry))
    bench.check_tables()

    bench.log.info("audit writes to the group table and the bucket pool")
    spare_group = geo.groups - 1
    spare_word = geo.pool_words - 1
    pool_data = rng.getrandbits(128)
    writes = ((TABLE_GROUP, spare_group, 0), (TABLE_BUCKET, spare_word, pool_data))
    for table, address, data in writes:
        pending = await bench.execute(audit(model.OP_AUDIT_WRITE, table, address, data=data))
        bench.check(pending, model.STATUS_OK)
        assert pending.commits[-1][1] == table, f"audit write committed to {pending.commits[-1][1]}"
        assert bench.banks[table].read(address) == data, f"audit write to table {table} lost"
    bench.check_tables()

    bench.log.info("audit repair: a clean word is left alone, a broken one replaced")
    pending = await bench.execute(audit(model.OP_AUDIT_REPAIR, TABLE_NEXT_HOP, indices[2], data=0))
    bench.check(pending, model.STATUS_NOT_REPAIRED)
    bench.corrupt(TABLE_NEXT_HOP, indices[2], ECC_CORRECTED)
    pending = await bench.execute(audit(model.OP_AUDIT_REPAIR, TABLE_NEXT_HOP, indices[2], data=0))
    bench.check(pending, model.STATUS_NOT_REPAIRED)
    bench.corrupt(TABLE_NEXT_HOP, indices[2], ECC_UNCORRECTABLE)
    pending = await bench.execute(audit(model.OP_AUDIT_REPAIR, TABLE_NEXT_HOP, indices[2], data=0))
    bench.check(pending, model.STATUS_OK)
    assert bench.banks[TABLE_NEXT_HOP].read(indices[2]) == 0, "repair not committed"
    assert indices[2] not in bench.banks[TABLE_NEXT_HOP].broken
    bench.model.publish(bench.model.tables().with_next_hop(indices[2], model.NextHop()))
    bench.check_tables()

    bench.log.info("bad audit fields")
    depths = {
        TABLE_GROUP: geo.groups,
        TABLE_BUCKET: geo.pool_words,
        TABLE_NEXT_HOP: geo.next_hop_depth,
    }
    bad = [audit(op, 19, 0) for op in (model.OP_AUDIT_READ, model.OP_AUDIT_WRITE)]
    bad += [audit(model.OP_AUDIT_READ, 23, 0), audit(model.OP_AUDIT_REPAIR, 63, 0)]
    for table, depth in depths.items():
        bad.append(audit(model.OP_AUDIT_READ, table, depth))
        bad.append(audit(model.OP_AUDIT_WRITE, table, rng.randrange(depth, 1 << 32)))
        bad.append(audit(model.OP_AUDIT_REPAIR, table, 0, lane=rng.randrange(1, 256)))
    bad.append(Command(0x26, {}))
    bad.append(Command(0x20 | 0x80, {}))
    for pending in await bench.run(bad):
        bench.check(pending, model.STATUS_BAD_COMMAND)
    bench.check_tables()
    bench.report()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_reset(dut):
    """Reset in the middle of commands and a command in the first cycle after reset"""
    bench = await EcmpBench.start(dut, seed=103, cycle_limit=100_000)
    rng = bench.rng
    geo = bench.geometry

    for delay in (3, 20, 45, 90, 200):
        bench.log.info(f"reset {delay} cycles into a command")
        pending = await bench.execute(next_hop_write(rng.randrange(geo.next_hop_depth), 1, 1, 7))
        bench.check(pending, bench.expected_group_status(pending))
        members = rng.sample(range(geo.next_hop_depth), 4)
        bench.submit(Command(model.OP_GROUP_CREATE, {"group": 2, "wide": 0, "members": members}))
        bench.submit(next_hop_write(rng.randrange(geo.next_hop_depth), 1, 0, 9))
        await bench.settle(delay)
        first = next_hop_write(rng.randrange(geo.next_hop_depth), 1, 2, rng.getrandbits(32))
        await bench.reset(cycles=rng.randint(1, 4), command=first)
        pending = bench.driving or bench.current
        while pending.done is None:
            await bench.settle(1)
        # Offered as reset ends, the command is taken at the end of the first cycle after it
        delay = pending.accepted - bench.reset_release - 2
        assert delay == 0, f"first command taken {delay} cycles late"
        bench.check(pending, bench.expected_group_status(pending))
        bench.check_tables()
        pending = await bench.execute(
            Command(model.OP_GROUP_CREATE, {"group": 2, "wide": 0, "members": members})
        )
        bench.check(pending, bench.expected_group_status(pending))
        bench.check_tables()
    bench.report()


@pytest.mark.parametrize("build", ["small", "default"])
def test_ecmp_next_hop(build, monkeypatch):
    monkeypatch.setenv("APL_BUILD", build)
    apl_sim.run(
        "apl_ecmp_tb",
        "test_ecmp_next_hop",
        build=build,
        sources=SOURCES,
        seed=41,
        name=f"ecmp_next_hop_{build}",
    )
