"""Command and completion window tests"""

import itertools

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly
from cocotbext.axi import AxiBurstType

import apl_sim
from ctrl_bench import (
    COMMAND_QUEUE_DEPTH,
    COMPLETION_BYTES,
    CPL_WINDOW,
    DESCRIPTOR_BYTES,
    ENGINE_DISPATCHER,
    ENGINE_NAMES,
    HEADER,
    OPCODES,
    PARAMS,
    STATUS_BAD_COMMAND,
    STATUS_OK,
    CtrlBench,
    descriptor,
    expected_dispatch,
    unpack_completion,
)
from ctrl_sources import SOURCES

RESP_OKAY = 0
RESP_SLVERR = 2
NOP = OPCODES["NOP"]


def tagged_nop(rng):
    """A NOP with random payload bytes, so every byte of the path is checked"""
    data = bytearray(rng.randbytes(DESCRIPTOR_BYTES))
    data[0] = NOP
    return bytes(data)


def stamped(data, seq):
    return data[:2] + seq.to_bytes(2, "little") + data[4:]


async def started(dut, seed, init_cycles=10):
    bench = CtrlBench(dut, seed)
    await bench.start()
    await bench.reset()
    await bench.init(init_cycles)
    return bench


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_descriptor_bursts(dut):
    """Descriptors in one burst, split bursts, partial strobes and several per burst"""
    bench = await started(dut, 21)
    rng = bench.rng
    route = bench.engines[0]
    expected = []
    seq = 0

    # Route every descriptor to the route stand-in, which records the bytes it gets
    def route_insert(rng):
        data = bytearray(rng.randbytes(DESCRIPTOR_BYTES))
        data[0] = OPCODES["ROUTE_INSERT"]
        data[16:18] = (rng.randrange(PARAMS["vrf_count"])).to_bytes(2, "little")
        data[18] = 0
        data[19] = rng.randrange(33)
        data[20:22] = rng.randrange(PARAMS["next_hop_depth"]).to_bytes(2, "little")
        data[22] = 0
        return bytes(data)

    bench.log.info("one burst per descriptor")
    for _ in range(4):
        data = route_insert(rng)
        await bench.push(data)
        expected.append(stamped(data, seq))
        seq += 1

    bench.log.info("split bursts, written out of order, the pushing beat last")
    for _ in range(4):
        data = route_insert(rng)
        cuts = sorted(rng.sample(range(8, DESCRIPTOR_BYTES - 8, 8), 3))
        pieces = list(zip([0] + cuts, cuts + [DESCRIPTOR_BYTES - 8]))
        rng.shuffle(pieces)
        for start, end in pieces + [(DESCRIPTOR_BYTES - 8, DESCRIPTOR_BYTES)]:
            response = await bench.axi.write(start, data[start:end])
            assert int(response.resp) == RESP_OKAY
        expected.append(stamped(data, seq))
        seq += 1

    bench.log.info("unaligned partial writes, unwritten bytes read as zero")
    data = bytearray(DESCRIPTOR_BYTES)
    data[0] = OPCODES["ROUTE_INSERT"]
    data[19] = 24
    data[33:38] = bytes([0x11, 0x22, 0x33, 0x44, 0x55])
    for start, end in ((0, 1), (19, 20), (33, 38)):
        response = await bench.axi.write(start, bytes(data[start:end]))
        assert int(response.resp) == RESP_OKAY
    await bench.axi.write(DESCRIPTOR_BYTES - 8, bytes(8))
    expected.append(stamped(bytes(data), seq))
    seq += 1

    bench.log.info("one burst pushing three descriptors, software seq ignored")
    batch = [route_insert(rng) for _ in range(3)]
    response = await bench.axi.write(0x1000, b"".join(batch))
    assert int(response.resp) == RESP_OKAY
    for data in batch:
        expected.append(stamped(data, seq))
        seq += 1

    await bench.until(lambda: len(route.granted) == len(expected), what="route commits")
    got = [data for _, data in route.received]
    for index, (want, have) in enumerate(zip(expected, got)):
        assert have == want, f"descriptor {index} reached the engine as {have.hex()}, wrote {want.hex()}"
    assert [s for s, _ in route.received] == list(range(seq)), "sequence numbers not in push order"

    # Read the completions with the read data channel stalling at random
    bench.axi.read_if.r_channel.set_pause_generator(
        itertools.cycle([rng.random() < 0.4 for _ in range(97)]))
    records = await bench.read_completions(seq)
    bench.axi.read_if.r_channel.clear_pause_generator()
    assert [r["seq"] for r in records] == list(range(seq))
    assert all(r["opcode"] == OPCODES["ROUTE_INSERT"] and r["status"] == STATUS_OK for r in records)
    assert await bench.reg_read(HEADER["APL_CMD_NEXT_SEQ"]) == seq
    assert await bench.reg_read(HEADER["APL_CPL_NEXT_SEQ"]) == seq
    bench.log.info(f"{seq} descriptors reached the route stand-in byte for byte, completions in order")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_bad_bursts(dut):
    """Wrong sizes and burst types, the wrong window, and reads of an empty queue"""
    bench = await started(dut, 22)

    bench.log.info("4-byte beats and FIXED bursts are refused without effect")
    data = descriptor(NOP)
    response = await bench.axi.write(0, data, size=2)
    assert int(response.resp) == RESP_SLVERR, "size 2 burst accepted"
    response = await bench.axi.write(DESCRIPTOR_BYTES - 8, data[-8:], burst=AxiBurstType.FIXED)
    assert int(response.resp) == RESP_SLVERR, "FIXED burst accepted"
    response = await bench.axi.write(DESCRIPTOR_BYTES - 16, data[-16:], burst=AxiBurstType.WRAP)
    assert int(response.resp) == RESP_SLVERR, "WRAP burst accepted"
    assert await bench.reg_read(HEADER["APL_CMD_NEXT_SEQ"]) == 0, "a refused burst pushed"

    bench.log.info("writes to the completion window are ignored with SLVERR")
    response = await bench.axi.write(CPL_WINDOW + 0x78, bytes(8))
    assert int(response.resp) == RESP_SLVERR
    assert await bench.reg_read(HEADER["APL_CMD_NEXT_SEQ"]) == 0

    bench.log.info("reads of the command window return zero with SLVERR")
    response = await bench.axi.read(0x40, 32)
    assert int(response.resp) == RESP_SLVERR and response.data == bytes(32)

    bench.log.info("reads of an empty completion queue return zero with SLVERR and pop nothing")
    for offset in (0, 8, 0x18):
        response = await bench.axi.read(CPL_WINDOW + offset, 8)
        assert int(response.resp) == RESP_SLVERR and response.data == bytes(8)
    response = await bench.axi.read(CPL_WINDOW, 8, size=2)
    assert int(response.resp) == RESP_SLVERR

    bench.log.info("a refused read of a full queue pops nothing")
    await bench.push(descriptor(NOP))
    await bench.until(lambda: bench.completion_count() == 1, what="NOP completion")
    response = await bench.axi.read(CPL_WINDOW, COMPLETION_BYTES, size=2)
    assert int(response.resp) == RESP_SLVERR
    assert await bench.reg_read(HEADER["APL_CPL_COUNT"]) == 1

    bench.log.info("a 16-beat read returns four records and pops each after its last beat")
    for _ in range(3):
        await bench.push(descriptor(NOP))
    await bench.until(lambda: bench.completion_count() == 4, what="completions")
    response = await bench.axi.read(CPL_WINDOW, 4 * COMPLETION_BYTES)
    assert int(response.resp) == RESP_OKAY
    records = [unpack_completion(response.data[32 * i : 32 * i + 32]) for i in range(4)]
    assert [r["seq"] for r in records] == [0, 1, 2, 3]
    assert await bench.reg_read(HEADER["APL_CPL_COUNT"]) == 0

    bench.log.info("a record read beat by beat pops only at offset 0x18")
    await bench.push(descriptor(NOP))
    await bench.until(lambda: bench.completion_count() == 1, what="completion")
    for offset in (0x10, 0x00, 0x08):
        response = await bench.axi.read(CPL_WINDOW + offset, 8)
        assert int(response.resp) == RESP_OKAY
        assert await bench.reg_read(HEADER["APL_CPL_COUNT"]) == 1, "popped before offset 0x18"
    head = int.from_bytes((await bench.axi.read(CPL_WINDOW, 8)).data, "little")
    assert head & 0xFFFF == 4
    response = await bench.axi.read(CPL_WINDOW + 0x18, 8)
    assert int(response.resp) == RESP_OKAY
    assert await bench.reg_read(HEADER["APL_CPL_COUNT"]) == 0


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_queue_full(dut):
    """A full command queue holds the pushing beat while reads go on"""
    bench = CtrlBench(dut, 23)
    await bench.start()
    await bench.reset()

    bench.log.info(f"fill the queue with {COMMAND_QUEUE_DEPTH} descriptors before init is done")
    for _ in range(COMMAND_QUEUE_DEPTH):
        await bench.push(descriptor(NOP))
    assert await bench.reg_read(HEADER["APL_CMD_SPACE"]) == 0

    bench.log.info("the next push waits on its last beat")
    waits_before = bench.wait_cycles
    pending = cocotb.start_soon(bench.push(descriptor(NOP)))
    await bench.run(100)
    assert not pending.done(), "a push into a full queue completed"
    assert bench.wait_cycles - waits_before >= 60, "wready was not held low on the pushing beat"
    assert int(dut.s_axi_wvalid.value) and not int(dut.s_axi_wready.value)

    bench.log.info("reads of registers and of the completion window go on meanwhile")
    assert await bench.reg_read(HEADER["APL_CMD_SPACE"]) == 0
    response = await bench.axi.read(CPL_WINDOW, 8)
    assert int(response.resp) == RESP_SLVERR

    bench.log.info("init lets the dispatcher drain the queue, and the push completes")
    await bench.init(1)
    await pending
    total = COMMAND_QUEUE_DEPTH + 1
    await bench.until(lambda: bench.completion_count() == total, what="completions")
    records = await bench.read_completions(total)
    assert [r["seq"] for r in records] == list(range(total))
    bench.log.info(f"wready low for {bench.wait_cycles - waits_before} cycles while the queue was full")


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_dispatch_and_checks(dut):
    """Random descriptors go to their engine or complete here as the field rules say"""
    bench = await started(dut, 24)
    rng = bench.rng
    for engine in bench.engines:
        engine.ready_rate = 0.5
        engine.delay = lambda seq: rng.randrange(0, 12)

    opcodes = sorted(OPCODES.values()) + [0x02, 0x13, 0x26, 0x35, 0x43, 0xFF]
    sent = []
    records = []
    total = 300

    # Read completions while pushing, or a full completion queue would stop the commands
    async def reader():
        while len(records) < total:
            count = await bench.until(bench.completion_count, what="completion")
            records.extend(await bench.read_completions(count))

    reading = cocotb.start_soon(reader())
    for seq in range(total):
        data = bytearray(rng.randbytes(DESCRIPTOR_BYTES))
        data[0] = rng.choice(opcodes)
        data[16:24] = random_fields(rng, data[0])
        if data[0] == OPCODES["GROUP_CREATE"] and rng.random() < 0.7:
            for i in range(48):
                member = rng.randrange(PARAMS["next_hop_depth"] + (2 if rng.random() < 0.02 else 0))
                data[32 + 2 * i : 34 + 2 * i] = member.to_bytes(2, "little")
        sent.append(bytes(data))
        await bench.push(bytes(data))
        if seq % 100 == 99:
            bench.log.info(f"pushed {seq + 1} random descriptors")

    await reading

    counts = {name: 0 for name in ("dispatcher", *ENGINE_NAMES.values())}
    received = {engine.name: dict(engine.received) for engine in bench.engines}
    for seq, (data, record) in enumerate(zip(sent, records)):
        engine, bad = expected_dispatch(data)
        assert record["seq"] == seq and record["opcode"] == data[0], f"record {record} for command {seq}"
        if bad or engine == ENGINE_DISPATCHER:
            want = STATUS_BAD_COMMAND if bad else STATUS_OK
            assert record["status"] == want, f"command {seq} opcode {data[0]:#x}: status {record['status']}"
            assert all(seq not in r for r in received.values()), f"command {seq} reached an engine"
            counts["dispatcher"] += 1
        else:
            assert seq in received[ENGINE_NAMES[engine]], f"command {seq} missed engine {engine}"
            assert record["status"] == STATUS_OK
            counts[ENGINE_NAMES[engine]] += 1
        assert record["ecc"] == 0 and record["reserved"] == 0 and record["data"] == 0
    bench.log.info(f"{len(sent)} commands routed as the model says: {counts}")


