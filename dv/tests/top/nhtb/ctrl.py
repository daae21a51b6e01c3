"""Slaves of the control and output masters, on the AXI channel models of cocotbext-axi."""

import heapq
import itertools
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import Event, First, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiSlaveRead, AxiSlaveWrite

OKAY = 0
SLVERR = 2
DECERR = 3
RESPONSES = {None: OKAY, "slverr": SLVERR, "decerr": DECERR}


@dataclass
class Fault:
    """What one transaction gets instead of a prompt OKAY.

    A fault picks its transaction by byte range (start, end) or by its
    number on the port, counted from zero after the environment was made.
    The response waits delay cycles, or with hold until the test releases
    it. A dropped read is never answered. With from_beat, the beats of a
    burst before that one are answered OKAY and the response applies from
    it on, after a pause of beat_gap cycles.
    """

    start: int = 0
    end: int = 0
    response: str = None
    delay: int = 0
    hold: bool = False
    drop: bool = False
    number: int = None
    uses: int = 1
    from_beat: int = 0
    beat_gap: int = 0

    def matches(self, number, address, length):
        if self.number is not None:
            return number == self.number
        return address < self.end and self.start < address + length


def as_fault(entry):
    """Faults may also be given as (start, end, action), action "slverr", "decerr" or "drop"."""
    if isinstance(entry, Fault):
        return entry
    start, end, action = entry
    return Fault(start, end, response=None if action == "drop" else action, drop=action == "drop")


class FaultList:
    """Faults of one port, each used for as many transactions as it allows."""

    def __init__(self):
        self.faults = []
        self.count = 0

    def append(self, entry):
        self.faults.append(as_fault(entry))

    def clear(self):
        self.faults.clear()

    def __len__(self):
        return len(self.faults)

    def take(self, address, length):
        number = self.count
        self.count += 1
        for fault in self.faults:
            if fault.matches(number, address, length):
                fault.uses -= 1
                if fault.uses <= 0:
                    self.faults.remove(fault)
                return fault
        return None


class Responder:
    """Answers transactions in order after a latency, and faulted ones out of order when due or released."""

    def __init__(self, clock, period_ps, send):
        self.clock = clock
        self.period_ps = period_ps
        self.send = send
        self.in_order = deque()
        self.out_of_order = []
        self.held = []
        self.sequence = itertools.count()
        self.wake = Event()
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._loop())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None
        self.in_order.clear()
        self.out_of_order.clear()
        self.held.clear()

    def add(self, item, latency, fault=None):
        now = get_sim_time("ps")
        if fault is not None and fault.hold:
            self.held.append(item)
            return
        if fault is not None and fault.delay:
            heapq.heappush(self.out_of_order, (now + fault.delay * self.period_ps, next(self.sequence), item))
        else:
            self.in_order.append((now + latency * self.period_ps, item))
        self.wake.set()

    def release(self):
        """Answer every held transaction now, oldest first."""
        now = get_sim_time("ps")
        for item in self.held:
            heapq.heappush(self.out_of_order, (now, next(self.sequence), item))
        released = len(self.held)
        self.held.clear()
        self.wake.set()
        return released

    @property
    def waiting(self):
        return len(self.in_order) + len(self.out_of_order) + len(self.held)

    async def _loop(self):
        while True:
            candidates = []
            if self.in_order:
                candidates.append((self.in_order[0][0], 0))
            if self.out_of_order:
                candidates.append((self.out_of_order[0][0], 1))
            if not candidates:
                self.wake.clear()
                await self.wake.wait()
                continue
            due, source = min(candidates)
            now = get_sim_time("ps")
            if due > now:
                self.wake.clear()
                await First(Timer(due - now, "ps"), self.wake.wait())
                continue
            item = self.in_order.popleft()[1] if source == 0 else heapq.heappop(self.out_of_order)[2]
            await self.send(item)


