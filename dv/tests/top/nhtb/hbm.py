"""Memory model of the two row read ports: one 64-byte sector per read.

The ports themselves are nh_tb_read_port in the bench top. Python sees each
accepted read once, decides its data, response and latency, and hands it back.
"""

from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge

SLVERR = 2
DECERR = 3

ADDR_W = 48
ID_W = 16
CHANCE_ONE = 1 << 16


@dataclass
class Read:
    """One accepted read, with accepted the bench's cycle count just after its AR handshake.

    Once its response is first on R it gets the attribute offered, that
    cycle, and once taken the attribute answered, the count just after the
    R handshake.
    """
    port: int
    rid: int
    address: int
    accepted: int
    due: int
    resp: int = 0
    data: int = 0


def held_number(signal, shift=0):
    """The 32-bit number held in a bench input from an earlier test, or 0.

    An input that no test has driven yet reads as z in a four-state simulator,
    so it is driven to 0 here.
    """
    value = signal.value
    if value.is_resolvable:
        return (int(value) >> shift) & 0xFFFF_FFFF
    signal.value = 0
    return 0


def chance(probability):
    return max(0, min(CHANCE_ONE, round(probability * CHANCE_ONE)))


class HbmPort:
    def __init__(self, dut, number):
        prefix = f"rd{number}"
        self.number = number
        self.name = f"m_{prefix}"
        self.accept = getattr(dut, f"{prefix}_accept")
        self.answer = getattr(dut, f"{prefix}_answer")
        self.ready_chance = getattr(dut, f"{prefix}_ready_chance")
        self.valid_chance = getattr(dut, f"{prefix}_valid_chance")
        self.block = getattr(dut, f"{prefix}_block")
        self.block_at = getattr(dut, f"{prefix}_block_at")
        self.hold = getattr(dut, f"{prefix}_hold")
        self.hold_from = getattr(dut, f"{prefix}_hold_from")
        self.hold_cycles = getattr(dut, f"{prefix}_hold_cycles")
        self.in_order = getattr(dut, f"{prefix}_in_order")
        self.outstanding = getattr(dut, f"{prefix}_outstanding")
        self.taken = getattr(dut, f"{prefix}_taken")
        self.offered = getattr(dut, f"{prefix}_offered")
        self.stray = getattr(dut, f"{prefix}_stray")
        # Answered reads by ID, until their response is taken
        self.reads = {}
        # The accepted count restarts at each reset, the answer number runs on
        self.accepted = 0
        self.answered = held_number(self.answer)
        self.strays_posted = held_number(self.stray)
        # Stray responses by ID, until taken
        self.strays = {}
        self.block.value = 0
        self.hold.value = 0


