"""Table bank unit tests with slice maintenance"""

import sys
from pathlib import Path

sys.path[:0] = [str(Path(__file__).resolve().parent)]

import cocotb  # noqa: E402
import pytest  # noqa: E402

import apl_sim  # noqa: E402
from test_table_bank import (  # noqa: E402
    BANK_READ_LATENCY,
    CONFIGS,
    ECC_CLEAN,
    ECC_CORRECTED,
    ECC_UNCORRECTABLE,
    MAINT_READ,
    MAINT_STAGE,
    MAINT_WRITE,
    INJECT_HOLD_CYCLES,
    start_bench,
)


async def fill(bench, addr):
    """Write every slice of a word and return the word"""
    word = 0
    for index in range(bench.slices):
        value = bench.random_slice()
        await bench.write_slice(addr, index, value)
        word = bench.replace_slice(word, index, value)
    assert bench.words[addr] == word
    return word


def lane_bits(bench, lane, count):
    """Random distinct stored bits of one lane"""
    return bench.random.sample(list(bench.lanes[lane]), count)


def slice_lane(bench, index):
    return bench.random.choice(list(bench.slice_lanes(index)))


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_slice_access(dut):
    """Slice writes, reads of each slice, stage and commit, refusals while a word is staged"""
    bench = await start_bench(dut, seed=113, cycle_limit=60000)
    await bench.wait_init()
    bench.log.info("slices: %d of %d bits, %d lanes each", bench.slices, bench.slice_width,
                   bench.lanes_per_slice)

    # Write every slice of a few words, then read each slice and look the words up
    addrs = [0, bench.depth - 1] + bench.random.sample(range(1, bench.depth - 1), 4)
    for addr in addrs:
        await fill(bench, addr)
    for addr in addrs:
        for index in range(bench.slices):
            value = await bench.read_slice(addr, index)
            assert value == bench.slice_of(bench.words[addr], index)
        await bench.lookup(addr)
    shortest = min(bench.merge_writes)
    assert shortest == 2, f"slice write reached the RAM {shortest} cycles after its grant"
    bench.log.info("slices: %d words written slice by slice and read back", len(addrs))

    # Hold a slice write off behind lookups, reading the old word until it lands
    addr = addrs[2]
    old = bench.words[addr]
    tag = bench.request(MAINT_WRITE, addr, bench.random_slice(), 1)
    await bench.step()
    for _ in range(6):
        await bench.step(read=addr)
    await bench.drain()
    waited = bench.completed[tag]
    assert bench.words[addr] != old, "slice write did not change the word"
    await bench.lookup(addr)
    bench.log.info("slices: slice write answered in cycle %d behind six lookups", waited)

    # Stage one slice, commit between lookups of the word
    for trial in range(6):
        addr = bench.random.choice(addrs)
        index = trial % bench.slices
        value = bench.random_slice()
        bench.request(MAINT_STAGE, addr, value, index)
        await bench.drain()
        assert bench.staged is not None
        await bench.step(read=addr)
        await bench.step(commit=True)
        await bench.step(read=addr)
        await bench.drain()
        assert bench.slice_of(bench.words[addr], index) == value
    bench.log.info("slices: six stages committed between lookups")

    # Stage every slice of one word into the staged word, then commit all four at once
    addr = addrs[1]
    word = bench.words[addr]
    for index in range(bench.slices):
        value = bench.random_slice()
        bench.request(MAINT_STAGE, addr, value, index)
        word = bench.replace_slice(word, index, value)
    await bench.drain()
    await bench.lookup(addr)
    assert bench.words[addr] != word
    await bench.step(commit=True)
    await bench.lookup(addr)
    assert bench.words[addr] == word
    bench.log.info("slices: four stages of one word merged and committed together")

    # Hold a slice write issued right behind a stage until the commit
    addr = addrs[0]
    other = addrs[5]
    bench.request(MAINT_STAGE, addr, bench.random_slice(), 0)
    tag = bench.request(MAINT_WRITE, other, bench.random_slice(), 1)
    for _ in range(8):
        await bench.step()
    assert tag not in bench.completed, "slice write granted behind a stage before its commit"
    await bench.step(commit=True)
    await bench.drain()
    await bench.lookup(addr)
    await bench.lookup(other)
    bench.log.info("slices: slice write behind a stage waited for the commit")

    # Serve reads while staged, refuse writes and stages elsewhere until the commit
    addr = addrs[3]
    other = addrs[4]
    bench.request(MAINT_STAGE, addr, bench.random_slice(), 2)
    await bench.drain()
    read_tag = bench.request(MAINT_READ, other, 0, 1)
    write_tag = bench.request(MAINT_WRITE, other, bench.random_slice(), 0)
    stage_tag = bench.request(MAINT_STAGE, other, bench.random_slice(), 3)
    for _ in range(10):
        await bench.step()
    assert read_tag in bench.completed, "read refused while a word is staged"
    assert write_tag not in bench.completed, "slice write granted while a word is staged"
    await bench.step(commit=True)
    await bench.drain()
    await bench.step(commit=True)
    await bench.drain()
    order = [bench.completed[tag] for tag in (read_tag, write_tag, stage_tag)]
    assert order == sorted(order), f"responses out of order: {order}"
    await bench.lookup(other)
    bench.log.info("slices: read served while staged, write and stage waited for the commit")

    # Reset between a slice write's read and its RAM write, then use the port at once
    addr = addrs[0]
    bench.request(MAINT_WRITE, addr, bench.random_slice(), 3)
    await bench.step()
    await bench.step(read=addr)
    await bench.reset(cycles=1)
    bench.request(MAINT_WRITE, addr, bench.random_slice(), 0)
    await bench.wait_init()
    await bench.drain()
    for index in range(bench.slices):
        value = await bench.read_slice(addr, index)
        assert value == bench.slice_of(bench.words[addr], index)
    bench.check_stored(addr)
    bench.log.info("slices: reset in mid-write dropped it, the next write landed after init")


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_slice_ecc(dut):
    """Slice writes correct single errors in other slices and keep double errors"""
    bench = await start_bench(dut, seed=127, cycle_limit=60000)
    await bench.wait_init()

    # Correct a single error in another slice
    for trial in range(bench.slices):
        addr = bench.random.randrange(bench.depth)
        await fill(bench, addr)
        target = trial
        other = (trial + 1 + bench.random.randrange(bench.slices - 1)) % bench.slices
        bench.flip(addr, lane_bits(bench, slice_lane(bench, other), 1))
        await bench.write_slice(addr, target, bench.random_slice())
        bench.check_stored(addr)
        assert addr not in bench.faults, "single error left after a slice write"
        await bench.lookup(addr)
    bench.log.info("slice ecc: single errors in other slices corrected by the write")

    # Keep a double error in another slice, visible to lookups and reads
    for trial in range(bench.slices):
        addr = bench.random.randrange(bench.depth)
        await fill(bench, addr)
        other = (trial + 1) % bench.slices
        lane = slice_lane(bench, other)
        bench.flip(addr, lane_bits(bench, lane, 2))
        await bench.step()
        before = bench.backdoor.peek(addr, bench.code_width)
        await bench.write_slice(addr, trial, bench.random_slice())
        after = bench.backdoor.peek(addr, bench.code_width)
        kept = sum(1 << bit for bit in bench.lanes[lane])
        assert (before ^ after) & kept == 0, "slice write changed a lane with a double error"
        bench.check_stored(addr)
        assert bench.status(addr) == ECC_UNCORRECTABLE
        await bench.lookup(addr)
        for index in range(bench.slices):
            await bench.read_slice(addr, index)
        await bench.write_slice(addr, other, 0)
        assert addr not in bench.faults
    bench.log.info("slice ecc: double errors in other slices kept by the write")

    # Replace a slice that holds a double error
    addr = bench.random.randrange(bench.depth)
    await fill(bench, addr)
    bench.flip(addr, lane_bits(bench, slice_lane(bench, 2), 2))
    await bench.write_slice(addr, 2, bench.random_slice())
    assert addr not in bench.faults
    bench.check_stored(addr)
    await bench.lookup(addr)

    # Stage into a word with a single and a double error elsewhere, then commit
    addr = bench.random.randrange(bench.depth)
    await fill(bench, addr)
    bench.flip(addr, lane_bits(bench, slice_lane(bench, 0), 1))
    bench.flip(addr, lane_bits(bench, slice_lane(bench, 3), 2))
    bench.request(MAINT_STAGE, addr, bench.random_slice(), 1)
    await bench.drain()
    await bench.step(commit=True)
    await bench.idle(2)
    bench.check_stored(addr)
    assert bench.status(addr) == ECC_UNCORRECTABLE
    await bench.lookup(addr)
    await bench.write_slice(addr, 3, 0)
    bench.log.info("slice ecc: a staged word kept the double error and dropped the single")

    # Single and double errors at every lane, seen through the lane's slice
    for lane in range(len(bench.lanes)):
        index = lane // bench.lanes_per_slice
        addr = bench.random.randrange(bench.depth)
        await fill(bench, addr)
        for count in (1, 2):
            bench.flip(addr, lane_bits(bench, lane, count))
            await bench.lookup(addr)
            await bench.read_slice(addr, index)
            await bench.read_slice(addr, (index + 1) % bench.slices)
            await bench.write_slice(addr, index, bench.random_slice())
            bench.check_stored(addr)
    bench.log.info("slice ecc: %d lanes checked", len(bench.lanes))


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_slice_inject(dut):
    """Injection at every lane, held off by a staged word, with slice writes waiting behind it"""
    bench = await start_bench(dut, seed=131, cycle_limit=60000)
    await bench.wait_init()

    # Every lane, one and two bits
    for lane in range(len(bench.lanes)):
        index = lane // bench.lanes_per_slice
        for count in (1, 2):
            addr = bench.random.randrange(bench.depth)
            await fill(bench, addr)
            bench.inject(addr, lane, count)
            await bench.finish_injection()
            bench.check_stored(addr)
            await bench.lookup(addr)
            value = await bench.read_slice(addr, index)
            if count == 2:
                base = bench.data_base(lane) - index * bench.slice_width
                expected = bench.slice_of(bench.words[addr], index) ^ (3 << base)
                assert value == expected, f"read {value:#x} after a double injection"
    bench.log.info("slice inject: %d lanes, one and two bits", len(bench.lanes))

    # Hold the injection while a word of the bank is staged
    addr = bench.random.randrange(bench.depth)
    other = (addr + 1) % bench.depth
    await fill(bench, addr)
    bench.request(MAINT_STAGE, other, bench.random_slice(), 0)
    await bench.drain()
    bench.inject(addr, slice_lane(bench, 1), 1)
    for _ in range(12):
        await bench.step()
        assert not int(dut.u_bank.inject_read.value), "injection read while a word is staged"
    await bench.step(commit=True)
    _, waited, skipped = await bench.finish_injection()
    assert not skipped
    bench.check_stored(addr)
    bench.log.info("slice inject: held while staged, done %d cycles after the request", waited)

    # Offer a slice write after the injection's read, to this word or another
    # The port stays closed through the injection and its hold, so the write lands on the
    # injected word.
    for trial in range(4):
        addr = bench.random.randrange(bench.depth)
        target = addr if trial % 2 == 0 else (addr + 1) % bench.depth
        await fill(bench, addr)
        bench.inject(addr, bench.random.randrange(len(bench.lanes)), 1 + trial // 2)
        while not int(dut.u_bank.inject_read.value):
            await bench.step()
        tag = bench.request(MAINT_WRITE, target, bench.random_slice(),
                            bench.random.randrange(bench.slices))
        done, waited, skipped = await bench.finish_injection()
        assert not skipped
        await bench.drain()
        assert bench.granted[tag] > done, (
            f"slice write granted in cycle {bench.granted[tag]}, injection done in {done}"
        )
        bench.check_stored(addr)
        bench.check_stored(target)
        await bench.lookup(addr)
        bench.log.info("slice inject: write to %s word waited for the injection, which landed "
                       "after %d cycles", "the same" if target == addr else "another", waited)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_slice_inject_hold(dut):
    """A held request lands once, and slice writes offered during the hold wait for its end"""
    bench = await start_bench(dut, seed=133, cycle_limit=60000)
    await bench.wait_init()
    hold = 6

    # Hold a request well past done and see the word inverted once
    addr = bench.random.randrange(bench.depth)
    await fill(bench, addr)
    bench.inject(addr, bench.random.randrange(len(bench.lanes)), 1, hold=20)
    await bench.finish_injection()
    await bench.idle(20 + INJECT_HOLD_CYCLES + 2)
    bench.check_stored(addr)
    await bench.lookup(addr)
    bench.log.info("slice inject hold: request held 20 cycles past done, word inverted once")

    # Offer a slice write to the injected word in each cycle from done until the hold ends
    for offset in range(hold + INJECT_HOLD_CYCLES + 1):
        addr = bench.random.randrange(bench.depth)
        await fill(bench, addr)
        lane = bench.random.randrange(len(bench.lanes))
        index = lane // bench.lanes_per_slice
        if offset % 2:
            index = (index + 1) % bench.slices
        bench.inject(addr, lane, 1 + offset % 2, hold=hold)
        done, _, skipped = await bench.finish_injection()
        assert not skipped
        await bench.idle(offset)
        tag = bench.request(MAINT_WRITE, addr, bench.random_slice(), index)
        await bench.drain()
        granted = bench.granted[tag]
        assert granted > done + hold, (
            f"slice write granted in cycle {granted}, request held through cycle {done + hold}"
        )
        bench.check_stored(addr)
        await bench.lookup(addr)
        bench.log.info("slice inject hold: slice %d write offered %d cycles after done granted "
                       "%d cycles after it", index, offset, granted - done)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_slice_scrub(dut):
    """Scrub corrects in place around slice writes and staged words"""
    bench = await start_bench(dut, seed=137, cycle_limit=200000)
    await bench.wait_init()
    bench.scrub_interval = 1
    limit = 4 * bench.depth + 100

    # Correct single errors in two slices, keep a double in a third
    addr = bench.near_sweep(6)
    await fill(bench, addr)
    bench.flip(addr, lane_bits(bench, slice_lane(bench, 0), 1))
    bench.flip(addr, lane_bits(bench, slice_lane(bench, 2), 1))
    double_lane = slice_lane(bench, 3)
    bench.flip(addr, lane_bits(bench, double_lane, 2))
    cycle, double = await bench.wait_scrub(addr, limit)
    assert double
    await bench.idle(4)
    bench._store(addr, bench.words[addr], bench.scrubbed(bench.faults[addr]))
    bench.check_stored(addr)
    await bench.write_slice(addr, 3, 0)
    bench.log.info("scrub: singles corrected and double kept at %d (event in cycle %d)", addr, cycle)

    # Follow every scrub write-back from here on
    bench.track_scrub = True

    # Take the word register from a pending write-back with a slice write, same word or another
    for trial in range(4):
        addr = bench.near_sweep(6)
        target = addr if trial % 2 == 0 else (addr + 1) % bench.depth
        await fill(bench, addr)
        bench.flip(addr, lane_bits(bench, bench.random.randrange(len(bench.lanes)), 1))
        await bench.wait_scrub(addr, limit)
        bench.request(MAINT_WRITE, target, bench.random_slice(), bench.random.randrange(bench.slices))
        await bench.drain()
        for _ in range(limit):
            if addr not in bench.faults:
                break
            await bench.step()
        assert addr not in bench.faults, f"word {addr} not corrected after the slice write"
        bench.check_stored(addr)
        bench.check_stored(target)
        await bench.lookup(addr)
        bench.log.info("scrub: slice write to %s word took the register, word %d corrected",
                       "the same" if target == addr else "another", addr)

    # Meet a slice write to the same word between its read and its RAM write
    met = 0
    for trial in range(40):
        bench.scrub_interval = 0
        await bench.idle(4)
        addr = bench.near_sweep(0)
        await fill(bench, addr)
        bench.flip(addr, lane_bits(bench, slice_lane(bench, 1), 1))
        bench.request(MAINT_WRITE, addr, bench.random_slice(), 0)
        bench.scrub_interval = 1
        await bench.step()
        grant = bench.cycle
        while bench.merge is not None:
            await bench.step(read=(addr + 1) % bench.depth if bench.random.random() < 0.5 else None)
        written = bench.cycle
        await bench.drain()
        await bench.idle(8)
        events = [cycle for cycle, event_addr, _ in bench.scrub_events if event_addr == addr]
        if any(grant + BANK_READ_LATENCY < cycle <= written + BANK_READ_LATENCY for cycle in events):
            met += 1
        bench.check_stored(addr)
        await bench.lookup(addr)
        if met >= 4:
            break
    assert met >= 4, f"scrub read met a slice write in only {met} trials"
    bench.log.info("scrub: read between a slice write's read and write %d times, word kept", met)

    # Defer a correction while another word is staged, then make it after the commit
    addr = bench.near_sweep(8)
    other = (addr + 3) % bench.depth
    await fill(bench, addr)
    bench.request(MAINT_STAGE, other, bench.random_slice(), 2)
    await bench.drain()
    bench.flip(addr, lane_bits(bench, slice_lane(bench, 1), 1))
    first, _ = await bench.wait_scrub(addr, limit)
    await bench.idle(3 * bench.depth)
    assert addr in bench.faults, "scrub wrote back while a word was staged"
    events = [cycle for cycle, event_addr, _ in bench.scrub_events if event_addr == addr]
    assert events == [first], f"scrub read {addr} again while staged: {events}"
    bench.check_stored(addr)
    await bench.step(commit=True)
    second, _ = await bench.wait_scrub(addr, limit)
    await bench.idle(4)
    assert addr not in bench.faults
    bench.check_stored(addr)
    bench.log.info("scrub: correction at %d found in cycle %d, held while staged, made in cycle %d",
                   addr, first, second)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_slice_traffic(dut):
    """Lookups on 83% of cycles against slice traffic, commits, injections and scrubbing"""
    bench = await start_bench(dut, seed=139, cycle_limit=60000)
    await bench.wait_init()
    bench.scrub_interval = 3
    bench.track_scrub = True
    cycles = 8000
    start_grants = bench.grants
    start_free = bench.free_cycles
    for index in range(cycles):
        # Offer slice traffic on a random half of cycles
        if not bench.maint_queue and bench.random.random() < 0.5:
            op = bench.random.choice([MAINT_READ, MAINT_READ, MAINT_WRITE, MAINT_WRITE, MAINT_STAGE])
            addr = bench.random.randrange(bench.depth)
            if op == MAINT_STAGE and bench.staged is not None and bench.random.random() < 0.5:
                addr = bench.staged[0]
            bench.request(op, addr, bench.random_slice() if op != MAINT_READ else 0,
                          bench.random.randrange(bench.slices))

        # Inject at a word no queued or staged request touches
        if bench.injection is None and bench.random.random() < 0.05:
            taken = {addr for _, addr, _, _, _ in bench.maint_queue}
            if bench.staged is not None:
                taken.add(bench.staged[0])
            addr = bench.random.randrange(bench.depth)
            if addr not in taken:
                bench.inject(addr, bench.random.randrange(len(bench.lanes)),
                             bench.random.choice((1, 2)))

        # Fill the slot, with the odd commit
        read = None
        commit = False
        if bench.random.random() < 0.83:
            if bench.can_commit() and bench.random.random() < 0.05:
                commit = True
            else:
                read = bench.random.randrange(bench.depth)
        await bench.step(read=read, commit=commit)
        if index % 2000 == 1999:
            bench.log.info("slice traffic: %d cycles, %d lookups, %d grants, %d injections, "
                           "%d scrub repairs", index + 1, bench.lookups, bench.grants - start_grants,
                           len(bench.inject_results), bench.scrub_repairs)

    # Commit what is staged, then let every request finish
    while bench.maint_queue or bench.merge or bench.staged is not None:
        await bench.step(commit=bench.can_commit())
    if bench.injection is not None:
        await bench.finish_injection()
    await bench.drain()
    grants = bench.grants - start_grants
    free = bench.free_cycles - start_free
    bench.log.info("slice traffic: %d grants in %d free cycles, %d slice writes, longest %d cycles "
                   "to the RAM", grants, free, len(bench.merge_writes), max(bench.merge_writes))
    # A stage holds the port's slice traffic until its commit, about 24 cycles at this commit rate
    assert grants > cycles // 40, "maintenance port starved"
    assert len(bench.inject_results) > 20, f"only {len(bench.inject_results)} injections done"

    # Every word and every slice still match the model
    bench.scrub_interval = 0
    for addr in range(bench.depth):
        await bench.step(read=addr)
        for index in range(bench.slices):
            bench.request(MAINT_READ, addr, 0, index)
    await bench.drain()
    for addr in range(bench.depth):
        bench.check_stored(addr)
    bench.log.info("slice traffic: %d words and their slices match the model", bench.depth)


@pytest.mark.parametrize("config", ["slices"])
def test_table_bank_slices(config, monkeypatch):
    monkeypatch.setenv("APL_BANK_CONFIG", config)
    apl_sim.run(
        "apl_table_bank_harness",
        "test_table_bank_slices",
        sources=["dv/tests/unit/bank/apl_table_bank_harness.sv"],
        parameters=CONFIGS[config],
        seed=101,
        name=f"bank_{config}",
    )
