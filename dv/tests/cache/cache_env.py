"""Bench for nh_cache with nh_mshr: requesters, a ROB sink, a memory model and checks."""

import hashlib
import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

OKAY, SLVERR, DECERR = 0, 2, 3
RD_OK, RD_SLVERR, RD_DECERR, RD_TIMEOUT = 0, 1, 2, 3
ERR_CACHE_TAG_ECC, ERR_CACHE_DATA_ECC, ERR_LRU_ECC, ERR_LATE_RESPONSE = 20, 21, 22, 27
ERR_ROW_SLVERR, ERR_ROW_DECERR, ERR_ROW_TIMEOUT = 15, 16, 17
ROW_ERRORS = (ERR_ROW_SLVERR, ERR_ROW_DECERR, ERR_ROW_TIMEOUT)
RAM_TAG, RAM_LRU, RAM_DATA = 3, 4, 5
ROB_SLOTS = 512
SETS = 512
WAYS = 8
AR_BLOCK_CYCLES = 32
SECTOR_SPACE = 1 << 42


class BenchError(Exception):
    pass


def sector_data(sector, version=0):
    """Memory contents of one 64-byte sector, fixed by its number and version."""
    digest = hashlib.blake2b(f"{sector}:{version}".encode(), digest_size=64).digest()
    return int.from_bytes(digest, "little")


def set_of(sector):
    return sector % SETS


