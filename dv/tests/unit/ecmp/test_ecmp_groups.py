"""ECMP manager tests: group and member commands against the resilient bucket map"""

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
    ECC_CORRECTED,
    ECC_UNCORRECTABLE,
    GRANT_FULL,
    TABLE_BUCKET,
    TABLE_GROUP,
    EcmpBench,
    name_of,
)
from ecmp_sources import SOURCES  # noqa: E402

Command = model.Command


def create(group, members, wide=0):
    return Command(model.OP_GROUP_CREATE, {"group": group, "wide": wide, "members": list(members)})


def delete(group):
    return Command(model.OP_GROUP_DELETE, {"group": group})


def add(group, member):
    return Command(model.OP_MEMBER_ADD, {"group": group, "member": member})


def remove(group, member):
    return Command(model.OP_MEMBER_REMOVE, {"group": group, "member": member})


def swap(group, old, new):
    return Command(model.OP_MEMBER_SWAP, {"group": group, "old_member": old, "new_member": new})


async def run_checked(bench, command):
    """Run one command and check its status, every bucket map and every block owner"""
    pending = await bench.execute(command)
    status = bench.expected_group_status(pending)
    bench.check(pending, status)
    bench.check_tables(indices=[])
    return pending


def moved_buckets(before, after):
    return [bucket for bucket in range(len(before)) if before[bucket] != after[bucket]]


async def delete_all(bench):
    """Delete every group, wait for the deferred frees and check the free counts"""
    for index in sorted(bench.model.tables().groups):
        await run_checked(bench, delete(index))
    await bench.drain()
    bench.check_tables(indices=[])
    bench.check_free_counts()


def bad_commands(bench, rng):
    """Commands with a field out of range or two equal members"""
    geo = bench.geometry
    depth = geo.next_hop_depth
    group = rng.randrange(geo.groups)
    commands = [
        create(rng.randrange(geo.groups, 1 << 16), [1]),
        create(group, []),
        create(group, rng.sample(range(depth), 49)),
        create(group, [5, 6, 5]),
        delete(rng.randrange(geo.groups, 1 << 16)),
        add(rng.randrange(geo.groups, 1 << 16), 1),
    ]
    if geo.max_buckets == 64:
        commands.append(create(group, [1, 2], wide=1))
    if depth < 1 << 16:
        far = rng.randrange(depth, 1 << 16)
        commands += [create(group, [1, far]), add(group, far), remove(group, far)]
        commands.append(swap(group, 1, far))
    return commands


def random_command(bench, rng, wide_groups):
    """A group command biased towards ones that succeed"""
    geo = bench.geometry
    groups = bench.model.tables().groups
    live = sorted(groups)
    depth = geo.next_hop_depth
    choice = rng.random()
    if choice < 0.04:
        return rng.choice(bad_commands(bench, rng))
    if choice < 0.2 or not live:
        index = rng.randrange(geo.groups)
        wide = int(wide_groups and rng.random() < 0.5)
        count = rng.choice([1, 2, 3, rng.randint(1, 48)])
        return create(index, rng.sample(range(depth), count), wide)
    index = rng.choice(live) if rng.random() < 0.95 else rng.randrange(geo.groups)
    group = groups.get(index)
    members = group.members() if group else [0]
    if choice < 0.28:
        return delete(index)
    if choice < 0.58:
        member = rng.randrange(depth) if rng.random() < 0.9 else rng.choice(members)
        return add(index, member)
    if choice < 0.86:
        member = rng.choice(members) if rng.random() < 0.9 else rng.randrange(depth)
        return remove(index, member)
    old = rng.choice(members) if rng.random() < 0.9 else rng.randrange(depth)
    new = rng.randrange(depth) if rng.random() < 0.9 else rng.choice(members)
    return swap(index, old, new)


