"""Slaves of the control and output masters, on the AXI channel models of cocotbext-axi."""

from cocotb.triggers import ClockCycles
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiSlaveRead, AxiSlaveWrite

OKAY = 0
SLVERR = 2
DECERR = 3


class CtrlReadSlave(AxiSlaveRead):
    """Control reads, one burst at a time, with chosen bursts answered with an error or not at all."""

    def __init__(self, env, bus, clock, reset):
        self.env = env
        super().__init__(bus, clock, reset, reset_active_level=False)

    async def _process_read(self):
        env = self.env
        while True:
            ar = await self.ar_channel.recv()
            rid = int(ar.arid)
            address = int(ar.araddr)
            beats = int(ar.arlen) + 1
            env.ctrl_reads.append((get_sim_time("ns"), rid, address, beats))
            action = env.ctrl_read_action(address, beats)
            if env.ctrl_latency[1]:
                await ClockCycles(self.clock, env.rng.randint(*env.ctrl_latency))
            if action == "drop":
                env.ctrl_dropped.append((rid, address, beats))
                env.release_ctrl_id(rid)
                continue
            resp = {None: OKAY, "slverr": SLVERR, "decerr": DECERR}[action]
            for beat in range(beats):
                r = self.r_channel._transaction_obj()
                r.rid = rid
                r.rlast = beat == beats - 1
                r.rresp = resp
                r.rdata = int.from_bytes(env.mem.read(address + 32 * beat, 32), "little")
                await self.r_channel.send(r)


class LoggedTarget:
    """Writes into the shared memory, with a callback per contiguous run of strobed bytes."""

    def __init__(self, env, name, on_write):
        self.env = env
        self.name = name
        self.on_write = on_write
        self.fail_addresses = set()

    async def write(self, address, data):
        if address // 64 in self.fail_addresses:
            raise IOError(f"{self.name} write to {address:#x} answered with SLVERR")
        self.env.mem.write(address, data)
        self.on_write(get_sim_time("ns"), address, bytes(data))

    async def read(self, address, length):
        return self.env.mem.read(address, length)


def write_slave(env, bus, clock, reset, target):
    return AxiSlaveWrite(bus, clock, reset, target=target, reset_active_level=False)