def inv_command(start, end):
    """The cache's (all, start, limit) for an invalidate of the bytes [start, end) of the
    48-bit space: a range with end below start wraps, one with end equal to start is empty."""
    first = start >> 6
    if end == start:
        return False, first, first
    limit = -(-end // 64)
    if end < start:
        limit += SECTOR_SPACE
    if limit - first >= SECTOR_SPACE:
        return True, 0, 0
    return False, first, limit % SECTOR_SPACE


def in_inv_range(sector, everything, start, limit):
    if everything:
        return True
    if limit < start:
        return sector >= start or sector < limit
    return start <= sector < limit


@dataclass
class Request:
    slot: int
    sector: int
    queued: int
    issued: int = -1
    min_version: int = 0
    queue: int = 0
    ways: int = 0xFF


@dataclass
class Read:
    port: int
    rid: int
    sector: int
    accepted: int
    due: int
    resp: int
    data: int
    dropped: bool = False
    offered: int = -1


@dataclass
class PortModel:
    index: int
    arready_prob: float = 1.0
    blocked: bool = False
    pending: list = field(default_factory=list)
    current: Read = None
    stall_start: int = None
    r_stall: int = 0


class CacheBench:
    """Drives every interface of nh_cache_tb once a cycle and checks what comes back.

    Inputs are written just after the clock edge and outputs are sampled in the
    read-only phase of the same cycle, so a handshake seen there completes at
    the next edge.
    """

    def __init__(self, dut, seed=1, max_cycles=200_000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.max_cycles = max_cycles
        self.cycle = 0
        self.running = False

        # Requests and results
        self.queues = [deque(), deque()]
        self.outstanding = {}
        self.free_slots = deque(range(ROB_SLOTS))
        self.results = []
        self.accepted = []

        # Memory
        self.version = {}
        self.min_version = {}
        self.latency = (20, 60)
        self.fates = {}
        self.error_sectors = {}
        self.ports = [PortModel(0), PortModel(1)]
        self.ar_log = []
        self.r_sent = []
        self.late_ok = set()

        # Observed events
        self.rob_ready_prob = 1.0
        self.err_ready = 3
        self.late_events = 0
        self.longest_r_stall = 0
        self.cache_events = []
        self.ecc = {name: 0 for name in ("tag_single", "tag_double", "lru_single", "lru_double",
                                         "data_single", "data_double")}
        self.inject_done = 0
        self.inv_done_cycles = []
        self.failures = []
        self.limit = 4096
        self.issue_log = {}
        self.allocs = []

        # Hint lookups waiting for an idle bank cycle, and what the hint monitor
        # is shown every cycle
        self.hint_queues = [deque(), deque()]
        self.hint_log = []
        self.mshr_records = []
        self.watchers = []

        self._idle_inputs()
        cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start(start_high=False))

    # ------------------------------------------------------------------
    # Setup

    def _idle_inputs(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.req_valid.value = 0
        dut.req_sector0.value = 0
        dut.req_sector1.value = 0
        dut.req_slot0.value = 0
        dut.req_slot1.value = 0
        dut.req_queue0.value = 0
        dut.req_queue1.value = 0
        dut.req_ways0.value = 0xFF
        dut.req_ways1.value = 0xFF
        dut.rob_ready.value = 0
        dut.arready.value = 0
        dut.rvalid.value = 0
        dut.rid0.value = 0
        dut.rid1.value = 0
        dut.rdata0.value = 0
        dut.rdata1.value = 0
        dut.rresp0.value = 0
        dut.rresp1.value = 0
        dut.rlast.value = 3
        dut.wdog0.value = 4096
        dut.wdog1.value = 4096
        dut.inv_valid.value = 0
        dut.inv_all.value = 0
        dut.inv_start.value = 0
        dut.inv_limit.value = 0
        dut.err_ready.value = 3
        dut.inject_arm.value = 0
        dut.inject_double.value = 0
        dut.inject_bit.value = 0
        dut.hint_valid.value = 0
        for bank in range(2):
            getattr(dut, f"hint_sector{bank}").value = 0
            getattr(dut, f"hint_queue{bank}").value = 0
            getattr(dut, f"hint_ways{bank}").value = 0xFF
        dut.pf_queue.value = 0
        dut.pf_tag.value = 0
        dut.pf_table.value = 0

    async def reset(self, cycles=8, wait_init=True):
        self.dut.i_rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        # The memory system and the ROB are reset with the block: nothing
        # issued before reset is answered after it.
        for port in self.ports:
            port.pending.clear()
            port.current = None
            port.stall_start = None
        for queue in self.queues:
            queue.clear()
        for queue in self.hint_queues:
            queue.clear()
        self.outstanding.clear()
        self.free_slots = deque(range(ROB_SLOTS))
        if not self.running:
            self.running = True
            cocotb.start_soon(self._loop())
        if wait_init:
            await self.wait_for(lambda: int(self.dut.init_done.value) == 1, 400, "reset walk")

    def fail(self, message):
        self.failures.append(message)
        self.dut._log.error(message)
        raise BenchError(message)

    def set_watchdog(self, limit0, limit1=None):
        limit1 = limit0 if limit1 is None else limit1
        self.dut.wdog0.value = limit0
        self.dut.wdog1.value = limit1
        self.limit = min(limit0, limit1)

    # ------------------------------------------------------------------
    # Requests

    def request(self, sector, bank=None, queue=0, ways=0xFF):
        """Queue one sector request on its bank, with its queue and way mask; returns the ROB slot."""
        if not self.free_slots:
            self.fail("bench ran out of ROB slots")
        slot = self.free_slots.popleft()
        req = Request(slot, sector, self.cycle, min_version=self.min_version.get(sector, 0), queue=queue, ways=ways)
        self.outstanding[slot] = req
        self.queues[sector & 1].append(req)
        return slot

    def hint(self, sector, queue=0, ways=0xFF):
        """Queue one hint lookup on its bank. It is offered only in cycles without a demand request there."""
        self.hint_queues[sector & 1].append((sector, queue, ways))

    def host_write(self, sector):
        self.version[sector] = self.version.get(sector, 0) + 1

    # ------------------------------------------------------------------
    # Memory fates

    def set_fate(self, sector, *fates):
        """Fates for the next reads of a sector: 'ok', 'slverr', 'decerr', 'drop' or ('delay', n)."""
        self.fates.setdefault(sector, deque()).extend(fates)

    def _fate(self, sector):
        queue = self.fates.get(sector)
        if queue:
            return queue.popleft()
        return "ok"

    def _accept_read(self, port, rid, address):
        sector = address >> 6
        if address & 63:
            self.fail(f"port {port.index}: address {address:#x} not sector aligned")
        fate = self._fate(sector)
        low, high = self.latency
        due = self.cycle + self.rng.randint(low, high)
        version = self.version.get(sector, 0)
        read = Read(port.index, rid, sector, self.cycle, due, OKAY, sector_data(sector, version))
        self.ar_log.append(read)
        if fate == "slverr":
            read.resp = SLVERR
            self.error_sectors.setdefault(sector, set()).add(RD_SLVERR)
        elif fate == "decerr":
            read.resp = DECERR
            self.error_sectors.setdefault(sector, set()).add(RD_DECERR)
        elif fate == "drop":
            read.dropped = True
            self.error_sectors.setdefault(sector, set()).add(RD_TIMEOUT)
            return
        elif isinstance(fate, tuple) and fate[0] == "delay":
            read.due = self.cycle + fate[1]
            self.error_sectors.setdefault(sector, set()).add(RD_TIMEOUT)
        port.pending.append(read)

    def send_response(self, port_index, rid, sector, data=None, resp=OKAY, due=None):
        """Put a response of the bench's own making on a port (a late one, say)."""
        read = Read(port_index, rid, sector, self.cycle, self.cycle if due is None else due, resp,
                    sector_data(sector) if data is None else data)
        self.ports[port_index].pending.append(read)

    def reads_of(self, sector):
        return [read for read in self.ar_log if read.sector == sector]

    # ------------------------------------------------------------------
    # The cycle loop

    async def _loop(self):
        dut = self.dut
        edge = RisingEdge(dut.i_clk)
        read_only = ReadOnly()
        rob_names = [(getattr(dut, f"rob_slot{i}"), getattr(dut, f"rob_data{i}"), getattr(dut, f"rob_err{i}"))
                     for i in range(4)]
        req_sector = [dut.req_sector0, dut.req_sector1]
        req_slot = [dut.req_slot0, dut.req_slot1]
        req_queue = [dut.req_queue0, dut.req_queue1]
        req_ways = [dut.req_ways0, dut.req_ways1]
        arid = [dut.arid0, dut.arid1]
        araddr = [dut.araddr0, dut.araddr1]
        rid = [dut.rid0, dut.rid1]
        rdata = [dut.rdata0, dut.rdata1]
        rresp = [dut.rresp0, dut.rresp1]
        hint_sector = [dut.hint_sector0, dut.hint_sector1]
        hint_queue = [dut.hint_queue0, dut.hint_queue1]
        hint_ways = [dut.hint_ways0, dut.hint_ways1]
        while True:
            await edge
            self.cycle += 1
            if self.cycle > self.max_cycles:
                self.fail(f"bench watchdog: still running after {self.max_cycles} cycles")
            if not int(dut.i_rst_n.value):
                continue

            # Drive requests, ROB readiness, AR readiness and R beats
            valid = 0
            for bank in range(2):
                if self.queues[bank]:
                    head = self.queues[bank][0]
                    req_sector[bank].value = head.sector
                    req_slot[bank].value = head.slot
                    req_queue[bank].value = head.queue
                    req_ways[bank].value = head.ways
                    valid |= 1 << bank
            dut.req_valid.value = valid

            # A hint only goes to a bank that has no demand request this cycle
            hint_valid = 0
            for bank in range(2):
                if self.hint_queues[bank] and not (valid >> bank) & 1:
                    sector, queue, ways = self.hint_queues[bank][0]
                    hint_sector[bank].value = sector
                    hint_queue[bank].value = queue
                    hint_ways[bank].value = ways
                    hint_valid |= 1 << bank
            dut.hint_valid.value = hint_valid
            ready = 0
            for lane in range(4):
                if self.rob_ready_prob >= 1.0 or self.rng.random() < self.rob_ready_prob:
                    ready |= 1 << lane
            dut.rob_ready.value = ready
            arready = 0
            rvalid = 0
            for port in self.ports:
                if not port.blocked and (port.arready_prob >= 1.0 or self.rng.random() < port.arready_prob):
                    arready |= 1 << port.index
                if port.current is None:
                    due = [read for read in port.pending if read.due <= self.cycle]
                    if due:
                        port.current = self.rng.choice(due)
                        port.pending.remove(port.current)
                        port.current.offered = self.cycle
                if port.current is not None:
                    rvalid |= 1 << port.index
                    rid[port.index].value = port.current.rid
                    rdata[port.index].value = port.current.data
                    rresp[port.index].value = port.current.resp
            dut.arready.value = arready
            dut.rvalid.value = rvalid
            err_ready = self.err_ready
            dut.err_ready.value = err_ready

            await read_only

            # Requests taken
            req_ready = int(dut.req_ready.value)
            for bank in range(2):
                if (valid >> bank) & 1 and (req_ready >> bank) & 1:
                    head = self.queues[bank].popleft()
                    head.issued = self.cycle
                    self.issue_log.setdefault(head.sector, []).append(self.cycle)
                    self.accepted.append(self.cycle)

            # Hints taken
            hint_ready = int(dut.hint_ready.value)
            for bank in range(2):
                if (hint_valid >> bank) & 1 and (hint_ready >> bank) & 1:
                    sector, queue, ways = self.hint_queues[bank].popleft()
                    self.hint_log.append((self.cycle, bank, sector, queue, ways))

            # ROB writes
            rob_valid = int(dut.rob_valid.value)
            for lane in range(4):
                if (rob_valid >> lane) & 1 and (ready >> lane) & 1:
                    slot_sig, data_sig, err_sig = rob_names[lane]
                    self._rob_write(lane, int(slot_sig.value), int(data_sig.value), int(err_sig.value))

            # AR and R handshakes
            arvalid = int(dut.arvalid.value)
            rready = int(dut.rready.value)
            for port in self.ports:
                if (arvalid >> port.index) & 1 and (arready >> port.index) & 1:
                    self._accept_read(port, int(arid[port.index].value), int(araddr[port.index].value))
                if port.current is not None and (rready >> port.index) & 1:
                    self.r_sent.append((self.cycle, port.current))
                    port.current = None
                    port.r_stall = 0
                elif port.current is not None:
                    port.r_stall += 1
                    self.longest_r_stall = max(self.longest_r_stall, port.r_stall)
            self._check_steering(arvalid, arready)

            # Error events and ECC counts
            err_valid = int(dut.err_valid.value) & err_ready
            if err_valid & 1:
                self.cache_events.append((self.cycle, int(dut.err_reason0.value), int(dut.err_index0.value)))
            if err_valid & 2:
                reason = int(dut.err_reason1.value)
                if reason in ROW_ERRORS:
                    self.mshr_records.append((self.cycle, reason, int(dut.err_queue1.value),
                                              int(dut.err_tag1.value), int(dut.err_table1.value),
                                              int(dut.err_bag1.value), int(dut.err_index1.value)))
                    if not self.watchers:
                        self.fail(f"nh_mshr wrote a {reason} record with no hint lookup in the test")
                elif reason != ERR_LATE_RESPONSE:
                    self.fail(f"nh_mshr reported reason {reason}")
                else:
                    self.late_events += 1
            for name in self.ecc:
                self.ecc[name] += int(getattr(dut, f"ecc_{name}").value)
            self.inject_done |= int(dut.inject_done.value)
            if int(dut.inv_done.value):
                self.inv_done_cycles.append(self.cycle)
            for watcher in list(self.watchers):
                watcher(hint_valid & hint_ready)

    def _check_steering(self, arvalid, arready):
        """A port is marked blocked from 32 cycles after its AR stall began until the
        cycle after its next AR handshake, and while one port alone is marked no new
        read goes to it."""
        marked = []
        for port in self.ports:
            expect = port.stall_start is not None and self.cycle >= port.stall_start + AR_BLOCK_CYCLES
            marked.append(expect)
            seen = (int(self.dut.port_blocked.value) >> port.index) & 1
            if seen != expect:
                self.fail(f"port {port.index}: blocked mark is {seen} at cycle {self.cycle}, stall began at "
                          f"{port.stall_start}")
            if (arvalid >> port.index) & 1 and not (arready >> port.index) & 1:
                if port.stall_start is None:
                    port.stall_start = self.cycle
            else:
                port.stall_start = None
        alloc = int(self.dut.mshr_alloc.value)
        alloc_port = int(self.dut.mshr_alloc_port.value)
        for bank in range(2):
            if (alloc >> bank) & 1:
                port = (alloc_port >> bank) & 1
                self.allocs.append((self.cycle, port))
                if marked[port] and not marked[1 - port]:
                    self.fail(f"cycle {self.cycle}: new read given to port {port}, which is marked blocked")

    def _rob_write(self, lane, slot, data, err):
        req = self.outstanding.pop(slot, None)
        if req is None:
            self.fail(f"ROB lane {lane}: write to slot {slot} that has no request outstanding")
        self.results.append((req, lane, err, self.cycle))
        self.free_slots.append(slot)
        if err == RD_OK:
            low = req.min_version
            high = self.version.get(req.sector, 0)
            if not any(data == sector_data(req.sector, v) for v in range(low, high + 1)):
                self.fail(f"slot {slot}: wrong data for sector {req.sector:#x} (lane {lane})")
        elif err not in self.error_sectors.get(req.sector, set()) and not self._old_enough(req, err):
            self.fail(f"slot {slot}: error {err} for sector {req.sector:#x}, which never failed that way")

    def _old_enough(self, req, err):
        """A timeout is also plausible when a request of the sector waited at least the limit,
        say behind a slow AR channel."""
        issued = self.issue_log.get(req.sector, [])
        return err == RD_TIMEOUT and any(cycle <= self.cycle - self.limit + 4 for cycle in issued)

    # ------------------------------------------------------------------
    # Waiting

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.i_clk)

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            await RisingEdge(self.dut.i_clk)
            await ReadOnly()
            if condition():
                await RisingEdge(self.dut.i_clk)
                return
        self.fail(f"timed out after {limit} cycles waiting for {what}")

    async def drain(self, limit=20_000):
        """Every request answered, every response delivered and every MSHR and candidate free."""
        def idle():
            return (not self.outstanding and not any(self.queues) and not any(self.hint_queues)
                    and not any(port.pending or port.current for port in self.ports)
                    and int(self.dut.mshr_busy.value) == 0 and int(self.dut.mshr_reserved.value) == 0)
        await self.wait_for(idle, limit, "all requests answered and all MSHRs free")

    async def feed(self, sectors, queue_limit=64):
        """Request the sectors as ROB slots allow; returns their slots."""
        slots = []
        for sector in sectors:
            while not self.free_slots or len(self.queues[sector & 1]) >= queue_limit:
                await RisingEdge(self.dut.i_clk)
            slots.append(self.request(sector))
        return slots

    async def run_requests(self, sectors, limit=20_000):
        slots = await self.feed(sectors)
        await self.drain(limit)
        return slots

    async def invalidate(self, start=0, limit=0, everything=False, wait=True):
        dut = self.dut
        await self.wait_for(lambda: int(dut.inv_ready.value) == 1, 2000, "invalidate ready")
        dut.inv_all.value = int(everything)
        dut.inv_start.value = start
        dut.inv_limit.value = limit
        dut.inv_valid.value = 1
        await RisingEdge(dut.i_clk)
        dut.inv_valid.value = 0
        done = len(self.inv_done_cycles)
        if wait:
            await self.wait_for(lambda: len(self.inv_done_cycles) > done, 2000, "invalidate done")
            # Requests from here on must see memory as it is now
            for sector in self.version:
                if in_inv_range(sector, everything, start, limit):
                    self.min_version[sector] = self.version[sector]

    async def invalidate_bytes(self, start, end):
        everything, first, limit = inv_command(start, end)
        await self.invalidate(first, limit, everything)

    def arm_injection(self, ram, bit, double):
        """Flip one bit (two with double) of the next write of a RAM."""
        dut = self.dut
        self.inject_done = 0
        dut.inject_bit.value = bit
        dut.inject_double.value = int(double)
        dut.inject_arm.value = 1 << ram

    async def injected(self, ram):
        index = {RAM_TAG: 0, RAM_LRU: 1, RAM_DATA: 2}[ram]
        await self.wait_for(lambda: (self.inject_done >> index) & 1, 5000, "ECC injection")
        # ARM low for a cycle, or an injection armed right after would not take
        self.dut.inject_arm.value = 0
        await self.cycles(1)