class CtrlReadSlave(AxiSlaveRead):
    """Control reads: every AR is taken at once and answered after its latency or fault."""

    def __init__(self, env, bus, clock, reset, period_ps):
        self.env = env
        self.responder = Responder(clock, period_ps, self._respond)
        self.most_waiting = 0
        super().__init__(bus, clock, reset, reset_active_level=False)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        self.responder.stop()
        if not state:
            self.responder.start()

    async def _process_read(self):
        env = self.env
        while True:
            ar = await self.ar_channel.recv()
            rid = int(ar.arid)
            address = int(ar.araddr)
            beats = int(ar.arlen) + 1
            env.ctrl_reads.append((get_sim_time("ns"), rid, address, beats))
            fault = env.ctrl_faults.take(address, 32 * beats)
            if fault is not None and fault.drop:
                env.ctrl_dropped.append((rid, address, beats))
                env.release_ctrl_id(rid)
                continue
            if fault is not None and (fault.delay or fault.hold):
                env.ctrl_delayed.append((rid, address, beats))
            low, high = env.ctrl_latency
            latency = env.rng.randint(low, high) if high else 0
            response = RESPONSES[fault.response if fault else None]
            split = (fault.from_beat, fault.beat_gap) if fault else (0, 0)
            self.responder.add((rid, address, beats, response, split), latency, fault)
            self.most_waiting = max(self.most_waiting, self.responder.waiting)

    async def _respond(self, item):
        rid, address, beats, response, (from_beat, gap) = item
        # Data is read from memory as the response goes out
        for beat in range(beats):
            if beat == from_beat and beat and gap:
                await Timer(gap * self.responder.period_ps, "ps")
            r = self.r_channel._transaction_obj()
            r.rid = rid
            r.rlast = beat == beats - 1
            r.rresp = response if beat >= from_beat else OKAY
            r.rdata = int.from_bytes(self.env.mem.read(address + 32 * beat, 32), "little")
            await self.r_channel.send(r)


class LoggedTarget:
    """Writes into the shared memory, with a callback per contiguous run of strobed bytes."""

    def __init__(self, env, name, on_write):
        self.env = env
        self.name = name
        self.on_write = on_write

    async def write(self, address, data):
        self.env.mem.write(address, data)
        self.on_write(get_sim_time("ns"), address, bytes(data))

    async def read(self, address, length):
        return self.env.mem.read(address, length)


class WriteSlave(AxiSlaveWrite):
    """INCR write bursts into a LoggedTarget, with error responses and late or held B by fault.

    The data of a burst answered with an error is still written, so the
    scoreboard compares every row the engine sent.
    """

    def __init__(self, bus, clock, reset, target, period_ps):
        self.faults = FaultList()
        # (address, bytes, response, delayed) of every burst that had a fault
        self.faulted = []
        # Cycles from a burst's last W beat to its OKAY response, in order
        self.latency = 0
        self.responder = Responder(clock, period_ps, self._respond)
        super().__init__(bus, clock, reset, target=target, reset_active_level=False)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        self.responder.stop()
        if not state:
            self.responder.start()

    async def _process_write(self):
        lanes = self.byte_lanes
        while True:
            aw = await self.aw_channel.recv()
            address = int(aw.awaddr)
            beats = int(aw.awlen) + 1
            size = 1 << int(aw.awsize)
            fault = self.faults.take(address, size * beats)

            current = address - address % size
            for _ in range(beats):
                w = await self.w_channel.recv()
                data = int(w.wdata).to_bytes(lanes, "little")
                strobe = int(w.wstrb)
                word = current - current % lanes
                run = None
                for lane in range(lanes + 1):
                    if lane < lanes and strobe >> lane & 1:
                        run = lane if run is None else run
                    elif run is not None:
                        await self.target.write(word + run, data[run:lane])
                        run = None
                current += size

            b = self.b_channel._transaction_obj()
            b.bid = int(aw.awid)
            b.bresp = RESPONSES[fault.response] if fault else OKAY
            if fault is None and self.latency:
                self.responder.add(b, self.latency)
                continue
            if fault is None:
                await self.b_channel.send(b)
                continue
            self.faulted.append((address, size * beats, fault.response, bool(fault.delay or fault.hold)))
            if fault.drop:
                continue
            if fault.delay or fault.hold:
                self.responder.add(b, 0, fault)
            else:
                await self.b_channel.send(b)

    async def _respond(self, b):
        await self.b_channel.send(b)
