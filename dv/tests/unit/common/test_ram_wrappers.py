"""RAM wrappers against a Python dictionary, with backdoor checks of the macro tiling."""

import random

import cocotb
from cocotb.triggers import FallingEdge

import prim_sim

FLOP_LIMIT = 4096
HALO_NM = 2000

# Macro name: depth, width, LEF outline in nm
SINGLE_PORT_MACROS = {
    "2048x39": (2048, 39, 20330, 166600),
    "256x256": (256, 256, 33250, 84000),
    "64x256": (64, 256, 33250, 46800),
    "256x32": (256, 32, 8360, 42000),
    "256x34": (256, 34, 8930, 42000),
    "128x64": (128, 64, 16720, 21600),
    "64x21": (64, 21, 5510, 11200),
    "64x25": (64, 25, 13110, 6000),
    "64x28": (64, 28, 14630, 6000),
}
REGISTER_FILE_MACROS = {
    "128x64": (128, 64, 8360, 33600),
    "64x64": (64, 64, 8360, 28000),
    "32x46": (32, 46, 6080, 16800),
}

# Same order as the instances of apl_ram_tb
SINGLE_PORT_CASES = [(64, 32), (4096, 39), (512, 200), (8192, 80), (300, 40)]
TWO_PORT_CASES = [(16, 32), (128, 64), (200, 100), (512, 72), (40, 138), (32, 138)]
CYCLES = 8000