class Hbm:
    """Variable latency, reordering across IDs, error and dropped responses, and AR blocking.

    Each accepted read is answered once, after its latency, unless its sector
    is set to be dropped. A reset discards every pending response.
    """

    def __init__(self, env, dut):
        self.env = env
        self.rng = env.rng
        self.ports = [HbmPort(dut, 0), HbmPort(dut, 1)]
        self.min_latency = 20
        self.max_latency = 120
        self.fixed_latency = None
        # sector number -> SLVERR or DECERR, for every read of it
        self.errors = {}
        # sector number -> responses still to drop
        self.drops = {}
        # sector number -> extra cycles for the next response of it
        self.delays = {}
        # sector number -> latency of every read of it, in place of the port's
        self.latencies = {}
        self.log = []
        self.dropped = []
        self.late_allowed = set()
        self.strays = []
        self.set_backpressure(1.0, 1.0)
        self._set_order()
        for port in self.ports:
            cocotb.start_soon(self._accept_loop(port))
            cocotb.start_soon(self._taken_loop(port))
            cocotb.start_soon(self._offered_loop(port))

    # Settings

    def set_latency(self, low, high=None):
        self.fixed_latency = None
        self.min_latency = low
        self.max_latency = low if high is None else high
        self._set_order()

    def set_fixed_latency(self, cycles):
        self.fixed_latency = cycles
        self._set_order()

    def _set_order(self):
        # With a fixed latency the due reads go out oldest first
        for port in self.ports:
            port.in_order.value = int(self.fixed_latency is not None)

    def set_backpressure(self, ready_probability, valid_probability):
        for port in self.ports:
            port.ready_chance.value = chance(ready_probability)
            port.valid_chance.value = chance(valid_probability)

    def block_after(self, port, count):
        """Hold ARREADY low on a port after it has accepted count more reads (None releases it)."""
        port = self.ports[port]
        if count is None:
            port.block.value = 0
        else:
            port.block_at.value = port.accepted + count
            port.block.value = 1

    def hold_ar(self, port, start, cycles):
        """Hold ARREADY low on a port in the cycles start to start + cycles - 1 of the bench's count."""
        port = self.ports[port]
        port.hold_from.value = start
        port.hold_cycles.value = cycles
        port.hold.value = 1

    def outstanding(self):
        return sum(int(port.outstanding.value) for port in self.ports)

    async def send_stray(self, port, rid, data=0, resp=0):
        """Present a response with this ID on a port where no read of it was accepted.

        It goes out as soon as the R channel is free and frees nothing in the
        port model. Its ID must not be outstanding on the same port. Returns a
        record whose attribute answered is set to the cycle it is taken.
        """
        port = self.ports[port]
        if rid in port.reads or rid in port.strays:
            self.env.fail(f"{port.name}: stray response on ID {rid:#x}, which the port itself still answers")
        stray = Read(port.number, rid, 0, self.env.cycle, self.env.cycle, resp, data)
        port.strays[rid] = stray
        self.strays.append(stray)
        port.strays_posted = (port.strays_posted + 1) & 0xFFFF_FFFF
        port.stray.value = port.strays_posted | (rid << 32) | (resp << (32 + ID_W)) | (data << (34 + ID_W))
        # One posting a cycle, so the port model sees each
        await RisingEdge(self.env.dut.clk)
        return stray

    # Accepted reads

    def _latency(self):
        if self.fixed_latency is not None:
            return self.fixed_latency
        return self.rng.randint(self.min_latency, self.max_latency)

    async def _accept_loop(self, port):
        env = self.env
        accept = port.accept
        # Values before the first edge are the bench's random start
        await RisingEdge(env.dut.clk)
        while True:
            await accept.value_change
            value = int(accept.value)
            count = value >> (ID_W + ADDR_W)
            if count == 0 or count == port.accepted:
                port.accepted = count
                continue
            if count != port.accepted + 1:
                env.fail(f"{port.name}: {count - port.accepted} reads accepted in one cycle")
            port.accepted = count
            rid = (value >> ADDR_W) & ((1 << ID_W) - 1)
            address = value & ((1 << ADDR_W) - 1)
            cycle = env.cycle
            sector = address // 64
            latency = self.latencies.get(sector)
            if latency is None:
                latency = self._latency()
            read = Read(port.number, rid, address, cycle, cycle + latency + self.delays.pop(sector, 0),
                        self.errors.get(sector, 0))
            # Data is taken when the address is accepted, as a memory that serves reads in order would
            read.data = int.from_bytes(env.mem.read(address, 64), "little")
            self.log.append(read)
            drop = self.drops.get(sector, 0) > 0
            if drop:
                self.drops[sector] -= 1
                self.dropped.append(read)
            else:
                port.reads[rid] = read
            port.answered = (port.answered + 1) & 0xFFFF_FFFF
            port.answer.value = (port.answered | (int(drop) << 32) | (read.resp << 33) | (rid << 35) | (read.due << 51)
                                 | (read.data << 115))

    async def _taken_loop(self, port):
        env = self.env
        taken = port.taken
        count = 0
        await RisingEdge(env.dut.clk)
        while True:
            await taken.value_change
            value = int(taken.value)
            if value >> ID_W in (0, count):
                count = value >> ID_W
                continue
            if value >> ID_W != count + 1:
                env.fail(f"{port.name}: {(value >> ID_W) - count} responses taken in one cycle")
            count = value >> ID_W
            # A read gets the attribute answered, the cycle its response was taken
            rid = value & ((1 << ID_W) - 1)
            read = port.strays.pop(rid, None) or port.reads.pop(rid, None)
            if read is not None:
                read.answered = env.cycle

    async def _offered_loop(self, port):
        env = self.env
        offered = port.offered
        count = 0
        await RisingEdge(env.dut.clk)
        while True:
            await offered.value_change
            value = int(offered.value)
            if value >> ID_W in (0, count):
                count = value >> ID_W
                continue
            count = value >> ID_W
            read = port.reads.get(value & ((1 << ID_W) - 1))
            if read is not None:
                read.offered = env.cycle
