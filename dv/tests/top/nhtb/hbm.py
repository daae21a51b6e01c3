"""Memory model of the two row read ports: one 64-byte sector per read."""

from dataclasses import dataclass

SLVERR = 2
DECERR = 3


@dataclass
class Read:
    port: int
    rid: int
    address: int
    accepted: int
    due: int
    resp: int = 0
    data: int = 0


class HbmPort:
    def __init__(self, dut, prefix):
        self.arvalid = getattr(dut, f"{prefix}_arvalid")
        self.arready = getattr(dut, f"{prefix}_arready")
        self.arid = getattr(dut, f"{prefix}_arid")
        self.araddr = getattr(dut, f"{prefix}_araddr")
        self.rvalid = getattr(dut, f"{prefix}_rvalid")
        self.rready = getattr(dut, f"{prefix}_rready")
        self.rid = getattr(dut, f"{prefix}_rid")
        self.rdata = getattr(dut, f"{prefix}_rdata")
        self.rresp = getattr(dut, f"{prefix}_rresp")
        self.rlast = getattr(dut, f"{prefix}_rlast")
        self.name = prefix
        self.ready_driven = 0
        self.valid_driven = 0
        self.pending = []
        self.current = None
        self.accepted = 0
        self.block_after = None
        self.ready_probability = 1.0
        self.valid_probability = 1.0

    def drive_idle(self):
        self.arready.value = 0
        self.rvalid.value = 0
        self.rlast.value = 1
        self.ready_driven = 0
        self.valid_driven = 0


class Hbm:
    """Variable latency, reordering across IDs, error and dropped responses, and AR blocking.

    Each accepted read is answered once, after its latency, unless its sector
    is set to be dropped. A reset discards every pending response.
    """

    def __init__(self, env, dut):
        self.env = env
        self.rng = env.rng
        self.ports = [HbmPort(dut, "m_rd0"), HbmPort(dut, "m_rd1")]
        self.min_latency = 20
        self.max_latency = 120
        self.fixed_latency = None
        # sector number -> SLVERR or DECERR, for every read of it
        self.errors = {}
        # sector number -> responses still to drop
        self.drops = {}
        # sector number -> extra cycles for the next response of it
        self.delays = {}
        self.log = []
        self.dropped = []
        self.late_allowed = set()
        for port in self.ports:
            port.drive_idle()

    # Settings

    def set_latency(self, low, high=None):
        self.fixed_latency = None
        self.min_latency = low
        self.max_latency = low if high is None else high

    def set_fixed_latency(self, cycles):
        self.fixed_latency = cycles

    def set_backpressure(self, ready_probability, valid_probability):
        for port in self.ports:
            port.ready_probability = ready_probability
            port.valid_probability = valid_probability

    def block_after(self, port, count):
        """Hold ARREADY low on a port after it has accepted count more reads (None releases it)."""
        self.ports[port].block_after = None if count is None else self.ports[port].accepted + count

    def outstanding(self):
        return sum(len(port.pending) + (port.current is not None) for port in self.ports)

    # One clock edge

    def reset(self):
        for port in self.ports:
            port.pending.clear()
            port.current = None
            port.drive_idle()

    def step(self, cycle):
        for number, port in enumerate(self.ports):
            self._step_port(number, port, cycle)

    def _latency(self):
        if self.fixed_latency is not None:
            return self.fixed_latency
        return self.rng.randint(self.min_latency, self.max_latency)

    def _step_port(self, number, port, cycle):
        # Address accepted at this edge
        if port.ready_driven and port.arvalid.value:
            rid = int(port.arid.value)
            address = int(port.araddr.value)
            port.accepted += 1
            sector = address // 64
            if any(read.rid == rid for read in port.pending) or (port.current and port.current.rid == rid):
                self.env.fail(f"{port.name}: read ID {rid:#x} issued while a read with that ID is outstanding")
            read = Read(number, rid, address, cycle, cycle + self._latency() + self.delays.pop(sector, 0),
                        self.errors.get(sector, 0))
            # Data is taken when the address is accepted, as a memory that serves reads in order would
            read.data = int.from_bytes(self.env.mem.read(address, 64), "little")
            self.log.append(read)
            if self.drops.get(sector, 0) > 0:
                self.drops[sector] -= 1
                self.dropped.append(read)
            else:
                port.pending.append(read)

        # Response taken at this edge
        if port.valid_driven and port.rready.value:
            port.current = None

        # Next address handshake
        blocked = port.block_after is not None and port.accepted >= port.block_after
        ready = int(not blocked and (port.ready_probability >= 1 or self.rng.random() < port.ready_probability))
        if ready != port.ready_driven:
            port.arready.value = ready
            port.ready_driven = ready

        # Next response: the current one holds, else any that is due
        if port.current is None and port.pending and (
                port.valid_probability >= 1 or self.rng.random() < port.valid_probability):
            due = [read for read in port.pending if read.due <= cycle]
            if due:
                read = due[0] if self.fixed_latency is not None else self.rng.choice(due)
                port.pending.remove(read)
                port.current = read
                port.rid.value = read.rid
                port.rdata.value = read.data
                port.rresp.value = read.resp
        valid = int(port.current is not None)
        if valid != port.valid_driven:
            port.rvalid.value = valid
            port.valid_driven = valid