def ceil_div(a, b):
    return -(-a // b)


def pick_macro(macros, depth, width):
    """Least area with a 2 um halo on every side, then fewest macros, then table order."""
    best = None
    for order, (name, (macro_depth, macro_width, x, y)) in enumerate(macros.items()):
        tiles = ceil_div(depth, macro_depth) * ceil_div(width, macro_width)
        cost = (tiles * (x + 2 * HALO_NM) * (y + 2 * HALO_NM), tiles, order)
        if best is None or cost < best[0]:
            best = (cost, name)
    return best[1]


class Layout:
    """Where an address lands: a flop array or a tile grid."""

    def __init__(self, ram, macros, depth, width):
        self.ram = ram
        self.depth = depth
        self.width = width
        self.flop = depth * width <= FLOP_LIMIT
        if self.flop:
            self.name = "flops"
            return
        self.name = pick_macro(macros, depth, width)
        self.macro_depth, self.macro_width = macros[self.name][:2]
        self.rows = ceil_div(depth, self.macro_depth)
        self.columns = ceil_div(width, self.macro_width)

    def describe(self):
        if self.flop:
            return f"{self.depth}x{self.width} in flops"
        return f"{self.depth}x{self.width} on {self.name}, grid of {self.rows} by {self.columns}"

    def words(self, address):
        """Storage words holding one address, with the bit offset of each slice."""
        if self.flop:
            return [(self.ram.gen_flop.mem[address], 0, self.width)]
        row, word = divmod(address, self.macro_depth)
        result = []
        for column in range(self.columns):
            tile = self.ram.gen_macro.gen_row[row].gen_column[column]
            macro = getattr(tile, f"gen_{self.name}").u_macro
            low = column * self.macro_width
            result.append((macro.mem[word], low, min(self.macro_width, self.width - low)))
        return result

    def peek(self, address):
        value = 0
        for word, low, bits in self.words(address):
            value |= (int(word.value) & ((1 << bits) - 1)) << low
        return value

    def poke(self, address, value):
        for word, low, bits in self.words(address):
            word.value = (value >> low) & ((1 << bits) - 1)


def address_pool(rng, layout, size=160):
    """Edges of the array and of every macro row, plus random addresses."""
    pool = {0, layout.depth - 1}
    if not layout.flop:
        for row in range(1, layout.rows):
            pool |= {row * layout.macro_depth - 1, row * layout.macro_depth}
    while len(pool) < min(size, layout.depth):
        pool.add(rng.randrange(layout.depth))
    return sorted(pool)


def check_backdoor(dut, layout, model, rng):
    """Compare storage with the model, then poke new values into a few words."""
    for address, value in model.items():
        assert layout.peek(address) == value, f"backdoor word {address:#x}"
    prim_sim.log(dut, f"backdoor matches {len(model)} written words")
    poked = rng.sample(sorted(model), min(8, len(model)))
    for address in poked:
        model[address] = rng.getrandbits(layout.width)
        layout.poke(address, model[address])
    return poked


@cocotb.test()
@cocotb.parametrize(case=range(len(SINGLE_PORT_CASES)))
async def ram_sp_random(dut, case):
    depth, width = SINGLE_PORT_CASES[case]
    rng = random.Random(depth * 1000 + width)
    ram = dut.gen_sp[case].u_ram
    assert len(ram.wdata) == width and 2 ** len(ram.addr) >= depth, "instance shape"
    layout = Layout(ram, SINGLE_PORT_MACROS, depth, width)
    pool = address_pool(rng, layout)
    prim_sim.log(dut, f"apl_ram_sp {layout.describe()}, {len(pool)} addresses in play")

    prim_sim.start_clock(dut)
    dut.sp_select.value = case
    dut.sp_en.value = 0
    dut.sp_we.value = 0
    model = {}
    expected = None
    reads = 0
    watchdog = prim_sim.Watchdog(CYCLES + 100)

    # Mix writes, reads and idle cycles
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        watchdog.tick()
        if expected is not None:
            assert int(dut.sp_rdata.value) == expected[1], f"read of {expected[0]:#x}"
            reads += 1
        expected = None
        choice = rng.random()
        address = rng.choice(pool)
        dut.sp_addr.value = address
        dut.sp_wdata.value = rng.getrandbits(width)
        if choice < 0.4:
            data = rng.getrandbits(width)
            dut.sp_en.value, dut.sp_we.value, dut.sp_wdata.value = 1, 1, data
            model[address] = data
        elif choice < 0.85:
            dut.sp_en.value, dut.sp_we.value = 1, 0
            if address in model:
                expected = (address, model[address])
        else:
            dut.sp_en.value, dut.sp_we.value = 0, rng.getrandbits(1)
        if (cycle + 1) % 2000 == 0:
            prim_sim.log(dut, f"{cycle + 1} cycles, {reads} reads checked")

    # Compare and load storage by backdoor
    await FallingEdge(dut.clk)
    if expected is not None:
        assert int(dut.sp_rdata.value) == expected[1]
    dut.sp_en.value = 0
    poked = check_backdoor(dut, layout, model, rng)
    for address in poked:
        dut.sp_en.value, dut.sp_we.value, dut.sp_addr.value = 1, 0, address
        await FallingEdge(dut.clk)
        dut.sp_en.value = 0
        assert int(dut.sp_rdata.value) == model[address], f"poked word {address:#x}"
    prim_sim.log(dut, f"done: {reads} reads checked, {len(poked)} poked words read back")


@cocotb.test()
@cocotb.parametrize(case=range(len(TWO_PORT_CASES)))
async def ram_1r1w_random(dut, case):
    depth, width = TWO_PORT_CASES[case]
    rng = random.Random(depth * 1000 + width + 1)
    ram = dut.gen_tp[case].u_ram
    assert len(ram.wdata) == width and 2 ** len(ram.waddr) >= depth, "instance shape"
    layout = Layout(ram, REGISTER_FILE_MACROS, depth, width)
    pool = address_pool(rng, layout)
    prim_sim.log(dut, f"apl_ram_1r1w {layout.describe()}, {len(pool)} addresses in play")

    prim_sim.start_clock(dut)
    dut.tp_select.value = case
    dut.tp_we.value = 0
    dut.tp_re.value = 0
    model = {}
    expected = None
    reads = 0
    watchdog = prim_sim.Watchdog(CYCLES + 100)

    # Write and read independently each cycle
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        watchdog.tick()
        if expected is not None:
            assert int(dut.tp_rdata.value) == expected[1], f"read of {expected[0]:#x}"
            reads += 1
        expected = None
        write = rng.random() < 0.5
        read = rng.random() < 0.6
        waddr = rng.choice(pool)
        raddr = rng.choice(pool)
        data = rng.getrandbits(width)
        dut.tp_we.value, dut.tp_waddr.value, dut.tp_wdata.value = int(write), waddr, data
        dut.tp_re.value, dut.tp_raddr.value = int(read), raddr
        # A read of the word written in the same cycle is undefined
        if read and raddr in model and not (write and raddr == waddr):
            expected = (raddr, model[raddr])
        if write:
            model[waddr] = data
        if (cycle + 1) % 2000 == 0:
            prim_sim.log(dut, f"{cycle + 1} cycles, {reads} reads checked")

    # Compare and load storage by backdoor
    await FallingEdge(dut.clk)
    if expected is not None:
        assert int(dut.tp_rdata.value) == expected[1]
    dut.tp_we.value = 0
    dut.tp_re.value = 0
    poked = check_backdoor(dut, layout, model, rng)
    for address in poked:
        dut.tp_re.value, dut.tp_raddr.value = 1, address
        await FallingEdge(dut.clk)
        dut.tp_re.value = 0
        assert int(dut.tp_rdata.value) == model[address], f"poked word {address:#x}"
    prim_sim.log(dut, f"done: {reads} reads checked, {len(poked)} poked words read back")


def test_ram_wrappers():
    prim_sim.run(
        toplevel="apl_ram_tb",
        sources=[
            *prim_sim.rtl("apl_macro_pkg", "apl_ram_sp", "apl_ram_1r1w"),
            *prim_sim.MACROS,
            prim_sim.TEST_DIR / "apl_ram_tb.sv",
        ],
        test_module="test_ram_wrappers",
        name="ram",
    )