def absent_member(bench, rng, index):
    """A next-hop index that group index does not hold"""
    buckets = bench.model.tables().groups[index].buckets
    while True:
        member = rng.randrange(bench.geometry.next_hop_depth)
        if member not in buckets:
            return member


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_group_directed(dut):
    """Every status of every group command, and the moves of one add, remove and swap"""
    bench = await EcmpBench.start(dut, seed=201, cycle_limit=300_000)
    geo = bench.geometry
    depth = geo.next_hop_depth

    bench.log.info("create: field checks, then EXISTS")
    await run_checked(bench, create(0, [10, 11, 12, 13]))
    for command in bad_commands(bench, bench.rng):
        await run_checked(bench, command)
    await run_checked(bench, create(3, list(range(47)) + [46]))
    await run_checked(bench, create(0, [20]))
    await run_checked(bench, create(5, list(range(100, 148))))

    bench.log.info("member add: moves only the new member's buckets")
    before = bench.group_buckets(0)
    await run_checked(bench, add(0, 14))
    after = bench.group_buckets(0)
    assert all(after[bucket] == 14 for bucket in moved_buckets(before, after))
    assert after.count(14) == 64 // 5
    await run_checked(bench, add(0, 14))
    await run_checked(bench, add(7, 3))

    bench.log.info("member remove: only the removed member's buckets move")
    before = bench.group_buckets(0)
    await run_checked(bench, remove(0, 11))
    after = bench.group_buckets(0)
    assert moved_buckets(before, after) == [b for b in range(64) if before[b] == 11]
    await run_checked(bench, remove(0, 11))
    await run_checked(bench, create(9, [42]))
    await run_checked(bench, remove(9, 42))
    await run_checked(bench, remove(9, 43))
    await run_checked(bench, remove(8, 42))

    bench.log.info("member swap")
    before = bench.group_buckets(0)
    await run_checked(bench, swap(0, 12, 99))
    after = bench.group_buckets(0)
    assert moved_buckets(before, after) == [b for b in range(64) if before[b] == 12]
    await run_checked(bench, swap(0, 12, 98))
    await run_checked(bench, swap(0, 13, 99))
    await run_checked(bench, swap(0, 13, 13))
    await run_checked(bench, swap(8, 1, 2))

    bench.log.info("member add to a group with a member in every bucket")
    await run_checked(bench, create(4, list(range(200, 248))))
    for member in range(248, 248 + 16):
        await run_checked(bench, add(4, member % depth))
    pending = await run_checked(bench, add(4, 150))
    assert pending.completion.status == model.STATUS_TABLE_FULL

    bench.log.info("delete")
    await run_checked(bench, delete(0))
    await run_checked(bench, delete(0))
    await run_checked(bench, delete(geo.groups))
    await run_checked(bench, add(0, 1))
    await run_checked(bench, swap(0, 1, 2))
    await delete_all(bench)
    bench.report()


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_group_random(dut):
    """A random mix of group commands, checked against the model after every command, on banks
    with the request register of the result stage"""
    bench = await EcmpBench.start(dut, seed=202, cycle_limit=2_000_000, registered=True)
    rng = bench.rng
    wide_groups = bench.geometry.max_buckets == 256
    commands = 320 if not wide_groups else 160
    for number in range(commands):
        command = random_command(bench, rng, wide_groups)
        await run_checked(bench, command)
        if number % 40 == 39:
            live = len(bench.model.tables().groups)
            bench.log.info(f"{number + 1} commands checked, {live} groups, cycle {bench.cycle}")
    await delete_all(bench)
    bench.report()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_group_uneven(dut):
    """Adds and removes on bucket maps with uneven counts, as after an audit write"""
    bench = await EcmpBench.start(dut, seed=203, cycle_limit=1_000_000)
    rng = bench.rng
    geo = bench.geometry
    sizes = [64, 256] if geo.max_buckets == 256 else [64]
    for _ in range(12):
        size = rng.choice(sizes)
        index = rng.randrange(geo.groups)
        if index in bench.model.tables().groups:
            await run_checked(bench, delete(index))
        pool = rng.sample(range(geo.next_hop_depth), rng.randint(2, 12))
        weights = [rng.random() ** 3 + 0.01 for _ in pool]
        buckets = rng.choices(pool, weights, k=size)
        bench.preload_group(index, buckets)
        counts = sorted(bench.model.tables().groups[index].counts().values())
        bench.log.info(f"group {index}: {size} buckets, counts {counts}")
        for _ in range(6):
            group = bench.model.tables().groups[index]
            if rng.random() < 0.5 and len(group.members()) > 1:
                await run_checked(bench, remove(index, rng.choice(group.members())))
            else:
                await run_checked(bench, add(index, rng.randrange(geo.next_hop_depth)))
    await delete_all(bench)
    bench.report()