def random_fields(rng, opcode):
    """Bytes 16 to 23 near the limits of the field rules"""
    p = PARAMS

    def near(limit, width):
        value = rng.choice([0, limit - 1, limit, limit + 1, rng.randrange(1 << width)])
        return min(max(value, 0), (1 << width) - 1)

    fields = bytearray(rng.randbytes(8))
    if rng.random() < 0.5:
        return fields
    ops = OPCODES
    if opcode in (ops["ROUTE_INSERT"], ops["ROUTE_REPLACE"], ops["ROUTE_DELETE"]):
        fields[0:2] = near(p["vrf_count"], 16).to_bytes(2, "little")
        fields[2] = rng.choice([0, 1, 2, 3])
        fields[3] = rng.choice([0, 32, 33, 64, 128, 129])
        kind = rng.choice([0, 1, 2, 3])
        limit = p["ecmp_groups"] if kind & 1 else p["next_hop_depth"]
        fields[4:6] = near(limit, 16).to_bytes(2, "little")
        fields[6] = kind
    elif opcode == ops["NEXT_HOP_WRITE"]:
        fields[0:2] = near(p["next_hop_depth"], 16).to_bytes(2, "little")
        fields[3] = rng.choice([0, 2, 3])
    elif opcode in (ops["GROUP_CREATE"], ops["GROUP_DELETE"], ops["MEMBER_ADD"], ops["MEMBER_REMOVE"]):
        fields[0:2] = near(p["ecmp_groups"], 16).to_bytes(2, "little")
        fields[2] = rng.choice([0, 1])
        fields[3] = rng.choice([0, 1, 48, 49])
        fields[4:6] = near(p["next_hop_depth"], 16).to_bytes(2, "little")
    elif opcode == ops["MEMBER_SWAP"]:
        fields[0:2] = near(p["ecmp_groups"], 16).to_bytes(2, "little")
        fields[4:6] = near(p["next_hop_depth"], 16).to_bytes(2, "little")
        fields[6:8] = near(p["next_hop_depth"], 16).to_bytes(2, "little")
    elif opcode in (ops["RULE_INSERT"], ops["RULE_DELETE"]):
        fields[0:2] = near(p["acl_rules"], 16).to_bytes(2, "little")
        fields[4] = rng.choice([0, 1, 2, 3, 4])
        fields[6:8] = near(p["next_hop_depth"], 16).to_bytes(2, "little")
    elif opcode in (ops["GROUP_PATTERN"], ops["RANGE_WRITE"], ops["RANGE_SWAP"]):
        fields[0] = rng.choice([0, 1, 2, p["acl_groups"] - 1, p["acl_groups"]])
        fields[1] = rng.choice([0, 63, 64])
    elif opcode in (ops["AUDIT_READ"], ops["AUDIT_WRITE"], ops["AUDIT_REPAIR"]):
        fields[0] = rng.choice(list(range(44)) + [44, 62, 63, 64, 200])
        fields[1] = rng.choice([0, 1, 4, 5, 20, 21])
        fields[4:8] = rng.choice([0, 1, 7, 8, 63, 64, 255, 256, 1023, 1024]).to_bytes(4, "little")
    return fields


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_dispatch_behind_held_engine(dut):
    """Two descriptors wait behind a route command that its engine holds off, and all keep their slots"""
    bench = await started(dut, 27)
    rng = bench.rng
    route, ecmp, acl = bench.engines
    route.ready_rate = 0.0

    # One valid command for each engine, with random bytes elsewhere
    commands = []
    for opcode, fields in (
        (
            "ROUTE_INSERT",
            [(16, 2, rng.randrange(PARAMS["vrf_count"])), (18, 1, 0), (19, 1, 24), (20, 2, rng.randrange(256)), (22, 1, 0)],
        ),
        ("NEXT_HOP_WRITE", [(16, 2, rng.randrange(PARAMS["next_hop_depth"])), (19, 1, 1)]),
        ("RULE_DELETE", [(16, 2, rng.randrange(PARAMS["acl_rules"]))]),
    ):
        data = bytearray(rng.randbytes(DESCRIPTOR_BYTES))
        data[0] = OPCODES[opcode]
        for offset, size, value in fields:
            data[offset : offset + size] = value.to_bytes(size, "little")
        assert not expected_dispatch(bytes(data))[1], f"{opcode} descriptor would be refused"
        commands.append(bytes(data))

    async def check_space(queued, what):
        space = await bench.reg_read(HEADER["APL_CMD_SPACE"])
        count = int(dut.u_control.command_count.value)
        assert (space, count) == (COMMAND_QUEUE_DEPTH - queued, queued), f"{what}: CMD_SPACE {space}, count {count}"

    # Queue the commands while the route stand-in holds its ready low
    bench.log.info("push a route, a next-hop and a rule command with the route engine not ready")
    for queued, data in enumerate(commands, start=1):
        await bench.push(data)
        await bench.run(10)
        await check_space(queued, f"after push {queued}")
    await bench.until(lambda: bench.get_bit(dut.command_valid, 0), what="route command offered")
    await bench.run(50)
    await check_space(len(commands), "while the route command is held")
    assert not (route.received or ecmp.received or acl.received), "a command passed the held route command"
    assert not await bench.reg_read(HEADER["APL_STATUS"]) & 2, "IDLE while commands wait"

    # Release the route engine and trace the count cycle by cycle
    trace = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            taken = int(dut.command_valid.value) & int(dut.command_ready.value)
            trace.append((int(dut.u_control.command_count.value), bin(taken).count("1")))

    watcher = cocotb.start_soon(watch())
    bench.log.info("release the route engine")
    route.ready_rate = 1.0
    await bench.until(lambda: len(acl.received) == 1, what="rule command dispatched")
    await bench.run(4)
    watcher.cancel()
    for cycle, (count, _) in enumerate(trace):
        dispatched = sum(taken for _, taken in trace[: max(cycle - 1, 0)])
        assert count == len(commands) - dispatched, f"count {count} in cycle {cycle} after release, {trace}"
    assert trace[-1][0] == 0

    # Check the bytes each engine got
    for seq, (engine, data) in enumerate(zip((route, ecmp, acl), commands)):
        assert engine.received == [(seq, stamped(data, seq))], f"{engine.name} stand-in got {engine.received}"
    await check_space(0, "after dispatch")
    await bench.until(lambda: bench.completion_count() == len(commands), what="completions")
    records = await bench.read_completions(len(commands))
    assert [r["seq"] for r in records] == [0, 1, 2] and all(r["status"] == STATUS_OK for r in records)
    bench.log.info("each engine got its descriptor byte for byte, and the held commands kept their slots")

    # Time a command pushed into the empty queue
    await bench.push(commands[1])
    await bench.until(lambda: len(ecmp.accepted) == 2, what="next-hop command accepted")
    delay = ecmp.accepted[-1] - bench.events["w"][-1]
    assert delay == 4, f"command accepted {delay} cycles after its pushing beat"
    assert ecmp.received[-1] == (3, stamped(commands[1], 3))
    bench.log.info(f"a command pushed into the empty queue was accepted {delay} cycles after its pushing beat")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_absent_engines(dut):
    """Commands of an absent engine complete with BAD_COMMAND, in a build with ECMP and ACL left out"""
    bench = await started(dut, 25)

    commands = [
        descriptor(OPCODES["ROUTE_DELETE"]),
        descriptor(OPCODES["NEXT_HOP_WRITE"]),
        descriptor(OPCODES["RULE_DELETE"]),
        descriptor(OPCODES["AUDIT_READ"], [(16, 1, 22)]),
        descriptor(OPCODES["AUDIT_READ"], [(16, 1, 23)]),
        descriptor(OPCODES["AUDIT_READ"], [(16, 1, 0)]),
        descriptor(OPCODES["FENCE"]),
    ]
    for data in commands:
        await bench.push(data)
    await bench.until(lambda: bench.completion_count() == len(commands), what="done")
    records = await bench.read_completions(len(commands))
    statuses = [r["status"] for r in records]
    ok, bad = STATUS_OK, STATUS_BAD_COMMAND
    assert statuses == [ok, bad, bad, bad, bad, ok, ok], f"statuses {statuses}"
    assert [seq for seq, _ in bench.engines[0].received] == [0, 5]
    assert not bench.engines[1].received and not bench.engines[2].received
    bench.log.info("ECMP and ACL commands completed as BAD_COMMAND with those engines absent")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_reset_and_first_cycle(dut):
    """Reset in mid-traffic, then an AXI4 write and reads in the first cycle after reset"""
    bench = await started(dut, 26)
    route = bench.engines[0]
    route.delay = lambda seq: 400

    bench.log.info("reset with descriptors, completions and a half-written descriptor in flight")
    for _ in range(6):
        await bench.push(descriptor(OPCODES["ROUTE_DELETE"]))
    for _ in range(3):
        await bench.push(descriptor(NOP))
    await bench.axi.write(0, bytes(range(64)))
    await bench.run(30)
    assert int(dut.u_control.completion_count.value) < 9
    # The reset discards this write along with the master's own state
    cocotb.start_soon(bench.axi.write(0x200, bytes(DESCRIPTOR_BYTES)))
    await bench.run(3)
    await bench.reset(4)

    bench.log.info("offer an AXI4 write, an AXI4 read and an AXI4-Lite read in cycle 0")
    write = cocotb.start_soon(bench.axi.write(0x78, descriptor(NOP)[-8:]))
    read = cocotb.start_soon(bench.axi.read(CPL_WINDOW, 8))
    lite = cocotb.start_soon(bench.reg_read(HEADER["APL_ID"]))
    response = await write
    assert int(response.resp) == RESP_OKAY
    assert bench.events["aw"][-1] == bench.cycle0, f"AW taken in bench cycle {bench.events['aw'][-1]}"
    assert bench.events["w"][-1] == bench.cycle0 + 1
    assert bench.events["ar"][-1] == bench.cycle0
    assert bench.events["axil_ar"][-1] == bench.cycle0
    assert await lite == HEADER["APL_ID_VALUE"]
    assert int((await read).resp) == RESP_SLVERR

    bench.log.info("queues and sequence numbers restart at zero")
    assert await bench.reg_read(HEADER["APL_CMD_NEXT_SEQ"]) == 1
    assert await bench.reg_read(HEADER["APL_CPL_COUNT"]) == 0
    await bench.init(5)
    await bench.until(lambda: bench.completion_count() == 1, what="completion")
    records = await bench.read_completions(1)
    assert records[0]["seq"] == 0 and records[0]["opcode"] == NOP
    bench.log.info("the half-written descriptor was discarded and the first push got seq 0")


FULL_BUILD_TESTS = [
    "test_descriptor_bursts",
    "test_bad_bursts",
    "test_queue_full",
    "test_dispatch_and_checks",
    "test_dispatch_behind_held_engine",
    "test_reset_and_first_cycle",
]


@pytest.mark.parametrize("build", ["small", "default"])
def test_ctrl_command(build, monkeypatch):
    monkeypatch.setenv("APL_BUILD", build)
    apl_sim.run(
        "apl_control_tb",
        "test_ctrl_command",
        build=build,
        sources=SOURCES,
        seed=20,
        name=f"ctrl_command_{build}",
        testcase=FULL_BUILD_TESTS,
    )


def test_ctrl_absent_engines(monkeypatch):
    monkeypatch.setenv("APL_BUILD", "small")
    apl_sim.run(
        "apl_control_tb",
        "test_ctrl_command",
        build="small",
        sources=SOURCES,
        parameters={"ENGINES_PRESENT": "4'b0011"},
        seed=20,
        name="ctrl_command_absent_engines",
        testcase=["test_absent_engines"],
    )
