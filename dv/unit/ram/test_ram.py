"""Single-port and 1R1W RAM wrappers: data, parity and read-during-write."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

WIDTH = 13
DEPTH = 40
MASK = (1 << WIDTH) - 1


def parity(value):
    return bin(value).count("1") & 1


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    for name in ("sp_read_enable", "sp_write_enable", "sp_address", "sp_write_data",
                 "dp_write_enable", "dp_write_address", "dp_write_data",
                 "dp_read_enable", "dp_read_address"):
        getattr(dut, name).value = 0
    await Timer(25, unit="ns")
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


class SinglePort:
    """Drives u_ram_sp and checks each read one cycle later."""

    def __init__(self, dut):
        self.dut = dut
        self.model = {}
        self.expect = None

    async def cycle(self, read=None, write=None):
        dut = self.dut
        dut.sp_read_enable.value = int(read is not None)
        dut.sp_write_enable.value = int(write is not None)
        if write is not None:
            dut.sp_address.value = write[0]
            dut.sp_write_data.value = write[1]
        elif read is not None:
            dut.sp_address.value = read
        await FallingEdge(dut.clk)
        error = int(dut.sp_parity_error.value)
        if read is not None and write is None:
            want = self.model[read]
            got = int(dut.sp_read_data.value)
            assert got == want[0], f"sp read {read}: {got:#x}, want {want[0]:#x}"
            assert error == want[1], f"sp read {read}: parity_error {error}, want {want[1]}"
        else:
            assert error == 0, "sp parity_error without a read"
        if write is not None:
            self.model[write[0]] = (write[1], 0)


class OneReadOneWrite:
    """Drives u_ram_1r1w and checks each read one cycle later."""

    def __init__(self, dut):
        self.dut = dut
        self.model = {}

    async def cycle(self, read=None, write=None):
        dut = self.dut
        dut.dp_read_enable.value = int(read is not None)
        dut.dp_write_enable.value = int(write is not None)
        if read is not None:
            dut.dp_read_address.value = read
        if write is not None:
            dut.dp_write_address.value = write[0]
            dut.dp_write_data.value = write[1]
        # The read sees the model before this cycle's write: old data
        want = self.model.get(read) if read is not None else None
        await FallingEdge(dut.clk)
        error = int(dut.dp_parity_error.value)
        if read is not None:
            got = int(dut.dp_read_data.value)
            assert got == want[0], f"1r1w read {read}: {got:#x}, want {want[0]:#x}"
            assert error == want[1], f"1r1w read {read}: parity_error {error}, want {want[1]}"
        else:
            assert error == 0, "1r1w parity_error without a read"
        if write is not None:
            self.model[write[0]] = (write[1], 0)


async def fill(port):
    for address in range(DEPTH):
        await port.cycle(write=(address, random.getrandbits(WIDTH)))


def check_stored_parity(memory, model):
    for address, (data, _) in model.items():
        word = int(memory[address].value)
        assert word & MASK == data, f"mem[{address}] holds {word:#x}"
        assert word >> WIDTH == parity(data), f"mem[{address}] parity bit"


async def flip_and_read(port, memory, address, bit):
    """Flip one stored bit by hierarchical deposit, then read the word back."""
    word = int(memory[address].value)
    memory[address].value = word ^ (1 << bit)
    await Timer(1, unit="ns")
    assert int(memory[address].value) == word ^ (1 << bit), "deposit did not land"
    data, _ = port.model[address]
    if bit < WIDTH:
        data ^= 1 << bit
    port.model[address] = (data, 1)
    await port.cycle(read=address)


@cocotb.test()
async def test_sp_random(dut):
    """Single port: random reads and writes, write priority on collisions."""
    await start(dut)
    random.seed(10)
    port = SinglePort(dut)
    await fill(port)
    check_stored_parity(dut.u_ram_sp.mem, port.model)
    for _ in range(3000):
        op = random.random()
        address = random.randrange(DEPTH)
        data = random.getrandbits(WIDTH)
        if op < 0.4:
            await port.cycle(read=address)
        elif op < 0.7:
            await port.cycle(write=(address, data))
        elif op < 0.85:
            await port.cycle(read=random.randrange(DEPTH), write=(address, data))
        else:
            await port.cycle()
    check_stored_parity(dut.u_ram_sp.mem, port.model)


@cocotb.test()
async def test_1r1w_random(dut):
    """1R1W: concurrent random traffic, a third of the reads on the written address."""
    await start(dut)
    random.seed(11)
    port = OneReadOneWrite(dut)
    await fill(port)
    check_stored_parity(dut.u_ram_1r1w.mem, port.model)
    collisions = 0
    for _ in range(3000):
        write = (random.randrange(DEPTH), random.getrandbits(WIDTH)) if random.random() < 0.6 else None
        read = random.randrange(DEPTH) if random.random() < 0.6 else None
        if read is not None and write is not None and random.random() < 0.33:
            read = write[0]
        if read is not None and write is not None and read == write[0]:
            collisions += 1
        await port.cycle(read=read, write=write)
    assert collisions > 100
    check_stored_parity(dut.u_ram_1r1w.mem, port.model)


@cocotb.test()
async def test_1r1w_read_during_write(dut):
    """1R1W: a read of the address written in the same cycle returns the old word."""
    await start(dut)
    port = OneReadOneWrite(dut)
    await fill(port)
    for address in (0, 7, DEPTH - 1):
        old = port.model[address][0]
        new = old ^ MASK
        await port.cycle(read=address, write=(address, new))
        assert int(dut.dp_read_data.value) == old
        await port.cycle(read=address)
        assert int(dut.dp_read_data.value) == new


@cocotb.test()
async def test_parity_error(dut):
    """One flipped bit in mem, data or parity, is reported on the read of that word only."""
    await start(dut)
    random.seed(12)
    ports = ((SinglePort(dut), dut.u_ram_sp.mem), (OneReadOneWrite(dut), dut.u_ram_1r1w.mem))
    for port, memory in ports:
        await fill(port)
        for bit in list(range(WIDTH + 1)) + [random.randrange(WIDTH + 1) for _ in range(10)]:
            address = random.randrange(DEPTH)
            await flip_and_read(port, memory, address, bit)
            # Data still flipped and flagged on a second read; neighbours clean
            await port.cycle(read=address)
            await port.cycle(read=(address + 1) % DEPTH)
            # A write repairs the word
            await port.cycle(write=(address, random.getrandbits(WIDTH)))
            await port.cycle(read=address)
        # The error is a one-cycle pulse aligned with the read data
        address = random.randrange(DEPTH)
        await flip_and_read(port, memory, address, 0)
        await port.cycle()


@cocotb.test()
async def test_reset_clears_read(dut):
    """A reset between the read and its data suppresses the parity error."""
    await start(dut)
    port = OneReadOneWrite(dut)
    await fill(port)
    memory = dut.u_ram_1r1w.mem
    memory[3].value = int(memory[3].value) ^ 1
    dut.dp_read_enable.value = 1
    dut.dp_read_address.value = 3
    await FallingEdge(dut.clk)
    assert int(dut.dp_parity_error.value) == 1
    dut.dp_read_enable.value = 0
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    assert int(dut.dp_parity_error.value) == 0
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.dp_parity_error.value) == 0