def check_reserve_return(bench, pending, commits, grant):
    """A remove that took the reserve commits twice and sends the reserve block through
    deferred free with the second commit, then waits for it"""
    _, address, size, _ = grant
    bench.log.info(f"reserve block {address:#x} class {size}, frees {pending.frees}")
    assert [(commit[2], commit[3]) for commit in commits] == [(0, 0), (1, 1)], (
        f"commits (unlinks, last) {[(commit[2], commit[3]) for commit in commits]}"
    )
    assert pending.frees == [(address, size)], f"frees {pending.frees}"
    assert not pending.releases, f"blocks freed straight to the allocator: {pending.releases}"
    assert all(entry[1] != address for entry in bench.allocator.pending), (
        "command ended before the reserve block was back"
    )


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_group_pool_full(dut):
    """TABLE_FULL from the pool, waits for pending frees, and removes that take the reserve"""
    bench = await EcmpBench.start(dut, seed=204, cycle_limit=1_000_000, pool_blocks=3)
    rng = bench.rng
    geo = bench.geometry
    depth = geo.next_hop_depth

    # Two class-5 blocks hold eight narrow groups, and the third is the reserve
    bench.log.info("fill the pool up to its reserve")
    for index in range(8):
        await run_checked(bench, create(index, rng.sample(range(depth), rng.randint(2, 6))))
    await bench.drain()
    pending = await run_checked(bench, create(8, [1, 2]))
    assert pending.completion.status == model.STATUS_TABLE_FULL
    pending = await run_checked(bench, add(3, rng.randrange(depth)))
    assert pending.completion.status in (model.STATUS_TABLE_FULL, model.STATUS_EXISTS)

    bench.log.info("remove takes the reserve and gives it back")
    for index in range(8):
        group = bench.model.tables().groups[index]
        before = list(bench.allocator.free[5])
        pending = await run_checked(bench, remove(index, group.members()[0]))
        used = [grant for grant in pending.grants if grant[3]]
        commits = [commit for commit in pending.commits if commit[1] != 63]
        bench.log.info(
            f"remove from group {index}: {len(commits)} commits, reserve used {bool(used)}, "
            f"{pending.done - pending.accepted} cycles"
        )
        if used:
            check_reserve_return(bench, pending, commits, used[0])
            assert sorted(bench.allocator.free[5]) == sorted(before), "reserve not back at the end"
        await bench.drain()
        assert sorted(bench.allocator.free[5]) == sorted(before), "reserve not restored"

    bench.log.info("a create waits for pending frees instead of failing")
    await run_checked(bench, delete(0))
    pending = await run_checked(bench, create(9, [4, 5, 6]))
    assert pending.completion.status == model.STATUS_OK
    assert not any(grant[0] == GRANT_FULL for grant in pending.grants)
    await delete_all(bench)

    if geo.max_buckets == 256:
        bench.log.info("wide groups: a remove takes the whole reserve block")
        for index in range(2):
            await run_checked(bench, create(index, rng.sample(range(depth), 5), wide=1))
        await bench.drain()
        pending = await run_checked(bench, create(2, [1, 2], wide=1))
        assert pending.completion.status == model.STATUS_TABLE_FULL
        pending = await run_checked(bench, swap(0, bench.model.tables().groups[0].members()[0], 9))
        assert pending.completion.status == model.STATUS_TABLE_FULL
        for index in range(2):
            group = bench.model.tables().groups[index]
            pending = await run_checked(bench, remove(index, group.members()[-1]))
            assert [grant[3] for grant in pending.grants] == [True], "reserve not taken"
            commits = [commit for commit in pending.commits if commit[1] != 63]
            check_reserve_return(bench, pending, commits, pending.grants[0])
            assert len(bench.allocator.free[5]) == 1, "reserve not back at the end"
            await bench.drain()
            assert len(bench.allocator.free[5]) == 1, "reserve not restored"
        await delete_all(bench)
    bench.report()


# Cycles that the specification allows a command beyond its steps: the descriptor read, the
# allocation, the last bucket writes, the stage and the commit request
FIXED_CYCLES = 40

# Cycles of the sort and the run walk beyond one cycle per element and pass
SORT_CYCLES = 80


def cycle_bound(bench, command):
    """Cycles from acceptance to the commit request that the specification allows a command that
    succeeds, with every bank and allocator cycle free"""
    fields = command.fields
    op = command.opcode
    if op == model.OP_GROUP_CREATE:
        buckets = 256 if fields["wide"] else 64
        return 6 * len(fields["members"]) + SORT_CYCLES + buckets + buckets // 8 + FIXED_CYCLES
    if op == model.OP_GROUP_DELETE:
        return FIXED_CYCLES
    group = bench.model.tables().groups[fields["group"]]
    buckets = len(group.buckets)
    counts = group.counts()
    old = fields.get("member", fields.get("old_member"))
    own = counts.get(old, 0)
    others = len(counts) - (1 if own else 0)
    steps = buckets + 5 * (buckets - own) + SORT_CYCLES
    if op == model.OP_MEMBER_SWAP:
        steps += buckets + buckets // 8
    elif op == model.OP_MEMBER_ADD:
        steps += (buckets // (others + 1)) * max(others, 3) + buckets // 8
    else:
        steps += (buckets + others if others >= 3 else 3 * own) + buckets // 8
    return steps + FIXED_CYCLES


async def run_timed(bench, command):
    """Run a command and check its cycles to the commit request against the stated bound"""
    bound = cycle_bound(bench, command)
    pending = await run_checked(bench, command)
    taken = pending.requested - pending.accepted
    if pending.completion.status == model.STATUS_OK:
        bench.log.info(
            f"{name_of(command.opcode)}: {taken} cycles to the commit request, bound {bound}"
        )
        assert taken <= bound, f"{command.fields}: {taken} cycles, bound {bound}"
    return pending


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_group_cycles(dut):
    """Cycles per command when every bank cycle is free, against the stated bounds, on banks with
    the request register of the result stage"""
    bench = await EcmpBench.start(dut, seed=206, cycle_limit=1_000_000, registered=True)
    bench.free_rate = 1.0
    rng = bench.rng
    geo = bench.geometry
    depth = geo.next_hop_depth
    for wide in [0, 1] if geo.max_buckets == 256 else [0]:
        buckets = 256 if wide else 64
        bench.log.info(f"{buckets}-bucket groups with every bank cycle free")
        for members in (1, 2, 8, 48):
            await run_timed(bench, create(0, rng.sample(range(depth), members), wide))
            for _ in range(3):
                group = bench.model.tables().groups[0]
                old = rng.choice(group.members())
                await run_timed(bench, swap(0, old, absent_member(bench, rng, 0)))
                await run_timed(bench, add(0, absent_member(bench, rng, 0)))
                group = bench.model.tables().groups[0]
                await run_timed(bench, remove(0, rng.choice(group.members())))
            await run_timed(bench, delete(0))

        # Walk the most levels: one member in every bucket, two members, and removes of all but
        # one or two buckets
        for layout, command in (
            ([3] * buckets, add(1, 4)),
            ([3] * (buckets // 2) + [5] * (buckets // 2), add(1, 4)),
            ([3] * (buckets - 1) + [5], remove(1, 3)),
            ([3] * (buckets - 2) + [5, 6], remove(1, 3)),
            (list(range(buckets)), remove(1, 0)),
        ):
            await preload_fresh(bench, 1, layout)
            await run_timed(bench, command)
        await run_timed(bench, delete(1))
        bench.report()
        bench.cycles = {}
    await delete_all(bench)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_group_ecc(dut):
    """Uncorrectable descriptors and bucket words give ECC_ERROR, corrected ones are used"""
    bench = await EcmpBench.start(dut, seed=205, cycle_limit=500_000)
    rng = bench.rng
    depth = bench.geometry.next_hop_depth
    await run_checked(bench, create(1, [1, 2, 3]))
    await run_checked(bench, create(2, [4, 5, 6]))
    base = bench.group_word(2)["base"]

    for ecc in (ECC_CORRECTED, ECC_UNCORRECTABLE):
        bench.log.info(f"descriptor with ecc {ecc}")
        bench.corrupt(TABLE_GROUP, 1, ecc)
        for command in (create(1, [9]), add(1, 9), remove(1, 1), swap(1, 1, 9), delete(1)):
            await run_checked(bench, command)
            if ecc == ECC_CORRECTED and bench.model.tables().groups.get(1) is None:
                await run_checked(bench, create(1, [1, 2, 3]))
                bench.corrupt(TABLE_GROUP, 1, ecc)
        bench.banks[TABLE_GROUP].broken.pop(1, None)

    bench.log.info("bucket word uncorrectable")
    base = bench.group_word(2)["base"]
    bench.corrupt(TABLE_BUCKET, base + rng.randrange(8), ECC_UNCORRECTABLE)
    for command in (add(2, 9), remove(2, 4), swap(2, 5, 10), add(2, depth - 1), create(2, [1])):
        await run_checked(bench, command)
    bench.log.info("a delete does not read the buckets")
    await run_checked(bench, delete(2))
    for address in list(bench.banks[TABLE_BUCKET].broken):
        bench.banks[TABLE_BUCKET].broken.pop(address)
    await delete_all(bench)
    bench.report()


async def preload_fresh(bench, index, buckets):
    """Preload a group, deleting the one in its place first"""
    if index in bench.model.tables().groups:
        await run_checked(bench, delete(index))
        await bench.drain()
    bench.preload_group(index, buckets)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_group_walks(dut):
    """Member lists at their limits: every bucket a different member, one member in every
    bucket, one or two other members taking many levels, and an uncorrectable word in the middle
    of the count"""
    bench = await EcmpBench.start(dut, seed=207, cycle_limit=2_000_000)
    rng = bench.rng
    geo = bench.geometry
    depth = geo.next_hop_depth
    buckets = geo.max_buckets

    bench.log.info(f"{buckets} different members in {buckets} buckets")
    members = rng.sample(range(depth), buckets)
    await preload_fresh(bench, 0, members)
    pending = await run_checked(bench, add(0, absent_member(bench, rng, 0)))
    assert pending.completion.status == model.STATUS_TABLE_FULL
    await run_checked(bench, remove(0, max(members)))
    await run_checked(bench, remove(0, min(members)))
    await run_checked(bench, add(0, max(members)))
    await run_checked(bench, swap(0, members[1], min(members)))

    bench.log.info("one member in every bucket")
    await preload_fresh(bench, 1, [7] * buckets)
    await run_checked(bench, add(1, 3))
    await run_checked(bench, add(1, depth - 1))
    await run_checked(bench, remove(1, 7))
    await preload_fresh(bench, 1, [depth - 1] * buckets)
    await run_checked(bench, add(1, 0))

    bench.log.info("one and two other members climbing many levels")
    for others in ([5], [5, 9], [9, 5, 2]):
        layout = [300 % depth] * (buckets - len(others)) + others
        rng.shuffle(layout)
        await preload_fresh(bench, 2, layout)
        await run_checked(bench, remove(2, 300 % depth))
        await preload_fresh(bench, 2, layout)
        await run_checked(bench, add(2, 11))
        await run_checked(bench, add(2, 12))

    bench.log.info("uncorrectable bucket word in the middle of the count")
    layout = [rng.randrange(depth) for _ in range(buckets)]
    await preload_fresh(bench, 3, layout)
    base = bench.group_word(3)["base"]
    middle = base + buckets // 16
    bench.corrupt(TABLE_BUCKET, middle, ECC_UNCORRECTABLE)
    for command in (add(3, absent_member(bench, rng, 3)), remove(3, layout[0])):
        pending = await run_checked(bench, command)
        assert pending.completion.status == model.STATUS_ECC_ERROR
    bench.banks[TABLE_BUCKET].broken.pop(middle)
    await run_checked(bench, remove(3, layout[0]))
    await run_checked(bench, add(3, absent_member(bench, rng, 3)))
    await delete_all(bench)
    bench.report()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_group_give_order(dut):
    """Adds whose donors give their buckets out of bucket order, and removes of a last member"""
    bench = await EcmpBench.start(dut, seed=209, cycle_limit=1_000_000)
    bench.free_rate = 1.0
    rng = bench.rng
    geo = bench.geometry
    depth = geo.next_hop_depth

    bench.log.info("member 10 in buckets 0 to 31 and member 20 in 32 to 63, then add member 30")
    await preload_fresh(bench, 0, [10] * 32 + [20] * 32)
    before = bench.group_buckets(0)
    await run_checked(bench, add(0, 30))
    after = bench.group_buckets(0)
    assert moved_buckets(before, after) == list(range(21, 32)) + list(range(54, 64)), (
        f"moved {moved_buckets(before, after)}"
    )

    bench.log.info("adds to groups of 2 to 8 members with the bucket bank always free")
    sizes = [64, 256] if geo.max_buckets == 256 else [64]
    for members in range(2, 9):
        size = rng.choice(sizes)
        pool = rng.sample(range(depth), members)
        layout = [rng.choice(pool) for _ in range(size)]
        layout[: len(pool)] = pool
        rng.shuffle(layout)
        await preload_fresh(bench, 1, layout)
        for _ in range(3):
            await run_checked(bench, add(1, absent_member(bench, rng, 1)))

    bench.log.info("remove of the last member")
    for size in sizes:
        await preload_fresh(bench, 2, [depth - 2] * size)
        pending = await run_checked(bench, remove(2, depth - 2))
        assert pending.completion.status == model.STATUS_BAD_COMMAND
        pending = await run_checked(bench, remove(2, depth - 3))
        assert pending.completion.status == model.STATUS_NOT_FOUND
    await delete_all(bench)
    bench.report()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_group_reset(dut):
    """Reset in the middle of member commands, then a create in the first cycle after reset"""
    bench = await EcmpBench.start(dut, seed=208, cycle_limit=1_000_000)
    rng = bench.rng
    geo = bench.geometry
    depth = geo.next_hop_depth
    buckets = geo.max_buckets
    wide = int(buckets == 256)
    for delay in (30, 120, 400, 900, 1500):
        layout = [rng.randrange(depth) for _ in range(buckets)]
        await preload_fresh(bench, 4, layout)
        bench.log.info(f"reset {delay} cycles into a member add")
        bench.submit(add(4, absent_member(bench, rng, 4)))
        await bench.settle(delay)
        first = create(4, [8, 9, 8] if delay % 2 else [8, 9, 10], wide)
        await bench.reset(cycles=rng.randint(1, 4), command=first)
        pending = bench.driving or bench.current
        while pending.done is None:
            await bench.settle(1)
        assert pending.accepted - bench.reset_release - 2 == 0, "first command taken late"
        bench.check(pending, bench.expected_group_status(pending))
        bench.check_tables(indices=[])
        await run_checked(bench, create(4, [8, 9, 10], wide))
        await run_checked(bench, add(4, 11))
        await run_checked(bench, remove(4, 8))
    await delete_all(bench)
    bench.report()


@pytest.mark.parametrize("build", ["small", "scale16"])
def test_ecmp_groups(build, monkeypatch):
    monkeypatch.setenv("APL_BUILD", build)
    apl_sim.run(
        "apl_ecmp_tb",
        "test_ecmp_groups",
        build=build,
        sources=SOURCES,
        seed=42,
        name=f"ecmp_groups_{build}",
    )
